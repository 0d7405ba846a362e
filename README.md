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
| `make mutants` | the 30 drawn RTL mutants against their tests, and the eqy proof of the row proved equivalent |
| `make coverage BUILD=small` | the build's tests with line, branch and cover point coverage, and the coverage report |
| `make model` | the Murphi model of the re-read protocol (needs the rumur package) |
| `make fer BUILD=small FRAMES=2000` | frame error rate of the fixed-point model against the floating-point decoder, and the first `FER_RTL_FRAMES` (default 100) frames of each point through the subsystem testbench against the model |
| `make test BUILD=large TEST=throughput_hard SEED=7 THROUGHPUT_JOBS=500` | target 2 over 500 jobs, and likewise with `BUILD=small` (without `THROUGHPUT_JOBS`, `throughput_hard` runs 16 jobs) |
| `make formal` | SymbiYosys proofs of the check node pre-sort and switches and of the job table |
| `make synth` | Yosys synthesis of every distinct unit of both builds (each elementary check node shape, LLR generator lane and core RAM shape once), timed at the slow corner with OpenSTA |
| `make pnr BUILD=small` | the stock OpenROAD flow on the units under 40,000 cells, one at a time (see the implementation chapter) |
| `make ci` | what continuous integration runs |

The test command of this repository is `make ci`. It runs lint, elab, the
formal proofs, the mutants, every test of the small build, and the unit
suites, the core bench and five subsystem tests of the large build
(`smoke_decode_hard`, `codeword`, `encode_decode`, `throughput_hard` with 16
jobs and `dual_core`), skipping the tests listed in
`dv/tests/known_issues.txt`. The large build's other subsystem tests are left
out because its bench simulates about 100 cycles per CPU-second and CI must
finish on a machine that may have two cores (known issues 1 and 9).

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
| DECODE_HARD, DECODE_SOFT and ENCODE through rings, DMA and completions | every subsystem test passes on both builds with seed 7, among them `decode_soft` with 1 to 7 reads, `dual_core`, `mixed_dc`, `reset_traffic`, `throughput_hard` over 500 jobs and every SLVERR and abort test (the large build's whole suite on the revision before the last core change, known issue 1) |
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
| Synthesis at 2.78 ns, slow corner, before placement | every unit but `bal_core` finished, all with positive slack (`bal_job_table` +116 ps), no total (known issue 4) | every unit finished, all with positive slack (`bal_job_table` +145 ps), 5.11 million cells, 768,545 um2 and 745,220 flip-flops in all, a check node processor 494,929 cells and 69,303 flip-flops | `make synth`, see the implementation chapter |
| Layout at 360 MHz on ASAP7 | not run | no unit finished, see known issue 5 | `make pnr BUILD=small` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built. The failing tests are listed by name in `dv/tests/known_issues.txt`.

1. `make test BUILD=large SEED=7` was run whole on the revision before the
   symbol LLR generator was split into one instance per loader lane: 54 of
   55 tests passed, among them all 36 subsystem tests, in 2 hours 48
   minutes at four jobs on a loaded eight-core machine (238 CPU-minutes).
   The one failure was `gf_check`, because the machine lacked the galois
   package, which `.ci/run` installs. It passed once galois was installed.
   On the latest revision the large build has run CI's five subsystem
   tests, its core bench and its unit suites. The large subsystem bench
   needs about 21 CPU-minutes to build and simulates about 100 cycles per
   CPU-second, so CI runs only those five of its 36 subsystem tests. No
   large build subsystem test has been run with a seed other than 7.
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
4. `make synth` fails because the large build's `bal_core` did not finish.
   Its run was stopped after 35 minutes with 25 of its about 45 modules
   mapped, so the large build has no total. Every other unit of both builds
   finished and meets 2.78 ns at the slow corner. The closest are
   `bal_job_table` (+116 ps large, +145 ps small) and the elementary check
   node with two bubble rows (+245 ps). The units were run in groups with
   `SYNTH_ONLY` on a loaded machine, never as one `make synth` command.
   Each unit is timed alone against the port budgets of the constraint
   file, so paths across unit boundaries and through a blackbox are not
   timed.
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
7. Coverage: `make coverage BUILD=small` has not run to its end, so there
   are no figures for the whole design, and coverage is not in CI.
   Instrumented tests take about 2.5 times their CPU time (`codeword` 35.4
   CPU-seconds against 13.9) and the instrumented subsystem bench about
   35 % more to build. A partial report over two subsystem tests and the check
   node unit bench gave 87.3 % of lines and 80.9 % of branches, with 14 of
   the 44 cover points hit, which says little about the whole suite. The
   large build's coverage has not been run.
8. Mutants: of the 30 rows, 27 are killed, row 13 is proved equivalent by
   eqy in both builds (run by `make mutants`), and rows 17 (encoder) and
   22 (symbol LLR generator) are waived as equivalent with written reasons,
   the two waivers that the table allows. Neither waiver is backed by a
   tool. For row 17 the unpacker half of the argument is proved by
   k-induction and no engine decided the accumulator half. For row 22 eqy
   had not finished partitioning after 12 minutes, and a SymbiYosys
   comparison passed its base case but failed its induction step on a
   harness that did not tie the two valid pipelines together.
9. A run of `.ci/run` on a clean clone with an empty HOME passed on eight
   cores in 52 minutes and 262 CPU-minutes (user and system), partly beside
   other jobs, so two cores need at least about 131 minutes, against the
   aim of 45 and the limit of 120. Its steps took, in wall time on eight
   cores: lint 277 s, elab 223 s, the small build's tests 1,910 s, the
   large build's unit suites, core bench and five subsystem tests 1,778 s,
   the formal proofs 198 s, and the mutants 1,207 s (5,110 CPU-seconds, of
   them 1,704 in the unmutated runs and 305 in the eqy proof of row 13).
   Most of the time is the simulation of the design itself (a profile of
   the small build's `codeword` test put 43 % in the check node
   processors, 12 % in the variable node columns and 9 % in the symbol LLR
   generator, and about 2 % in the testbench and the model) and the C++
   compiles of the benches. The five large build subsystem tests added
   about 28 CPU-minutes.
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
