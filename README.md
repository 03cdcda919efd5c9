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

A formal build (one bank, two cores, four sets, two ways) elaborates from the same RTL.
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
  or a write error), or the line of a WriteBack or WriteClean that cannot be kept, goes on
  its bank's four-entry lost-line list, and reads of it fail. WriteBack, WriteClean and
  Evict are always answered OKAY.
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

CI runs `.ci/run` on a clean clone. It checks that the tools are there and runs

```
make -k -j<jobs> --output-sync=target ci
```

with one job per core, and no more jobs than the available memory holds at 2 GB each
(the largest testbench compile takes 4 GB), so a two-core machine runs two jobs at a time.
`make ci` is `lint elab test coverage formal-ci mutants`. Every testbench build, test run and mutant
row is a make target of its own, and the sub-makes, the Verilator C++ compiles and the
mutant builds all take their jobs from the one job server. CI prints the wall and CPU time
of each step (lines starting with `time`).

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds (waivers with reasons in `rtl/lint/verilator.vlt`) |
| `make elab` | Yosys reads the whole design and rejects latches, combinational loops, undriven and multiply driven nets |
| `make test` | unit tests under `dv/unit/` and the CI lists of top-level tests under `dv/` on the large and small builds, fixed seeds, random initial state, assertions on, and two tests on the small build with the RAM wrappers compiled as synthesized (`small_nobackdoor`, without `FL2_SRAM_BACKDOOR`) |
| `make coverage` | line and branch coverage of `rtl/` and the cover points of `doc/test_plan.rst`, over the runs of `make test` on the large and small builds and of the bank and ingress unit tests; fails under 90%, on a missed cover point or on data it cannot read (see Coverage below) |
| `make mutants` | proves the equivalent rows, and applies each of the 26 other active planted one-line RTL faults to a copy of the RTL and runs the one test that kills it, which must fail unless the row is waived (see `dv/mutants/README.rst`) |
| `make test-full` | every test that `make test` runs and the runs that CI leaves out (see below), run and recorded before a release |
| `make perf-latency`, `make perf-bandwidth`, `make perf-stream` | the performance tests alone |
| `make perf-commit`, `make perf-retire` | the top-level commit stall and way retirement measurements alone (`test_commit_stall` fails on the large build, see the known issues) |
| `make soak` | every random and use case 1 test on seeds 1 to 20 on both builds (`uc1_all_features` included, which the soak takes from the test-full lists), and `uc1_stress`, `uc1_conflict` and `uc1_all_types` with 5,000 requests per core (`+requests=5000`, 2,700 s wall-clock limit per run) on seeds 1 to 5 of both builds, the bound checker watching a line picked from the seed, one summary line per test and request count (not in CI) |
| `make sweep` | `TEST` with `PLUSARGS` on the seeds of `SEEDS` (default 1-20, or for example 1-50,77) on both builds or those of `BUILDS`, one line per seed with each build's verdict and first error, then the summary line of `make soak` (not in CI) |
| `make synth` | full-size synthesis of the large build and slow-corner timing (not in CI, 19 minutes on an otherwise quiet 8-core machine) |
| `make pnr` | OpenROAD layout of the AXI master, the register block and the arrays of one bank on IHP SG13G2 at 80 MHz, one run after another, and the table of their figures (not in CI, see Layout below and `syn/README.rst`) |
| `make pnr-axi`, `make pnr-regs`, `make pnr-array`, `make pnr-port` | one layout run (`pnr-port` is not part of `make pnr`) |
| `make gl-reset` | the netlist of `make synth` in Icarus with the IHP cell models, every flop starting X, through reset and the tag initialisation (not in CI) |
| `make gl-test` | one top-level test on the netlist of `make synth` in Verilator, or with `GL_BUILD=small` on a netlist of the small build (not in CI) |
| `make model` | the Murphi models of the protocol and the bank pipeline (not in CI, needs the Debian package rumur) |
| `make formal` | the random walk of the proof harness and every SymbiYosys task on the formal build: the CI task, a deeper bounded proof, a bounded proof and a back-invalidation reach from a walk state, two reach witnesses from reset and the k-induction tasks, which do not close yet (not in CI, about three hours on a shared machine from the task times below, see Formal proofs) |
| `make formal-walk-continue` | walks continued from the walk state of the proofs, 500 seeds with random delays and 500 with none, and the cycles each takes to a read of the watched line after its back-invalidation (not in CI, not part of `make formal`) |
| `make formal-ci` | the `ci` task alone, a 20-cycle bounded proof of the coherence properties and invariants on the formal build, which fails unless sby returns 0 (9 minutes at a load of 8 to 16 on 8 cores, see Formal proofs) |

The testbenches are built once per run. The large and small top-level builds and the bank
unit testbench carry line, branch and cover point counters, so the runs of `make test` also
give the data of `make coverage`, which only merges it and writes the report. Every C++
compile is made without optimisation, because the tests simulate for less time than an
optimised compile takes.

The figures below come from one run of `.ci/run`, which chose `make -k -j8
--output-sync=target ci` on this 8-core machine, on a clean clone of `44c4558` with an empty
`HOME`, with nothing else running. It passed in 30 minutes of wall time and 228 minutes of CPU
time (user plus system, children included, from `/usr/bin/time`), with at most 4.1 GB in one
process. The steps run side by side on one job server, so the wall time of a step is stretched
by the steps beside it, and the CPU times are the ones to compare.

| step | what it holds | wall | CPU |
|---|---|---|---|
| `make lint` | four lint runs | 0.5 min | 0.6 min |
| `make elab` | two Yosys runs | 0.9 min | 1.4 min |
| `make test`, unit tests | the ten units other than the bank, each built for its builds | 3.5 min (array, the longest) | 19.8 min |
| `make test`, bank unit | both bank testbench builds with counters and 240 runs | 16.7 min | 19.3 min |
| `make test`, top level | three builds and 213 runs | 29.7 min | 122.1 min |
| `make coverage` | merge and report over the data of the runs above | 0.5 min | 0.5 min |
| `make formal-ci` | the SymbiYosys `ci` task | 7.5 min | 8.4 min |
| `make mutants` | four proofs and 26 rows, each one build and one run | 15.2 min | 55.7 min |

The large top-level build with counters is the longest chain. Most of its C++ is the test
tasks that Verilator inlines into the process of each test (`test_maint_ops` alone is one
46 MB file, whose compile takes 4 GB). The builds without the back door compile the random
tests and `test_dirty_victim_both` only. A two-core machine that needs the same CPU time would
take about 115 minutes, inside the two hours of CI but with little to spare (see the known
issues). It has not been measured.

### What CI leaves to make test-full

| runs | why they are left out of CI |
|---|---|
| the second runs of every random and use case 1 test but `uc1_all_features` with the bound checker on the line of request 90 (`dv/tests/list_*_full.txt`), on both builds and on `small_nobackdoor` | they repeat the stimulus of the first runs and reach no other line, branch or cover point |
| `uc1_all_features` seed 1 on the large and small builds (`dv/tests/list_large_full.txt`, `dv/tests/list_small_full.txt`) | a run lasts minutes, because three walks of the whole cache, two of them under traffic, take about 9,000 cycles each: 34,251 to 40,016 cycles and 463 to 495 s of wall time on the large build (seeds 1 to 3), and 33,326 to 34,857 cycles and 206 to 238 s on the small build (seeds 1 to 5), every run passing, at a load of 12 to 18 on 8 cores |
| the runs of directed, array error and reconfiguration tests named in `dv/tests/*/list_full.txt`, each on one build | each of them also runs in CI on the other build, and its run on this build reaches no line, branch or cover point that the CI runs miss |
| the `large_nobackdoor` build and its three runs (`dv/tests/list_large_nobackdoor.txt`) | the small build carries the RAM wrappers compiled as synthesized in CI, and both builds map their tag and data arrays to macros |
| random seeds 3 to 10 of the four bank unit random tests, on both builds | seeds 1 and 2 stay in CI, and the other seeds reach no coverage point that the CI runs miss |

The tools are Verilator 5.052, slang, Yosys with its slang frontend, OpenSTA and the IHP
SG13G2 PDK under `$PDK_ROOT`.

## Measured results

The simulation figures are of the RTL of `ca0ce0c`, which main still has: the performance
tests from the `make perf-*` targets and the unit and walker figures from the CI run above.

| figure | limit | measured | make target |
|---|---|---|---|
| unloaded read hit, AR handshake to first beat | 6 cycles | 5 cycles | `make perf-latency` |
| hit bandwidth, large build, four cores | at least 85% of 4 beats per cycle | 100% (4.0 beats per cycle) | `make perf-bandwidth` |
| commit stall, bank unit test (`commit_victim`) | at most 16 cycles | 2 cycles | `make -C dv/unit/bank test` |
| commit stall at the top level, worst extra delay of a read, on hit and miss traffic that the commits cannot change (`test_commit_stall_same_traffic`) | at most 16 cycles | 1 cycle on both builds (large 26 commits and 600 reads, one read every 16 cycles from each core, small 22 commits and 200 reads, one every 10 cycles) | `make perf-commit` |
| retirement walk of one way in one bank under random traffic, bank unit test (`retire_walk`), large build | none for one bank (2,000 cycles for the whole block under use case 1 traffic) | 546 and 551 cycles (seeds 1 and 2) | `make -C dv/unit/bank test` |
| retirement of a way one of whose lines every core keeps busy with ReadUnique, large build (`test_walker_busy_line`) | within 2,000 cycles of the APB write | 525 cycles, with one ReadUnique of the line completing between the RETIRE write and the walker's write-back of it | `make -C dv test ONLY=test_walker_busy_line BUILDS=large` |
| write-back grants that break the priority rule at the bank and master arbiters, while a fully dirty way retires, every core cleans L2-dirty lines and the memory takes AWs slowly and answers B early (`test_retire_write_priority`, seed 66) | none stated, the rule allows none | 0 on either build. The walker's turn over waiting request write-backs came 3 to 5 times in each bank and 4 times in the master on the large build, and 3 and 5 times in the banks and 3 times in the master on the small build | `make -C dv test ONLY=test_retire_write_priority` |
| streaming misses, large build | none stated | 25 lines per 100 cycles, memory R channel busy 100% | `make perf-stream` |
| way retirement under use case 1 traffic, large build | done within 2,000 cycles of the APB write | 1,497 cycles (256 dirty lines, 1,024 W beats), use case 1 traffic that uses no W beats of its own | `make perf-retire` |
| bandwidth lost to the retirement, same traffic and seed without retirement | at most 15% | 8.1% (1.99 to 1.82 ACE data beats per cycle) | `make perf-retire` |
| worst setup slack, slow corner, 12.5 ns | at least 0 ns | large build 0.119 ns, no failing endpoint (the tag RAM through the resolve stage to the P2 registers). Small build 1.257 ns. Both on `ca0ce0c` | `make synth` |
| cells, flops, SRAM macros, area | none stated | large build 770,046 cells, 114,561 flops, 120 macros, 26.74 mm2. Small build 331,285 cells, 58,471 flops, 34 macros, 12.07 mm2. Both on `ca0ce0c` | `make synth` |
| layout at 80 MHz, slow and fast corners, unit runs of the large build | every net routed, no router DRC violation, no negative setup or hold slack | `axi` and `regs` pass. `port` fails with -0.435 ns of setup at the slow corner and meets hold. `array` routes every net with no DRC violation and fails with -1.573 ns of setup and -0.157 ns of hold at the slow corner (see Layout and the known issues) | `make pnr-<run>` |
| synthesized netlists of `ca0ce0c` from all-X flops in Icarus, reset held one cycle | every valid, ready and interrupt output 0 or 1 | pass on the large build, all 18 known in each of 69 cycles and ready after 64 cycles. Pass on the small build, all 18 known in each of 133 cycles and ready after 128 cycles | `make gl-reset`, `make gl-reset GL_BUILD=small` |
| one top-level test on a synthesized netlist | passes | `uc1_hot` seed 1 passes on the large-build netlist of `ca0ce0c` (3,724 cycles, 638 transactions, 2,173 beats) and on the small-build one (1,946 cycles, 281 transactions, 867 beats), after every cell type is proven equal to its Liberty function (30 equivalences each) | `make gl-test`, `make gl-test GL_BUILD=small` |
| line coverage of `rtl/` | at least 90% | 99.4% (1,992 of 2,004 lines) | `make coverage` |
| branch coverage of `rtl/` | at least 90% | 98.4% (1,175 of 1,194 branches) | `make coverage` |
| cover points of the test plan | every one hit | 176 of 176 | `make coverage` |

## Layout

The large build has 770,046 cells and 120 macros in `make synth`, far past the 40,000 cells
at which the requirements allow a block to be laid out in parts, so `make pnr` lays out units
of the large build at full size from one configuration and SDC (`syn/config.mk`,
`syn/constraints.sdc`): the AXI master, the register block, and the tag and data arrays of one
bank with their 26 macros. The block has one master and one register block, and its four banks
have identical arrays, so these runs cover every kind of macro and the paths into and out of
them. `make pnr-port`, which is not part of `make pnr`, lays out the ingress and snoop port of
core 0 with the low 16 of the 128 bits of every data beat, which keeps all of the control of a
port and an eighth of every data path (The port run in `syn/README.rst`). The runs do not
cover the rest of a bank, the full data width of a port or the wiring between the units, whose
timing is known only from `make synth` (see the known issues). A port that faces another unit
is timed against a budget from `syn/budgets/<run>.sdc`, which `make budgets` derives from the
arrival times of the flat synthesis so that the two sides of a boundary share the cycle.
`syn/README.rst` (Layout) gives the flow settings, the constraints and the reasons for them.

Every run must end with every net routed, no DRC violation left by the router, and no negative
setup or hold slack at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C) corners at 80 MHz.
`syn/pnr_report.py` reads these figures from the flow's reports and fails a run that misses
one or whose reports are incomplete.

| run | contents | logic cells | macros | area | utilisation | setup slack, slow and fast | hold slack, slow and fast | router DRC | nets routed | result | commit |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `axi` | `fl2_axi_master` | 4,340 | 0 | 0.072 mm2 | 59% | 0.372 ns, 1.248 ns | 0.462 ns, 0.192 ns | 0 | 5,307 of 5,307 | pass | `1d21b74` |
| `regs` | `fl2_regs`, `fl2_reconfig`, error log | 6,102 | 0 | 0.085 mm2 | 37% | 0.787 ns, 1.541 ns | 0.427 ns, 0.172 ns | 0 | 6,752 of 6,752 | pass | `1d21b74` |
| `port` | `fl2_ingress`, `fl2_snoop_port` of core 0, 16 of the 128 bits of every data beat | 33,389 | 0 | 0.476 mm2 | 42% | -0.435 ns, 0.531 ns | 0.414 ns, 0.058 ns | 0 | 33,822 of 33,822 | fail (known issues) | `1d21b74` |
| `array` | `fl2_array_ctrl` of one bank | 21,912 | 26 | 3.576 mm2 | 46% | -1.573 ns, -0.560 ns | -0.157 ns, -0.034 ns | 0 | 23,205 of 23,205 | fail (known issues) | `5017df0` |

All figures are from `make pnr-<run>` with the port budgets in the tree, which `make budgets`
generated from the netlist of `ca0ce0c`, on the RTL of main and on a machine shared with other
builds. The `array` run was made on `5017df0`, which has the layout configuration of main.
`make pnr` as a whole has not run. The runs took 11 minutes (`axi`), 18 minutes (`regs`), 115
minutes (`port`) and 205 minutes (`array`), with at most 4.2 GB.

## Coverage

The coverage figures in the table above break down by unit as follows.

| unit | lines | branches |
|---|---|---|
| array | 12 of 12 | 12 of 12 |
| axi | 53 of 53 | 40 of 40 |
| bank | 1,221 of 1,233 | 660 of 674 |
| ingress | 432 of 432 | 224 of 226 |
| mem | 9 of 9 | 4 of 4 |
| regs | 197 of 197 | 167 of 170 |
| snoop | 68 of 68 | 68 of 68 |

These figures are those of the `make coverage` step of the CI run above. They count the 211
runs of the CI lists on the large and small builds, the 240 bank unit runs with random seeds
1 and 2, and the ingress unit test on its three builds.
Verilator puts line points on procedural statements only, so continuous assignments are not
counted. The lines and branches left uncovered, and the exclusions with their reasons, are
listed in `doc/test_plan.rst` (Coverage and Gaps).

## Soak result

`make soak JOBS=5` ran to the end on the RTL and testbench of `6c9e79f`, and has not been
run on a later commit, so its figures are of the RTL of that commit. That run did not
include `uc1_all_features`. It took 1 hour 46 minutes of wall time on an 8-core machine
shared with a synthesis, a layout run, formal runs and other builds (about 45 minutes of
it the two testbench builds) and 4.1 GB at most. Each run watched the line of request 37 *
seed mod 97 with the bound checker.

| runs | tests | seeds | passed |
|---|---|---|---|
| large build | the 23 random and use case 1 tests | 1 to 20 | 460 of 460 |
| small build | the 23 random and use case 1 tests | 1 to 20 | 460 of 460 |
| both builds, 5,000 requests per core | `uc1_stress`, `uc1_conflict`, `uc1_all_types` | 1 to 5 | 30 of 30 |

No run stopped on an assertion, a data mismatch, the cycle watchdog or the wall-clock limit.
The 950 runs watched 415 different lines. The long runs simulated the following cycles.

| test, 5,000 requests per core | large build | small build |
|---|---|---|
| `uc1_stress` | 49,573 to 51,725 | 47,323 to 48,728 |
| `uc1_conflict` | 36,448 to 37,041 | 33,420 to 34,116 |
| `uc1_all_types` | 33,958 to 34,615 | 33,079 to 34,073 |

## Formal proofs

`make formal` runs `make formal-walk`, which drives the proof harness at random in
Verilator, `make formal-walk-state`, and then every SymbiYosys task of
`dv/formal/coherence.sby` on the formal build, one at a time. A task passes only when sby
ends it with return code 0, that is PASS for the bounded and induction tasks and a
counterexample (FAIL, as the task expects) for the reach tasks. Any other status, a
missing one included, fails the target, so `make formal` fails today on the three
induction tasks (see the known issues). `make formal-ci` runs the `ci` task alone and
fails unless sby returns 0. The harness, the invariants, the assumptions and the ABC
reduction are described in `doc/architecture.rst` (Formal proofs).

Each L1 of the harness uses three lines of one set, and the formal build has two ways, so
evictions, back-invalidations and victim write-backs happen inside every task. Every
harness property, every invariant and the bound checker `fl2_coherence_sva` are checked
together by each task.

| task | engine | depth | result | run time | commit |
|---|---|---|---|---|---|
| `ci` (`make formal-ci`) | ABC `dc2`, `&scorr`, `bmc3 -c` (CaDiCaL), bounded | 20 cycles (steps 0 to 19) | pass | 9 minutes 20 seconds at a load of 8 to 16 (model build 7.3 minutes, ABC 2.0) | `fcdafc5` |
| `bmc` | as `ci` | 30 cycles (steps 0 to 29) | pass | 33 minutes at a load of 9 to 18, 22 minutes of process time, model build 7 minutes, step 29 took 5.6 | `d15787b` |
| `bmc_walk` | as `ci`, from the state at cycle 111 of walk seed 1 (`make formal-walk-state`) | 24 cycles after that state (steps 0 to 23) | pass | 26 minutes at a load of 8 to 15, of which the model build and the replay took 10, step 23 took 2.9 | `d15787b` |
| `reach_refill` | as `ci`, from the same state, solving from frame 44 (`bmc3 -S 44`), expects a counterexample, no trace | frames 44 to 55 | reached: a back-invalidation of the watched line at core 1 followed by a read beat of it at core 1, in step 44 | 31 minutes at a load of 16 to 20, of which the model build and the replay took 9 and the SAT call of frame 44 took 21 | `d15787b` |
| `reach_refill` before `-S 44` | as `ci`, solving every frame from 0 | up to 56 cycles | time-out at its 90-minute limit: frames 0 to 40 hold no such event, frame 41 did not finish | 90 minutes at a load of 8 to 20, frame 40 alone took 13 | `fcdafc5` |
| `reach_read` | ABC `dc2`, `bmc3 -c`, expects a counterexample | up to 48 cycles | reached: a read beat of the watched byte at core 0 in step 30, with its trace | 22 minutes at a load of 13 to 18, model build 9 | `7fffbd2` |
| `reach_handover` | as `ci`, expects a counterexample, no trace | up to 48 cycles | reached: a read beat at core 1 after a write by core 0, in step 32 | 18 minutes at a load of 16 to 20 | `d15787b` |
| `prove` | smtbmc with yices, k-induction, k = 8 | unbounded | open: base case passes, the induction step breaks `inv_dir_other_sets` (attempt 3 below) | 14 minutes at a load of 14 to 18 | `bcb9c03` |
| `prove_data` | as `prove` | unbounded | open: base case passes, the induction step breaks `memory_newer` (attempt 3 below) | 13 minutes at a load of 14 to 18 | `bcb9c03` |
| `progress` | as `prove` | unbounded | open: base case passes, the induction step breaks `inv_dir_other_sets` (attempt 3 below) | 6 minutes at a load of 14 to 15 | `bcb9c03` |
| `formal-walk` | Verilator, 20 seeds of 20,000 cycles | | pass on every seed, 44 to 72 back-invalidations of the watched line a seed, longest request 82 cycles | 1 minute 47 seconds with the build at a load of 15 to 17 | `d15787b` |
| `formal-walk-continue` | Verilator, 500 seeds from the walk state, then the same seeds with every L1 and memory delay at zero | up to 1,000 cycles a walk | every walk of the first set reached a read after a back-invalidation, 50 to 971 cycles after the state. In the second set 499 did, 44 to 940 cycles after it, and one had no such read within 1,000 cycles | 2.6 minutes with the build | `d15787b` |

Every run above used the RTL and the harness of `fcdafc5`. The
later commits change only the walk, the Makefile, the engine line of `reach_refill` and
documents. The tasks ran with the sby command of `make formal`, at most two at a time, on
a machine shared with synthesis and other builds, so the times are longer than on an
idle machine. `make formal` as a whole has not been run. The fastest continued walk
(seed 78) was also replayed on the harness in Yosys (`sim`), where the back-invalidation
and the read fall on the same cycles as in Verilator, and the witness of `reach_refill`
replayed on the task's model fails the `reach_refill` assertion.

The first two induction attempts ran the induction step alone (`smtbmc --induction`),
because the bounded tasks already cover the base case to a greater depth. The third ran
each task as `make formal` does, base case and induction step together, and every base
case passed. Each attempt stopped at the
first assertion that the induction step could break, from a state that reset never
reaches:

| task | attempt | invariants | broken in the induction step | unreachable part of the start state |
|---|---|---|---|---|
| `prove` | 1, k = 4 | directory, MSHR, write-back entry and L1 state invariants | `inv_unique_owner` (core 1, third line) | an ingress read slot of core 1 in an unused state encoding next to one sending a unique response for a line outside the harness, while the L2 entry lists both cores |
| `prove` | 2, k = 8 | as 1, with the L1 model and ingress read slot invariants | `inv_slot_read`, `inv_slot_count` (core 0) | an L1 op outside the op encodings and an ingress RACK queue counting three slots of two |
| `prove_data` | 1, k = 8 | as `prove` attempt 2 | `memory_newer` | a last written value that is not the last number handed out, with two memory writes of the line queued |
| `prove_data` | 2, k = 8 | as 1, with L1 op and RACK queue invariants and `inv_golden_issued` | `inv_mshr_line_known` | a request for a line outside the harness inside the ingress or the bank pipeline, which reaches an MSHR within the eight steps |
| `progress` | 1, k = 8 | as `prove_data` attempt 1, with the data properties | `memory_newer` | as `prove_data` attempt 1 |
| `progress` | 2, k = 8 | as `prove_data` attempt 2, without the data properties | `inv_mshr_line_known`, `inv_mshr_victim_known` | as `prove_data` attempt 2 |
| `prove` | 3, k = 8 | every invariant of the table in `doc/architecture.rst` but `inv_l2_current` | `inv_dir_other_sets` | the bank pipeline writes a tag into set 2 in step 6 while the harness lines are in set 1, so the start state holds a request for a line outside the harness set in the ingress or the bank pipeline |
| `prove_data` | 3, k = 8 | every invariant, with the data and memory properties | `memory_newer` | a memory write of the watched line under way from step 0 whose W beat carries 0x3c while memory holds 0x6c and the last number handed out is 0xff, because no invariant ties the data of a write-back in flight to the value numbering |
| `progress` | 3, k = 8 | as `prove` attempt 3, with the progress bound | `inv_dir_other_sets` | as `prove` attempt 3, a tag write by the bank pipeline into set 2 in step 6 while the harness lines are in set 3 |

Apart from `memory_newer` in the first and third data attempts, which broke because the
value bookkeeping of the harness and the data of a memory write in flight are
unconstrained, every attempt broke an invariant before a property. What they show is that an induction proof of this block needs invariants over every queue between the L1
ports and the directory (the ingress dispatch and write buffers, the bank pipeline, the
snoop port and the snoop engine), not only over the directory, the MSHRs and the
write-back entries. The deepest bounded proofs that finish are `bmc` (30 cycles from
reset) and `bmc_walk`.

| property | harness assertion | bound checker | `bmc` | `bmc_walk` | walk |
|---|---|---|---|---|---|
| single writer, each of the three lines | `single_writer` | `sva_single_writer` | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| inclusion, each of the three lines | `inclusion` | `sva_inclusion` | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| data held and read | `data_held`, `data_read` | none | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| memory written only with a newer value | `memory_newer` | none | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| memory current when nothing is dirty | `memory_current` | none | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| invariants (table in `doc/architecture.rst`) | `inv_*` | `sva_unique_owner`, `sva_dir_*`, `sva_mshr_*`, `sva_slot_*` | pass, steps 0 to 29 | pass, steps 0 to 23 after the walk state | pass |
| progress within 128 cycles | `progress` | `sva_progress` (4,000 cycles, simulation only) | not proved, the depth is below the bound | not proved, the depth is below the bound | pass, longest request 82 cycles |

The bound checker's invariants also ran in `make -C dv test BUILDS=small` on the use
case 1, random, first-cycle, walker, maintenance, retirement and reset tests, where every
test passed but the listed known issue `test_retire_write_priority`. The large build's
tests were not rerun with them.

## Known issues

Tests that fail today are listed with their reasons in `dv/known_issues.txt` (top level)
and `dv/unit/bank/known_issues.txt` (bank unit tests). They run in CI and are reported.
Each line gives a pattern of the first error message that it excuses, and only a failure
with a matching message leaves CI passing. The other known issues are:

| issue | reason |
|---|---|
| request waiting for an MSHR | a request that finds no MSHR free is woken when any MSHR of its bank frees, also when it was NACKed in the very cycle an MSHR freed, but the freed MSHR is not kept for it, so the walker, a younger request or a WriteBack or WriteClean merge can take it first and the request waits again, with no bound. Under steady traffic from the other cores one request can starve. A bound needs the freed MSHR kept for the oldest waiter, which takes an age order over every request that can wait (48 per bank in the large build), and is not a small change (see `dv/known_issues.txt`). In `test_retire_write_priority` on the small build (seeds 66 to 68) a request was NACKed for want of an MSHR up to 16 times and served up to 304 cycles after its first such NACK (row H1 of `doc/design_review.rst`) |
| request waiting for a write-back entry | a port request whose decision needs a write-back entry and finds none left is NACKed and woken when an entry is free, but the entry is not kept for it, so another request can take it first and it waits again, with no bound, as for an MSHR. A waiter for a way that is NACKed this way keeps its place in the way queue but not its ways. An internal pass or walker visit that waits for an entry at the arbiter can likewise lose a freed entry to a port request that P1 decides in that cycle. Found by reasoning, no test measures the wait (row J5 of `doc/design_review.rst`) |
| misses on one ARID | a miss behind an older read of its ARID that has not sent its first beat is sent back and performed only after that beat, so the misses of one ARID do not overlap in memory. `test_stream_miss` with `+ids=one` (seed 13, large build, every core reading on ARID 0) streams 6.42 lines per 100 cycles with the memory R channel busy 25.7% of the time, against 25.03 lines and 100% in `make perf-stream`, which draws each read's ARID from 0 to 15 (row L5 of `doc/design_review.rst`). No target is stated for it |
| protocol model with every request and two reads a core | the message-level Murphi model with every request type and two reads on each core's ARID did not finish within 15 minutes (12.4 million states), so `make model` checks every request type with one transaction a core and ReadShared and ReadUnique with two reads a core, and the reads of the other types behind an older read of their ARID are checked only in simulation (see `model/README.rst`) |
| corrected copies | each bank keeps one corrected copy for its correction pass, so a line with a single-bit error found while the copy is taken is corrected on a later read |
| order of a CR against a later write of the same core | the ingress holds a write back until the bank has taken every CR its core gave up to the write's AW, and the ingress checker asserts the rule (`cr_before_write`) in every test. Because the banks take every CR in the cycle after its handshake, no top-level test makes a write wait longer than one cycle for a CR, so only the ingress unit test (`CR order`, with the bank model holding the CR) exercises a long wait |
| `test_commit_stall` on the large build | its reads complete up to 620 cycles later with commits than without, but that is not a stall. Hits and misses are the same in both runs. The workload asks 1.2 memory R beats per cycle, more than the channel carries, so reads queue in the memory model, which answers the due reads in random order. The first difference is one memory AR issued a cycle later, after which the order of every later memory response changes. `test_commit_stall_same_traffic` measures the stall itself |
| CI time on two cores | `.ci/run` took 228 minutes of CPU time on this 8-core machine, so a two-core machine would need about 115 minutes if each step costs the same CPU time there, which leaves little of the two hours CI allows. A two-core run has not been made |
| resets of `uc1_reset` | the test waits 1,500 to 4,000 cycles before each of its three resets while its traffic ends after 3,000 to 3,800 cycles, and it does not check that a reset was made, so seed 1 in CI makes none on either build. It is kept as it is because it passes. `uc1_reset_short` runs the same traffic with eight resets of one or two low edges and fails unless it made them |
| unbounded proofs | single writer, inclusion, the data properties and nothing lost or duplicated have no unbounded proof. Three attempts at k-induction for each (see Formal proofs) ended in induction steps that start from states reset never reaches, in the ingress read slots, the L1 model encodings, the request path into the MSHRs and the bank pipeline, and in the data of a memory write in flight, so invariants over every queue between the ports and the directory, and over the write-back data, are still missing. The deepest bounded proofs are `bmc`, 30 cycles from reset, and `bmc_walk`, 24 cycles from one walk state. The cover statements of the harness are run by no task |
| back-invalidation followed by a read | `reach_refill` reaches one, a back-invalidation at core 1 and a read of the line at core 1 in step 44 from the walk state, but only with `bmc3` solving from frame 44, so it proves nothing about the frames before. The search of every frame from 0 stopped at its 90-minute limit after frame 40, so no bounded proof covers a refill after a back-invalidation. `bmc_walk` covers the back-invalidation of a UniqueDirty copy and the start of its write-back (24 cycles) but not the refill. From reset, the bounded runs are too short for an eviction, because the first fill alone takes about 30 cycles (`reach_read`). The walk reaches 44 to 72 back-invalidations of the watched line a seed, and the data rules check every read after them |
| formal proofs and the current RTL | every task of `make formal` ran on the RTL of `fcdafc5`. Main differs from it by the wake-up of a request NACKed for want of an MSHR in the cycle an MSHR frees, the bound checker's `sva_rack_first`, the write records of the ingress with their count of performed write-backs and the hold of every snoop after a counted B, the way queue of each bank, the sending back of reads behind an older read of their ARID, the hold of snoops by ready read responses, the OKAY answer of every write-back with the lost-line listing of its dropped data, the NACK of port requests that find no write-back entry and the release of the staging register by a clean step without one, so the figures of the deeper tasks in Formal proofs are of the RTL of `fcdafc5`. A later change of the RTL or of the harness invariants is checked by `make formal-ci` in every CI run, and by no deeper task until `make formal` is rerun, which takes about three hours on a shared machine |
| progress bound of the formal build | 128 cycles in the Performance limits of the specification, not proved. A bounded run must go on for 128 cycles after a request to say anything, while `bmc` stops 30 cycles after reset, and all three k-induction attempts of the `progress` task broke on invariants before they reached the age counters. Only the walk checks the bound (longest request 82 cycles) |
| proof harness scope | each L1 has one transaction and one snoop in flight and uses three lines of one set, with the watched byte in the first only; MakeInvalid is left out because it discards the last written value; no L1 writes the watched line while a WriteNoSnoop of it is outstanding; the watched byte is fixed at byte 39, the other bytes are zero and the data arrays start at zero; the proofs fix the tags (0x965a3c and its top two bits flipped by one and two) and leave only the set free, while the walk draws the set and the first tag; APB is tied off and the memory never answers an error. The walk-state tasks start from one state of one walk (seed 1, cycle 111) |
| walk seeds and the walk state | the walk of a seed depends on how Verilator compiles the choice block of `dv/formal/fl2_fv_walk.sv`. An edit of that block that changed no choice before the walk state (an assignment under a condition that was false there) still changed the walk of seed 1 and moved its state to one with three stores instead of four, so every edit of the walk must be checked against the state it leaves (`make formal-walk-state` prints it), and the figures of the walk-state tasks hold for the state described in `doc/architecture.rst` only |
| value numbering of the harness | the watched byte takes the next 8-bit number at every write, so the numbering wraps after 256 writes. An L1 that stores 256 times into a UniqueDirty copy and then writes it back would write memory's own value again, which `memory_newer` would report, so the data properties hold only within 256 writes between two memory writes of the line. No bounded run or walk reaches that, but an unbounded data proof needs another way to name the last value (found by reasoning, no test) |
| `make formal-ci` run time | the 20-cycle `ci` task took 6.8 minutes in the CI run of `f81cc81` on a quiet machine, 8 minutes 19 seconds at a load of 10 to 11 on 8 cores, and 9 minutes 20 seconds at a load of 8 to 16 on `fcdafc5`. The model build (Yosys reading, mapping and writing the graph) takes two thirds to three quarters of it and does not depend on the depth, so a machine busier than a load of about 10 takes the task past ten minutes. The task stops at its 20-minute limit and then fails |
| layout of the arrays (`make pnr-array`) | missed, and listed with the best figures, those of the run in the Layout table. It routes every net with no DRC violation but has -1.573 ns of setup slack at the slow corner and -0.560 ns at the fast one, and -0.157 ns and -0.034 ns of hold, all at the address pins of the data macros. The address of a data macro comes from the bank's P1 register through the MSHR entries, the decision and the PLRU victim choice, so its budget (`data_row`, 12.01 ns) leaves the array less than the 0.70 ns setup time of the macro at the slew of the layout, and the delay cells that hold needs on the same pins add to the setup miss. See `syn/README.rst` (Layout results) |
| layout of a port (`make pnr-port`) | missed in every run, and listed with the best figures. The run on `1d21b74` routes every net with no DRC violation and meets hold at both corners and setup at the fast one, but misses setup at the slow corner by 0.435 ns at the flop that holds every snoop of the core after a counted B (`u_write.hold_all`), on a path from the bank responses (`rsp_head`, budget 8.85 ns) through the response match of the write records and their next state. Forming that flop's next value from the registered record states and the B and WACK handshakes alone would take the response off the path, but that change has not been made or laid out. The path to the R outputs runs from the announced snoop line through the snoop compare of every read slot, the R pick and the slot and beat selects to `ace_rdata` and `ace_rlast`. In a full port those selects drive 128 data bits instead of 16, so that path is longer there than in the run and may miss its 2.5 ns output budget (found by reasoning, not measured) |
| units without a layout | the rest of each bank (pipeline, way queue, MSHRs with their four line buffer macros, victim path, snoop engine), the full data width of the four ports and the wiring between units are not laid out, so their timing is known only from `make synth`, which has no wires and no clock tree. A path between a laid-out unit and a bank is timed in layout only up to the unit port, against a budget that gives the bank half the slack the path has in `make synth` (Port budgets in `syn/README.rst`). For example, the worst path of `make synth` runs from the tag macros of the array run through the resolve stage of the bank, which is in no layout run. A bank cannot be cut down with the same macros, because its 64 sets, 16 ways and 16 MSHRs are exactly what selects them |
| gate-level and RTL runs of one seed | on the large build, `uc1_hot` seed 1 issues different requests from cycle 7 on the netlist and on the RTL build without the back door, before the block takes any, so the two runs cannot be compared cycle by cycle. The port generators share `$urandom`, which is the likely cause, not confirmed. On the small build the two runs agree (see Gate-level simulation in `syn/README.rst`) |
| cover point of a read slot woken at its NACK | the top level reaches it only with `test_refetch_woken_at_nack`, where a read of a failed clean line is NACKed on MSHR 0 in the cycle of the wake-up of an earlier repeat of the same port. A NACK for a busy line can never meet a wake-up in its own cycle, so `uc1_hot` and `uc1_conflict` cannot reach it. Such a read also gets the wake-up of its own repeat a few cycles later, so a lost wake-up only delays it at the top level, and only the ingress unit test fails on one (shown with the wake-up dropped on a copy of the RTL) |
| `make test-full` | has not run as one target. Its runs were made in separate runs on the RTL of main `d85127b` and passed, apart from the known issues, except the three `large_nobackdoor` runs and the second `small_nobackdoor` run, which have not run |
| bound checker in simulation | `fl2_coherence_sva` watches one line per run. `make test` runs every random and use case 1 entry on the line of the first request, `make test-full` runs each a second time on the line of request 90, and `make soak` picks the request from the seed (see Formal proofs in `doc/architecture.rst`). The directed tests watch the line of their first request only. Requests before the watch begins are not followed, so a core that already holds the line is not checked. Data and memory properties have no port-level version, because an L1 store is silent |
