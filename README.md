# Ballater-LDPC

Ballater-LDPC is a GF(64) non-binary LDPC codec subsystem for the NAND read
path of an SSD controller. It decodes with Extended Min-Sum over messages of
n_m (LLR, symbol) couples, using pre-sorted forward-backward check nodes built
from S-bubble elementary nodes, and encodes systematic codes with a closed
staircase parity part. Firmware drives it through AXI4-Lite registers and
descriptor rings in memory, and all data moves through its own AXI4 master.
RECOVER jobs read a page again at offset thresholds over a re-read port to
the flash sequencer and decode the combined reads soft.

```
 AXI4-Lite --> bal_regs -----------------------------------+--> irq
                 | doorbells          completion records ^  |
                 v                                      |  |
             bal_ring_fetch --> bal_job_table ----------+  |
                                  |   bal_recovery -------+--> re-read port
                                  |         |         |
                             bal_encoder  bal_core 0  bal_core 1 (large build)
                                  |         |         |
                                  +---------+---------+--> bal_dma --> AXI4 256-bit master
```

There are two builds with the same ports, register map and 16 code slots.

| Build | Cores | CNPs per core | n_m |
|-------|-------|---------------|-----|
| large | 2     | 16            | 16  |
| small | 1     | 4             | 12  |

## Layout

| Path | Contents |
|------|----------|
| rtl/ | SystemVerilog RTL, `rtl/bal.f` and `rtl/bal_check.f` file lists, bound checkers in `rtl/check/` |
| include/bal_regs.h | register and descriptor header for firmware and the testbench |
| doc/ | specification and user guide (reStructuredText), starting at `doc/index.rst` |
| dv/ | C reference model, unit, core and subsystem testbenches, protocol model, formal proofs, mutants |
| dv/tests/known_issues.txt | the tests that fail on the design as it stands, one line per build and test |
| syn/ | OpenROAD flow configuration and constraints |

## Running

| Command | What it runs |
|---------|--------------|
| `make lint` | Verilator `-Wall` on both tops, each with port-only stand-ins for its CNP and VNP column wrappers, and on each wrapper alone, and slang on both tops |
| `make elab` | Yosys elaboration of the small top with the hierarchy kept and of the large build's differing units one by one, the CNP and VNP read once each at the build's n_m, failing on latches, loops and bad drivers |
| `make test BUILD=large SEED=7` | every unit suite, core bench test and subsystem test of one build |
| `make test BUILD=small TEST=recover_abort` | one test: a unit suite (`cnp`), a core bench test (`core_nominal`), `core`, `top`, or a subsystem test name; several names can be given separated by commas |
| `make mutants` | the drawn RTL mutants of the units whose tests pass |
| `make model` | the Murphi model of the re-read protocol (needs the rumur package) |
| `make fer BUILD=small FRAMES=2000` | frame error rate of the fixed-point model against the floating-point decoder, and the first `FER_RTL_FRAMES` (default 100) frames of each point through the subsystem testbench against the model |
| `make test BUILD=large TEST=throughput_hard SEED=7 THROUGHPUT_JOBS=500` | target 2 over 500 jobs, and likewise with `BUILD=small` (without `THROUGHPUT_JOBS`, `throughput_hard` runs 16 jobs) |
| `make formal` | SymbiYosys proofs of the check node pre-sort and switches and of the job table |
| `make synth` | Yosys synthesis of every distinct unit of both builds, timed at the slow corner with OpenSTA |
| `make pnr BUILD=small` | the stock OpenROAD flow on the units under 40,000 cells, one at a time (see the implementation chapter) |
| `make ci` | what continuous integration runs |

The test command of this repository is `make ci`. It runs lint, elab, the
formal proofs, the mutants of the units whose tests pass, every test of the
small build, and the unit suites and core bench of the large build, skipping
the tests listed in `dv/tests/known_issues.txt`. CI runs none of the large
build's subsystem tests. Their bench took 14 minutes to build with four jobs
on a loaded eight-core machine and simulates about 100 cycles per CPU
second, and CI must finish within 45 minutes on a machine that may have two
cores (known issue 1).

## Features

"Subsystem" means the unit has run inside `bal_top` under the subsystem
testbench.

| Unit | State |
|------|-------|
| Check node processor (`bal_cnp`): weighting, pre-sort by second LLR, switch module, 3 x 22 two-selection S-bubble elementary nodes, compaction that reads each result while its stream arrives, division | unit bench against the model passes, both builds; pre-sort and switch round trip proved by k-induction |
| Variable node lane (`bal_vnp`), merging while the messages arrive; symbol LLR generator (`bal_llr_gen`) | unit benches against the model pass, both builds |
| DMA (`bal_dma`): 16 outstanding bursts each way, realignment, per-client buffers, halt and idle | unit bench passes, 3 and 4 clients |
| Registers, rings, job table, completion writer, recovery sequencer, ladder table and statistics (`bal_regs`, `bal_ring_fetch`, `bal_job_table`, `bal_cpl_writer`, `bal_recovery`, `bal_ladder_table`, `bal_stats`) | host unit bench passes, both builds; job table bounded proof |
| Encoder (`bal_encoder`) | unit bench against the model passes, both builds |
| Decoder core (`bal_core`): loader, soft-read combiner, two-frame layered schedule with early row release, output writer | core bench against the model passes on both builds (all 11 tests, seeds 1 and 7) |
| DECODE_HARD, DECODE_SOFT and ENCODE through rings, DMA and completions | every subsystem test passes on both builds with seed 7, among them `decode_soft` with 1 to 7 reads, `dual_core`, `mixed_dc`, `reset_traffic`, `throughput_hard` over 500 jobs and every SLVERR and abort test (the large build's tests on earlier revisions, known issue 1) |
| RECOVER through the re-read port | every RECOVER test passes on both builds with seed 7, among them `recover_many` with 32 jobs waiting and a 33rd behind them (`recover_abort` also seed 1 on the small build) |
| Statistics: record counts per status, correction sums, busy counts and per-core iteration histograms | host unit bench passes, both builds; the subsystem `stats` test passes on the small build (seed 7) |

## Measured results

Every figure names the command that measured it. Figures marked "model" come
from the C reference model, which the unit benches hold bit-exact to the RTL
of the units it covers.

| Figure | Large | Small | Measured by |
|--------|-------|-------|-------------|
| CNP latency, new check every n_m + 4 cycles | 58 cycles | 58 cycles | `make test TEST=cnp` |
| Slot request to last write-back | 102 cycles | 94 cycles | `make test TEST=core_throughput` |
| VNP lane latency | 19 cycles | 15 cycles | `make test TEST=vnp` |
| Symbol LLR generator latency, eight symbols a cycle | 10 cycles | 10 cycles | `make test TEST=llr_gen` |
| DMA read and write streaming | 1.00 beat a cycle each way | same | `make test TEST=dma` |
| Encoder, cycles per frame (dc 12 Z 128 / dc 16 Z 96 / dc 24 Z 64) | 36 / 36 / 36 | same | `make test TEST=encoder` |
| Target 1, cycles per iteration of the nominal code (at most 180 / 560) | 171.3 (core 0) and 171.7 (core 1) back to back, 317.9 for a lone frame with its load, met (seed 7) | 515.4 back to back, 694.4 for a lone frame with its load, met (seed 7) | `make test BUILD=large TEST=iteration_time`, `BUILD=small` |
| Target 1 in the core bench | 166.2 / 167.4 back to back (seeds 1 / 7), 296.0 lone | 520.1 / 529.8 back to back (seeds 1 / 7), 648.0 lone | `dv/unit/core/run.sh BUILD SEED all` |
| Target 2, sustained DECODE_HARD throughput of 500 back-to-back jobs on the nominal code (at least 1.0 GB/s / 180 MB/s) | 1.511 GB/s, 528,000 user bytes in 125,800 cycles, three iterations a frame, met (seed 7) | 0.247 GB/s, 528,000 user bytes in 769,907 cycles, three iterations a frame, met (seed 7) | `make test BUILD=large TEST=throughput_hard THROUGHPUT_JOBS=500 SEED=7`, `BUILD=small` |
| Target 3, frame errors against floating-point EMS (at most 1.5 times), 2,000 hard-read frames at raw bit error rates 3.4e-3 / 5.2e-3 / 7.4e-3 | FER 2.40e-2 / 0.314 / 0.944 against 2.40e-2 / 0.303 / 0.935, ratio 1.00 / 1.04 / 1.01, met (`make fer BUILD=large FRAMES=2000`, model) | FER 3.35e-2 / 0.379 / 0.955 against 3.15e-2 / 0.370 / 0.951, ratio 1.06 / 1.02 / 1.00, met (model). The RTL decoded the first 100 frames of each point exactly as the model (4, 46 and 98 frame errors, 609, 969 and 1,195 iterations, every record and output byte checked), and the full figure rests on the model held bit-exact on those 300 frames | `make fer BUILD=small FRAMES=2000` |
| Synthesis at 2.78 ns, slow corner, before placement | 2 of 13 units finished, all with positive slack (`bal_job_table` +116 ps) | 9 of 13 units finished, all with positive slack (`bal_job_table` +145 ps), see the implementation chapter | `make synth` |
| Layout at 360 MHz on ASAP7 | not run | no unit finished, see known issue 5 | `make pnr BUILD=small` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built. The failing tests are listed by name in `dv/tests/known_issues.txt`.

1. The large build's subsystem testbench builds in Verilator's hierarchical
   mode (each check node and variable node column compiled once). Its build
   took 14 minutes at four jobs on an eight-core machine under a load
   average of 20 to 30, most of it in compiling the top level's C++, and it
   simulates about 100 cycles per CPU second, so CI does not run it. Every
   one of its 36 tests has passed with seed 7, but not all on one revision
   and none on the latest: 17 on the revision before the job table's
   record release path was reworked for timing, 12 (among them
   `recover_many`, `stats` and `tag_reuse`) on the revision before that,
   and 7 on an earlier one. `make test BUILD=large SEED=7` has not been run
   whole, and no large build subsystem test has been run with another seed.
2. The 500-job runs of target 2 took 57 minutes (large) and 106 minutes
   (small) on the loaded machine, so CI runs `throughput_hard` with 16 jobs.
   The large figure came from the bench binary started with the arguments
   that `make test BUILD=large TEST=throughput_hard THROUGHPUT_JOBS=500
   SEED=7` passes to it (the make command itself was run with 20 jobs), and
   the small figure from that make command. Both ran on the revision before
   the job table's record release path was reworked for timing.
3. Verilator converts every instance anew, and `bal_core` alone at the
   large build's parameters needed 4.4 GB and nine minutes to lint. So
   `make lint` lints each top with port-only stand-ins for its check node
   and variable node column wrappers (`dv/verilator/lint/`), and each
   wrapper as a top of its own. A port change of a wrapper must be copied
   to its stand-in, or the top's lint fails. Yosys reads the small top
   whole, but the large top, with its check node and variable node column
   wrappers as black boxes, had not finished after 7.5 CPU-minutes in the
   slang frontend's process pruning, and `bal_loader` and
   `bal_loader_sweep` alone at the large build's parameters had not
   finished after 40 and 15 minutes on the loaded machine either. So `make
   elab` reads the large build's other differing units one by one, and
   those two, `bal_core` and `bal_top` are not elaborated at the large
   build's parameters. slang reads both tops whole.
4. `make synth` fails because it does not finish every unit. On a machine
   loaded to 26 to 40 on eight cores, the small build finished `bal_vnp`,
   `bal_dma`, `bal_encoder`, `bal_regs`, `bal_job_table`, `bal_ring_fetch`,
   `bal_cpl_writer`, `bal_code_table` and `bal_top`, and the large build
   `bal_regs` and `bal_job_table`. The small build's `bal_recovery` stopped at
   its 60-minute limit inside ABC, its `bal_cnp` and the large build's
   `bal_recovery` were still in ABC at the deadline, and `bal_core`,
   `bal_llr_gen` and the other large build units were not reached. There is no
   total for either build and no check node flip-flop count or area. Every
   unit that finished meets 2.78 ns at the slow corner. The closest is
   `bal_job_table` at +116 ps (large build), after its path from
   `regs_jt_abort_valid` to `jt_rec_end` was fixed in the RTL.
5. `make pnr BUILD=small` has not finished any unit. At the deadline `bal_vnp`
   was in the detailed router's second optimization iteration with 543
   violations left, after a worst setup slack of +511 ps at global routing,
   and `bal_cpl_writer` was in the router's first pass. `bal_ecn`, `bal_regs`
   and `bal_ring_fetch` were not reached. Gate-level simulation of a netlist
   and the reset check from X in Icarus have not been run.
6. The pre-sort proof is split into a count lemma (k-induction, depth 1),
   an order lemma (depth 3) and the rank and round-trip proof (depth 4),
   which takes both lemmas as assumptions. The step that combines them is
   argued in the formal chapter and not checked by the tool. A version that
   proves and assumes each lemma as the same expression in one SymbiYosys
   file did not close its rank step within 30 minutes and is not in the
   repository. The standalone switch proof (depth 1) assumes that the ranks
   form a permutation, which the rank proof shows for one freely chosen
   input at a time, and that link is argued on paper too. The job table is
   proved to a depth of 10 cycles with the recovery ports tied off. `make
   formal` is part of CI (261 s of CPU time).
7. Coverage is not collected.
8. Mutants: of the 30 rows, 27 are killed, rows 13 and 22 are waived as
   equivalent without an eqy or mcy proof, and row 17 (encoder) survives.
   Row 17 adds groups that carry no word to the accumulator, and the
   verification chapter argues that it is equivalent. The unpacker half of
   that argument is proved by k-induction, but no run of SymbiYosys or abc
   proved the accumulator half, and eqy does not apply because the
   equivalence holds only from reset. So the encoder's share is not in CI.
9. A run of `.ci/run` on eight cores took 44 minutes and 229 CPU-minutes
   (user and system), so two cores need at least about 115 minutes. `make
   ci` is projected to need about 120 minutes on two cores, against
   the aim of 45 and the limit of 120, now that the decoder core's ten
   mutant rows (about 20 CPU-minutes) and `make formal` (4.4) have joined
   it. The figures below are CPU time (user and system) of each step run
   on its own with two jobs and without a shared compiler cache, on an
   eight-core machine that other jobs kept at a load average of 25 to 38.
   The two-core time is half the sum, with the parts not measured
   estimated as noted, and was not measured on two cores. The test runs of
   the core and subsystem benches are summed from the simulator's own CPU
   report of each test.

   | Step | What | CPU-minutes |
   |------|------|-------------|
   | lint | `make lint` (4.0 before the stand-ins) | 2.8 |
   | elab | `make elab`, with 13 more large build units (3.2 before) | 4.4 |
   | test-small | unit suites | 20.2 |
   | test-small | core bench, build and ten tests | 12.2 |
   | test-small | subsystem bench build | 13.1 |
   | test-small | 31 of the 36 subsystem tests; the other 5 are estimated at about 15 more from the measured tests of their kind | 54.3 |
   | mutants | `make mutants`, 16 rows of five units and 5 baseline runs, cold cache | 56.1 |
   | test-large | unit suites | 20.5 |
   | test-large | core bench, build and ten tests | 17.0 |
   | not in CI | one decoder core mutant row after its baseline (1.3) and one encoder row with its baseline (2.2); 14 rows come to about 20 | 3.5 |

   Most of it is the subsystem simulations, at about 760 cycles per
   CPU-second in the small build, the C++ compiles of the benches, and the
   host unit's mutant rows, three of which run until the bench's cycle
   watchdog ends them.

10. The address generator gives columns beyond dc wrapped bank numbers, so
    every reader of those fields must mask them with c < dc.
11. `bal_recovery` numbers its timeout-queue items so that an item left
    behind a slow request cannot time out a later request of the same waiting
    entry, read and generation after 16 takes of the entry. The hazard was
    found by reading the RTL. The host bench's slow-head test passes with and
    without that change, so no test has shown the hazard yet.
12. Target 3 on the hardware rests on the model beyond the 100 RTL frames
   of each point. `make fer BUILD=small FRAMES=2000` passed (6 of 6 checks)
   with its RTL part on the revision before the job table's record release
   path was reworked for timing, and took about two hours on a loaded
   machine, so CI runs `fer_rtl` with 3 frames a point. The large build's
   `make fer` has run the model only.
13. Saturation of the statistics counters and the HI-word latch of the 48-bit
    counters are not exercised by any test, because no run reaches 2^32
    events.
14. Verilator 5.052 can convert a hierarchical block twice at once in a
    parallel build and break its compile, so the core and subsystem bench
    scripts build a second time after a failure, each time in an emptied
    folder. A rebuild in a used folder made Verilator convert the design
    without end, because it keeps an unchanged makefile with its old time.
