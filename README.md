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
  a partial write or the scrubber, is refetched from memory into the same way, and the
  request completes normally.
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
`doc/architecture.rst`, and the review of the plan is kept in `doc/design_review.rst`.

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
| `make perf-commit`, `make perf-retire` | the top-level commit stall and way retirement measurements alone (the commit stall test fails, see the known issues) |
| `make soak` | every random and use case 1 test on seeds 1 to 20 on both builds, one summary line per test (not in CI) |
| `make mutants` | proves the equivalent rows, then applies each of the 30 planted one-line RTL faults to a copy of the RTL and runs its test, which must fail unless the row is waived (see `dv/mutants/README.rst`) |
| `make synth` | full-size synthesis of the large build and slow-corner timing (not in CI, 19 minutes on an otherwise quiet 8-core machine) |
| `make model` | the Murphi models of the protocol and the bank pipeline (not in CI, needs the Debian package rumur) |
| `make formal` | SymbiYosys proofs of the coherence invariants on the formal build and a random walk of the proof harness (not in CI, up to about three and a half hours, fails today, see Formal proofs below) |

`.ci/run` took 51 minutes on an 8-core machine that was also running a synthesis, with
most of the time in the three top-level testbench builds and the mutants; it has not been
timed on an idle machine. The tools are Verilator 5.052, slang, Yosys with its slang
frontend, OpenSTA and the IHP
SG13G2 PDK under `$PDK_ROOT`.

## Measured results

| figure | limit | measured | make target |
|---|---|---|---|
| unloaded read hit, AR handshake to first beat | 6 cycles | 5 cycles | `make perf-latency` |
| hit bandwidth, large build, four cores | at least 85% of 4 beats per cycle | 100% (4.0 beats per cycle) | `make perf-bandwidth` |
| commit stall, bank unit test (`commit_victim`) | at most 16 cycles | 2 cycles | `make -C dv/unit/bank test` |
| retirement walk of one way in one bank under random traffic, bank unit test (`retire_walk`), large build | none for one bank (2,000 cycles for the whole block under use case 1 traffic) | 614 to 777 cycles | `make -C dv/unit/bank test` |
| streaming misses, large build | none stated | 25 lines per 100 cycles, memory R channel busy 100% | `make perf-stream` |
| way retirement under use case 1 traffic, large build | done within 2,000 cycles of the APB write | 1,491 cycles (256 dirty lines, 1,024 W beats), use case 1 traffic that uses no W beats of its own | `make perf-retire` |
| bandwidth lost to the retirement, same traffic and seed without retirement | at most 15% | 8.2% (2.09 to 1.92 ACE data beats per cycle) | `make perf-retire` |
| worst setup slack, large build, slow corner, 12.5 ns | at least 0 ns | -2.635 ns, 1,593 failing endpoints (not met) | `make synth` |
| cells, flops, SRAM macros, area (large build) | none stated | 654,794 cells, 103,034 flops, 120 macros, 24.77 mm2 | `make synth` |

## Soak result

`make soak` was last run before the directory kept a core as owner when it keeps
UniqueClean after a CleanShared snoop. It was stopped after seeds 1
to 7 of every test (323 of the 920 runs) because the machine it shared was overloaded, so
seeds 8 to 20 have not been run. Every failure was that one directory fault, which
`test_clean_shared_unique` reproduces: `rand_clean_shared` failed on every seed of both
builds, `uc1_all_types` on six large and three small seeds, and `uc1_stress` on large seeds
2, 3, 5, 6 and 7 and small seeds 5, 6 and 7. The other 20 tests passed every seed that ran
on both builds. After the directory fix (commit `4e9f108`), those eight `uc1_stress` seeds
were run again and passed, and `rand_clean_shared` and `uc1_all_types` pass on the seeds of
their lists. `make soak` as a whole has not been run since.

## Formal proofs

`make formal` runs the SymbiYosys tasks of `dv/formal/coherence.sby` on the formal build
and, first, `make formal-walk`, which drives the same harness at random in Verilator. It
fails on any task whose status is not PASS, a missing status included. The harness and its
assumptions are described in `doc/architecture.rst` (Formal proofs). Every property below
is checked by every task, and the bound checker `fl2_coherence_sva` is checked with them.

| task | engine | depth | result | run time |
|---|---|---|---|---|
| `prove` | smtbmc yices, bounded | 28 cycles | no result: steps 0 to 21 passed, then the run was stopped while step 22 had been in the solver for 18 minutes | 70 minutes to step 21, 88 in all |
| `deep` | abc bmc3, bounded | 60 cycles | no result: frames 0 to 22 passed, then stopped to free memory for other runs | 20 minutes to frame 22 |
| `cover` | smtbmc yices, cover | 30 cycles | not run to the end | |
| `formal-walk` | Verilator, 20 seeds of 20,000 cycles | | pass | 2 minutes with the build |

| property | harness assertion | bound checker | bounded proof | walk |
|---|---|---|---|---|
| single writer | `single_writer` | `sva_single_writer` | steps 0 to 21 only | pass |
| inclusion | `inclusion` | `sva_inclusion` | steps 0 to 21 only | pass |
| data held and read | `data_held`, `data_read` | none | steps 0 to 21 only | pass |
| memory written only with a newer value | `memory_newer` | none | steps 0 to 21 only | pass |
| memory current when nothing is dirty | `memory_current` | none | steps 0 to 21 only | pass |
| progress within 128 cycles | `progress` | `sva_progress` (4,000 cycles, simulation only) | not reached, the depth is below the bound | pass, longest request 78 cycles |

The `prove` and `deep` runs were made on a shared machine at a load of about 20 on 8 cores,
with the harness as first committed and the RTL before the MSHR was split into
`fl2_mshr_entries` and `fl2_mshr_stage`. The ReadNoSnoop data rule, the sampling of the
assertions at the clock edge and the split RTL have only been through the walk. Each step
of `prove` past step 18 took several minutes. The watched byte is read at cycle 29 at the
earliest (one miss with every ready high), so the bounded proofs cover reset,
initialisation and the first requests, not a completed transaction. The walk reaches about
400 reads, 430 snoops (about 40 of them crossing a WriteBack or WriteClean) and 110 memory
writes of the line per seed and is the only check of the two-core cases so far.

## Known issues

Tests that fail today are listed with their reasons in `dv/known_issues.txt` (top level)
and `dv/unit/bank/known_issues.txt` (bank unit tests). They run in CI and are reported,
but do not fail it. The other known issues are:

| issue | reason |
|---|---|
| write between a failed read and its refetch | a WriteBack that writes some whole words of a failed clean line before its refetch starts makes the line L2-dirty, so the refetch is dropped and the unwritten failed word answers SLVERR although memory still held it (found by reasoning, no test) |
| corrected copies | each bank keeps one corrected copy for its correction pass, so a line with a single-bit error found while the copy is taken is corrected on a later read |
| timing | `make synth` reports -2.635 ns worst setup slack at 80 MHz on the slow corner, 1,593 failing endpoints, for the RTL as it now stands. Two rounds of pipelining had brought the block from -4.645 ns to -0.062 ns before the way walker, the error handling and the way-wait wake-ups landed, and those put the request select and the tag RAM paths back over the period. `syn/README.rst` lists the figures, the paths and the changes. |
| wake-up of a miss waiting for a way | such a miss is woken by any release in its set, except while its port has another request waiting on the same MSHR for that MSHR's line (a line waiter, a merged reader or a WriteNoSnoop being prepared); it then waits for that MSHR to end, which can be a whole memory read longer (found by the bank unit random tests) |
| order of a CR against a later write of the same core | the bank must take a snoop response before any write its core issues after it, and the RTL gets this from pipeline latency (a CR reaches the bank the cycle after its handshake, a write needs AW, four W beats and P0 to P2); a bound assertion checks only that every CR is taken when offered, so a change that delays CRs into the bank would break the rule unseen (found by the directory model) |
| commit stall at the top level | `test_commit_stall` on the large build sees a read complete up to 888 cycles later in a run with commits than in the same run without them, against the limit of 16; the bank unit test measures a stall of 2 cycles, and whether the top-level difference is a stall or the other allocations that the new masks cause has not been analysed |
| allocation check during a retirement | the testbench accepts a line in a retiring way only if its memory read went out within 8 cycles of the RETIRE write; the specification does not state such a window |
| file size | `fl2_bank.sv` has about 640 lines that are not blank or comments, past the guide of about 600 lines of logic, most of them instance connections of the bank's units; it has not been split |
| coverage target | not built yet |
| `make formal` | fails: no proof task reaches a completed transaction within its time, see Formal proofs. The `prove` task passed steps 0 to 21 of 28 in 70 minutes and was stopped in step 22, `deep` (abc bmc3) passed frames 0 to 22 in 20 minutes before it was stopped, and `cover` was not run to the end |
| progress bound of the formal build | 128 cycles in the Performance limits of the specification, not proved, only checked by the walk |
| proof harness scope | the L1s use one line only, so evictions, back-invalidation, victim write-backs and way reservations are never exercised by the proofs or the walk; MakeInvalid is left out because it discards the last written value; no L1 writes the line while a WriteNoSnoop of it is outstanding; the watched byte is fixed at byte 39, the other bytes are zero and the data arrays start at zero; APB is tied off and the memory never answers an error |
| bound checker in simulation | `fl2_coherence_sva` watches the line of the first request after reset in each test, so later lines of a test are not checked by it; data and memory properties have no port-level version, because an L1 store is silent |
