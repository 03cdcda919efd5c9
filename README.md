# Faridabad-L2

Faridabad-L2 is an inclusive, coherent L2 cache shared by up to four cores, written in
SystemVerilog for IHP SG13G2 at 80 MHz. Each core reaches it through an ACE port with
128-bit data and 64-byte lines, the block reaches memory through one AXI4 master, and
software configures it through APB4. A full-map directory in every tag entry tracks the
L1 copies, and every array is protected by SECDED.

```
   core 0..3 ACE                                        APB4
       |                                                 |
 +-----v------+   requests    +-------------------+  +---v---+
 |  ingress   |-------------->|  bank 0..3        |  | regs  |
 | (per port) |<--------------|  arbiter, P0..P3  |<-+       |
 +-----^------+   responses   |  directory, MSHRs |  +-------+
       |                      |  victims, arrays  |
 +-----v------+   snoops      |                   |
 | snoop port |<------------->|                   |
 | (per core) |               +---------+---------+
 +------------+                         |
                                  +-----v------+
                                  | AXI master |---> memory
                                  +------------+
```

## Builds

| parameter | large | small |
|---|---|---|
| cores (ACE ports) | 4 | 2 |
| capacity | 256 KiB | 128 KiB |
| ways | 16 | 8 |
| banks | 4 | 2 |
| MSHRs per bank | 16 | 8 |

A formal build (one bank, two cores, four sets, four ways) elaborates from the same RTL.
The build is selected by the file list: `rtl/fl2_large.f`, `rtl/fl2_small.f` or
`rtl/fl2_formal.f`.

## Features

- ACE subset: ReadNoSnoop, ReadShared, ReadUnique, CleanUnique, MakeUnique, WriteNoSnoop,
  WriteBack, WriteClean, Evict, CleanShared, CleanInvalid and MakeInvalid, with the AC, CR
  and CD snoop channels, RACK and WACK. Unsupported or malformed requests are answered
  SLVERR with the right beat count.
- Inclusive L2 with a full-map directory (core-valid vector and owner per line), snoop
  fan-out, dirty snoop data absorbed into the L2, back-invalidation of victims. An owner
  that keeps its copy after a CleanShared snoop, Unique copies included as ACE allows,
  stays the owner.
- Four-stage bank pipeline with same-set hazard blocking, tree-PLRU victim choice within
  each core's allocation mask, MSHRs with miss merging, NACK and round-robin wake-up with
  line reservation, and eight write-back entries per bank with one write per line in
  flight to memory.
- Hsiao SECDED on the tag and data arrays with correction on read. A tag single-bit error
  is corrected and the operation replays from a held corrected row. A tag double-bit error
  marks the set failed, misses in it are answered SLVERR, and the error is logged as
  fatal. A miss that finds every allowed way held or reserved waits for a way and is
  never answered SLVERR for it. Corrected data lines are
  written back by a correction pass, and a per-bank scrubber reads every set and way at a
  programmable interval. A clean line whose data has a double-bit error, found by a read,
  the merge read of a write or the scrubber, is refetched from memory into the same way,
  and the request completes normally. Every write that leaves some bytes of a clean line
  unwritten reads the line first, so it finds such an error before it makes the line dirty.
  When an eviction finds one and the owner's write merges into it, the line is written
  with the strobes of the failed bytes low, so memory keeps its own copy of them.
- A dirty line whose data cannot reach memory (double-bit error on eviction, walk or clean,
  or a write error) goes on its bank's four-entry lost-line list, and reads of it fail.
- Error log with the first error in full, corrected and uncorrectable counters, and four
  level interrupt outputs.
- Run-time allocation masks per core with a validated commit.
- Way retirement under traffic, recommissioning, and set/way or address-range
  clean, invalidate and clean-and-invalidate, run by a way walker in every
  bank through the pipeline at a programmable rate. A walker visit that finds its line
  busy queues behind the transaction on it like a request, and request write-backs go
  ahead of the walker's on AXI with a bounded wait for the walker.
- IHP SG13G2 SRAM macros behind two RAM wrappers (`fl2_sram_1p`, `fl2_sram_2p`).
- APB register block with identification, status, masks, commit, retirement, maintenance,
  interrupt, error log, lost-line, scrubber and unsupported-request registers, and a C
  header in `sw/include/fl2_regs.h`.

The specification is `doc/interface.rst`, the design is explained in
`doc/architecture.rst`, the review of the plan is kept in `doc/design_review.rst`, and
`doc/test_plan.rst` maps the features to their tests and cover points.

## Running the checks

The test command, which CI runs through `.ci/run`, is

```
make -k -j4 --output-sync=target lint elab test mutants
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds (waivers with reasons in `rtl/lint/verilator.vlt`) |
| `make elab` | Yosys reads the whole design and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit tests under `dv/unit/` and the top-level tests under `dv/` on both builds, fixed seeds, random initial state, assertions on, and two of them on the large build with the RAM wrappers compiled as synthesized (`large_nobackdoor`, without `FL2_SRAM_BACKDOOR`) |
| `make perf-latency`, `make perf-bandwidth`, `make perf-stream` | the performance tests alone |
| `make perf-commit`, `make perf-retire` | the top-level commit stall and way retirement measurements alone (`test_commit_stall` fails on the large build, see the known issues) |
| `make soak` | every random and use case 1 test on seeds 1 to 20 on both builds, and `uc1_stress`, `uc1_conflict` and `uc1_all_types` with 5,000 requests per core (`+requests=5000`, 2,700 s wall-clock limit per run) on seeds 1 to 5 of both builds, the bound checker watching a line picked from the seed, one summary line per test and request count (not in CI) |
| `make mutants` | proves the equivalent rows, then applies each of the 30 planted one-line RTL faults to a copy of the RTL and runs its test, which must fail unless the row is waived (see `dv/mutants/README.rst`) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/test_plan.rst`, over every top-level test on the large and small builds and the bank unit tests; fails under 90% or on a cover point that is missed (not in CI, see Coverage below) |
| `make synth` | full-size synthesis of the large build and slow-corner timing (not in CI, 19 minutes on an otherwise quiet 8-core machine) |
| `make model` | the Murphi models of the protocol and the bank pipeline (not in CI, needs the Debian package rumur) |
| `make formal` | the random walk of the proof harness, a bounded proof of the coherence invariants on the formal build and two reach witnesses (not in CI, about 95 minutes on a shared machine from the task times below, see Formal proofs) |

`.ci/run` took 50 minutes on an 8-core machine with no other jobs running, with most of
the time in the mutants and the top-level tests. The tools are Verilator 5.052, slang, Yosys with its slang
frontend, OpenSTA and the IHP
SG13G2 PDK under `$PDK_ROOT`.

## Measured results

| figure | limit | measured | make target |
|---|---|---|---|
| unloaded read hit, AR handshake to first beat | 6 cycles | 5 cycles | `make perf-latency` |
| hit bandwidth, large build, four cores | at least 85% of 4 beats per cycle | 100% (4.0 beats per cycle) | `make perf-bandwidth` |
| commit stall, bank unit test (`commit_victim`) | at most 16 cycles | 2 cycles | `make -C dv/unit/bank test` |
| commit stall at the top level, worst extra delay of a read, on hit and miss traffic that the commits cannot change (`test_commit_stall_same_traffic`) | at most 16 cycles | 1 cycle on both builds (large 15 commits and 600 reads, small 22 commits and 200 reads) | `make perf-commit` |
| retirement walk of one way in one bank under random traffic, bank unit test (`retire_walk`), large build | none for one bank (2,000 cycles for the whole block under use case 1 traffic) | 549 to 559 cycles | `make -C dv/unit/bank test` |
| retirement of a way one of whose lines every core keeps busy with ReadUnique, large build (`test_walker_busy_line`) | within 2,000 cycles of the APB write | 525 cycles, with one ReadUnique of the line completing between the RETIRE write and the walker's write-back of it | `make -C dv test ONLY=test_walker_busy_line BUILDS=large` |
| write-back grants that break the priority rule at the bank and master arbiters, while a fully dirty way retires, every core cleans L2-dirty lines and the memory takes AWs slowly and answers B early (`test_retire_write_priority`, seeds 66 to 68) | none stated, the rule allows none | 0 on either build. The walker's turn over waiting request write-backs came 12 to 19 times in the banks and 9 to 13 times in the master on the large build, and 3 to 6 and 2 to 3 times on the small build | `make -C dv test ONLY=test_retire_write_priority` |
| streaming misses, large build | none stated | 25 lines per 100 cycles, memory R channel busy 100% | `make perf-stream` |
| way retirement under use case 1 traffic, large build | done within 2,000 cycles of the APB write | 1,491 cycles (256 dirty lines, 1,024 W beats), use case 1 traffic that uses no W beats of its own | `make perf-retire` |
| bandwidth lost to the retirement, same traffic and seed without retirement | at most 15% | 8.2% (2.09 to 1.92 ACE data beats per cycle) | `make perf-retire` |
| worst setup slack, large build, slow corner, 12.5 ns | at least 0 ns | 0.329 ns, no failing endpoint, on main `d85127b`, see `syn/README.rst` | `make synth` |
| cells, flops, SRAM macros, area (large build) | none stated | 682,943 cells, 104,501 flops, 120 macros, 25.10 mm2 (main `d85127b`) | `make synth` |
| line coverage of `rtl/` | at least 90% | 99.8% (1,613 of 1,616 lines) | `make coverage` |
| branch coverage of `rtl/` | at least 90% | 98.6% (1,004 of 1,018 branches) | `make coverage` |
| cover points of the test plan | every one hit | 140 of 140 | `make coverage` |

## Coverage

The coverage figures in the table above break down by unit as follows.

| unit | lines | branches |
|---|---|---|
| array | 12 of 12 | 12 of 12 |
| axi | 50 of 50 | 38 of 38 |
| bank | 945 of 948 | 521 of 530 |
| ingress | 332 of 332 | 194 of 196 |
| mem | 9 of 9 | 4 of 4 |
| regs | 197 of 197 | 167 of 170 |
| snoop | 68 of 68 | 68 of 68 |

These figures come from the steps of `make coverage` run one at a time on a machine shared
with other builds, and `make coverage` has not run end to end. They were measured on the RTL
before the write-back priority and way-walker changes that landed with main at `c4098a0`,
and have not been measured since. The large build with coverage
counters took 19 minutes to build and its 85 top-level tests 23 minutes at three in
parallel. That build was made before `test_maint_double_dirty` was written and before the
per-test dispatch of the testbench landed, so the large figures do not include that test.
The small build took 4 minutes to build with the new dispatch and its 83 tests 7 minutes,
and the bank unit tests of both builds took 6.5 minutes with their builds. Verilator puts
line points on procedural statements only, so continuous assignments are not counted. The
lines and branches left uncovered, and the exclusions with their reasons, are listed in
`doc/test_plan.rst` (Coverage and Gaps).

## Soak result

`make soak` was run on the RTL of main `f4405b4` (the way walker fixes and the refetch), with
the bound checker change that prints the line it watches, and not on the CR order hold and
write-back priority merged after it. Each run watched
the line of request 37 * seed mod 97. The run did not reach the end. It covered 491 of the 920
runs (seeds 1 to 20 of the 23 random and use case 1 tests on both builds) before it was stopped.

| build | runs | passed | failed | seeds covered |
|---|---|---|---|---|
| large | 293 | 293 | 0 | 1 to 12, and 17 of the 23 tests of seed 13 |
| small | 198 | 193 | 5 | 1 to 8, and 14 of the 23 tests of seed 9 |

The 5 small failures are runs that the runner killed at its 900 s wall-clock limit, not at the
testbench's cycle watchdog: `uc1_stress` seed 8, and `rand_clean_invalid`,
`rand_make_invalid`, `rand_unsupported` and `rand_unsupported_only` seed 9. They ran while
the machine had no free memory (three other large testbench compiles at about
3 GB each) and the simulators waited on paging, and the log of `uc1_stress` seed 8 is empty. They have not been run again, so they count as
failed, with no design fault found. No run stopped on an assertion, a data mismatch or the
watchdog. The picked runs watched 277 different lines.

The large runs were made first, with `make soak SOAK_BUILDS=large JOBS=2` (293 runs in 43
minutes), and the soak then continued on both builds with `make soak SOAK_RESUME=1 JOBS=2`,
which ran small seeds 1 to 9 first. The small runs went at 8 a minute until the machine ran
out of memory, and at about one in five minutes after that.

`uc1_hot` seed 3 on the small build and seed 17 on the large build, which failed the inclusion
assertion in the previous soak on the checker before it took an eviction ahead of a CR of the
same edge, pass on this commit with the default pick. They watch the same lines as then
(000441c0 and 00044300), so their known-issue lines are removed.

Large seeds 13 to 20, small seeds 9 to 20, the directed, array error, reconfiguration and case
tests and the `large_nobackdoor` build were not run by this soak. The second runs of the test
lists on request 90 pass in `make test`.

## Formal proofs

`make formal` runs `make formal-walk`, which drives the proof harness at random in
Verilator, and then the SymbiYosys tasks of `dv/formal/coherence.sby` on the formal build,
one at a time. A task passes only when sby ends it with return code 0, that is PASS for
`bmc` and a counterexample (FAIL, as the task expects) for the reach tasks. Any other
status, a missing one included, fails the target. The harness, its assumptions and the
ABC reduction are described in `doc/architecture.rst` (Formal proofs). Every property
below is checked by `bmc`, and the bound checker `fl2_coherence_sva` is checked with them.

| task | engine | depth | result | run time | RTL, harness and checker |
|---|---|---|---|---|---|
| `bmc` | ABC `dc2`, `&scorr`, `bmc3 -c` (CaDiCaL), bounded | 36 cycles (steps 0 to 35) | pass | 60 minutes, of which the model build took 5 and step 35 took 15 | main `f4405b4` |
| `reach_read` | ABC `dc2`, `bmc3 -c`, expects a counterexample | up to 48 cycles | reached: a read beat of the watched byte at core 0 in step 30, with its trace | 8 minutes | main `f4405b4` (the task removes the checker's assertions) |
| `reach_handover` | ABC `dc2`, `&scorr`, `bmc3 -c`, expects a counterexample, no trace | up to 48 cycles | reached: a read beat at core 1 after a write by core 0, in step 32 | 10 minutes | main `f4405b4` |
| `bmc_walk` | as `bmc`, from the state at cycle 2,138 of walk seed 1 (`make formal-walk-state`) | 24 cycles after that state (steps 0 to 23) | pass, but see `reach_walk` | 7 minutes, of which ABC took 42 seconds and step 23 took 16 | RTL and checker of main `f4405b4`, harness as in `e072268` |
| `reach_walk` | as `reach_handover`, from the same state, expects a read beat at core 0 | up to 24 cycles | not run: the first attempt stopped on a script error and the second was stopped for time before its model was built | | |
| `formal-walk` | Verilator, 20 seeds of 20,000 cycles | | pass on every seed, longest request 78 cycles | 1 minute with the build | main `f4405b4`, and again with the witness output of `e072268` |
| `pdr_single_writer` (`make formal-unbounded`) | ABC `&scorr`, `pdr`, unbounded | | timeout, no result: PDR had about nine frames open after 11 minutes, past the model build | 15 minutes (the task's limit) | RTL of `55c540d`, harness and checker as in `415df78` |
| `pdr_inclusion` (`make formal-unbounded`) | ABC `&scorr`, `pdr`, unbounded | | timeout, no result: PDR had about nine frames open after 10 minutes, past the model build | 15 minutes (the task's limit) | RTL of main `c4098a0`, harness and checker as in `415df78` |

The tasks were run one at a time with the sby command of the target, on a machine shared
with other builds at a load of 12 to 37 on 8 cores, so the times are longer than on an idle
machine. On the RTL of `55c540d` and a less loaded machine, `bmc` took 30 minutes. `make
formal` as a whole has not been run. The PDR tasks were not rerun on the current RTL,
because the bounded tasks took the solver time there was.

| property | harness assertion | bound checker | `bmc` | `bmc_walk` | walk |
|---|---|---|---|---|---|
| single writer | `single_writer` | `sva_single_writer` | pass, steps 0 to 35 | pass, steps 0 to 23 after the walk state | pass |
| inclusion | `inclusion` | `sva_inclusion` | pass, steps 0 to 35 | pass, steps 0 to 23 after the walk state | pass |
| data held and read | `data_held`, `data_read` | none | pass, steps 0 to 35 | pass, steps 0 to 23 after the walk state | pass |
| memory written only with a newer value | `memory_newer` | none | pass, steps 0 to 35 | pass, steps 0 to 23 after the walk state | pass |
| memory current when nothing is dirty | `memory_current` | none | pass, steps 0 to 35 | pass, steps 0 to 23 after the walk state | pass |
| progress within 128 cycles | `progress` | `sva_progress` (4,000 cycles, simulation only) | not proved, the depth is below the bound | not proved, the depth is below the bound | pass, longest request 78 cycles |

The bounded run from reset therefore covers the first read of the watched byte and a first
handover between the cores, because both reach tasks find their events within its 36 steps.
Which other events fall within 36 steps (a memory write of the line, for
example) has not been measured. The earlier tasks, `prove` (smtbmc with yices) and `deep`
(ABC `bmc3` on the full graph), reached step 21 in 70 minutes and frame 22 in 20 minutes
and were replaced.

## Known issues

Tests that fail today are listed with their reasons in `dv/known_issues.txt` (top level)
and `dv/unit/bank/known_issues.txt` (bank unit tests). They run in CI and are reported,
but do not fail it. The other known issues are:

| issue | reason |
|---|---|
| CleanShared from port to bank | in `test_retire_write_priority`, where a way retires while every core cleans L2-dirty lines and the memory takes AWs slowly, CleanShared requests reached their bank up to 530 cycles after the port accepted them (line 400256c0, small build, seed 66). The time was seen in a probe of the write-back arbiters and has not been analysed, so whether it is queueing behind busy lines, a full write-back buffer or something slower than the specification intends is not known |
| corrected copies | each bank keeps one corrected copy for its correction pass, so a line with a single-bit error found while the copy is taken is corrected on a later read |
| wake-up of a miss waiting for a way | such a miss is woken by any release in its set, except while its port has another request waiting on the same MSHR for that MSHR's line (a line waiter, a merged reader or a WriteNoSnoop being prepared); it then waits for that MSHR to end, which can be a whole memory read longer (found by the bank unit random tests) |
| order of a CR against a later write of the same core | the ingress holds a write back until the bank has taken every CR its core gave up to the write's AW, and the ingress checker asserts the rule (`cr_before_write`) in every test. Because the banks take every CR in the cycle after its handshake, no top-level test makes a write wait longer than one cycle for a CR, so only the ingress unit test (`CR order`, with the bank model holding the CR) exercises a long wait |
| `test_commit_stall` on the large build | its reads complete up to 888 cycles later with commits than without, but that is not a stall. Hits and misses are the same in both runs. The workload asks 1.2 memory R beats per cycle, more than the channel carries, so reads queue in the memory model, which answers the due reads in random order, and one ID per core makes every read wait for the older ones. The first difference is one memory AR issued a cycle later, after which the order of every later memory response changes. `test_commit_stall_same_traffic` measures the stall itself |
| depth of the formal proofs | `bmc` proves the properties for the first 36 cycles after reset only. That holds the first read of the watched byte and a first handover between the cores but nothing longer. `bmc_walk` adds 24 cycles after one state of one walk, and its pass is not yet backed by `reach_walk`, which must find a read of the line from that state to show that the assumptions do not rule out every path from it. Single writer and inclusion have no unbounded proof, because PDR on each of them timed out at its 15-minute limit with about nine frames open, and no invariants that would make them inductive have been written. The cover statements of the harness are run by no task, because the smtbmc cover task never finished |
| formal proofs and the current RTL | `bmc`, the reach tasks, `bmc_walk` and the walk ran on the RTL of main `f4405b4`, the PDR tasks on older RTL (see Formal proofs). None of them has run on the CR order hold and write-back AW priority changes merged after `f4405b4`. `make formal` is not part of CI and takes more than an hour on a shared machine, so an RTL change merged later is not covered until it is rerun |
| progress bound of the formal build | 128 cycles in the Performance limits of the specification, not proved. A bounded run must go on for 128 cycles after a request to say anything, while `bmc` stops 36 cycles after reset, `bmc_walk` 24 cycles after its start state, and no unbounded engine has closed. Only the walk checks it (longest request 78 cycles) |
| proof harness scope | the L1s use one line only, so evictions, back-invalidation, victim write-backs and way reservations are never exercised by the proofs or the walk; MakeInvalid is left out because it discards the last written value; no L1 writes the line while a WriteNoSnoop of it is outstanding; the watched byte is fixed at byte 39, the other bytes are zero and the data arrays start at zero; the proofs fix the tag of the watched line (0x965a3c) and leave only its set free, while the walk keeps the whole address random; APB is tied off and the memory never answers an error. `bmc_walk` starts from one state of one walk (seed 1), so its set and the starting memory value are those that walk drew |
| bound checker in simulation | `fl2_coherence_sva` watches one line per run. `make test` runs every random and use case 1 entry twice, on the line of the first request and on that of request 90, and `make soak` picks the request from the seed (see Formal proofs in `doc/architecture.rst`). The directed tests watch the line of their first request only. Requests before the watch begins are not followed, so a core that already holds the line is not checked. Data and memory properties have no port-level version, because an L1 store is silent |
| coverage run time | `make coverage` builds two testbenches with coverage counters and runs every top-level test on both, which took about 40 minutes for the large build alone on a shared machine, so it is not proposed for CI |
| coverage figures | `make coverage` has not run end to end, and the large figures do not include `test_maint_double_dirty` (see Coverage) |
