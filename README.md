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
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both tops with the hierarchy kept, the CNP and VNP read once each at the build's n_m, failing on latches, loops and bad drivers |
| `make test BUILD=large SEED=7` | every unit suite, core bench test and subsystem test of one build |
| `make test BUILD=small TEST=recover_abort` | one test: a unit suite (`cnp`), a core bench test (`core_nominal`), `core`, `top`, or a subsystem test name; several names can be given separated by commas |
| `make mutants` | the drawn RTL mutants of the units whose tests pass |
| `make model` | the Murphi model of the re-read protocol (needs the rumur package) |
| `make fer BUILD=small FRAMES=2000` | frame error rate of the fixed-point model against the floating-point decoder, and the first `FER_RTL_FRAMES` (default 100) frames of each point through the subsystem testbench against the model |
| `BAL_TB_ARGS=+THROUGHPUT_JOBS=500 bash dv/tb/run.sh BUILD=small TEST=throughput_hard` | target 2 over 500 jobs (the `throughput_hard` test of `make test` runs 16) |
| `make formal` | SymbiYosys proofs of the check node pre-sort and switches and of the job table |
| `make synth` | Yosys synthesis of every distinct unit of both builds, timed at the slow corner with OpenSTA |
| `make pnr BUILD=small` | the stock OpenROAD flow on the units under 40,000 cells, one at a time (see the implementation chapter) |
| `make ci` | what continuous integration runs |

The test command of this repository is `make ci`. It runs lint, elab, the
mutants of the units whose tests pass, every test of the small build, and
the unit suites and core bench of the large build, skipping the tests listed
in `dv/tests/known_issues.txt`. The large build's subsystem tests are not in
CI because their testbench takes over an hour to compile (known issue 1).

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
| Decoder core (`bal_core`): loader, soft-read combiner, two-frame layered schedule with early row release, output writer | core bench against the model passes on both builds (all 10 tests, seeds 1 and 7) |
| DECODE_HARD, DECODE_SOFT and ENCODE through rings, DMA and completions | subsystem tests pass on the small build (seed 7), among them `decode_soft` with 1 to 7 reads, `dual_core`, `mixed_dc`, `reset_traffic` and every SLVERR and abort test; on the large build `smoke_decode_hard`, `codeword`, `decode_hard_random`, `decode_hard_nominal`, `encode`, `dual_core`, `unaligned`, `slverr_read`, `slverr_write` and `iteration_time` pass (seed 7) |
| RECOVER through the re-read port | every RECOVER test passes on the small build (seed 7, `recover_abort` also seed 1); not run on the large build |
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
| Target 1 in the core bench | 169.3 / 171.4 back to back (seeds 1 / 7), 296.0 lone | 521.4 back to back, 648 lone | `make test TEST=core_throughput` |
| Target 2, sustained DECODE_HARD throughput of 500 back-to-back jobs on the nominal code (at least 1.0 GB/s / 180 MB/s) | not measured | 500 jobs not run; 0.230 GB/s over the 16 jobs of `make test BUILD=small TEST=throughput_hard` (seed 7, three iterations a frame) | `BAL_TB_ARGS=+THROUGHPUT_JOBS=500 bash dv/tb/run.sh BUILD=small TEST=throughput_hard` |
| Target 3, frame errors against floating-point EMS (at most 1.5 times), 2,000 hard-read frames at raw bit error rates 3.4e-3 / 5.2e-3 / 7.4e-3 | FER 2.40e-2 / 0.314 / 0.944 against 2.40e-2 / 0.303 / 0.935, ratio 1.00 / 1.04 / 1.01, met (`make fer BUILD=large FRAMES=2000`, model) | FER 3.35e-2 / 0.379 / 0.955 against 3.15e-2 / 0.370 / 0.951, ratio 1.06 / 1.02 / 1.00, met | `make fer BUILD=small FRAMES=2000` (model) |
| Synthesis at 2.78 ns, slow corner, before placement | 2 of 13 units finished, all with positive slack (`bal_job_table` +116 ps) | 9 of 13 units finished, all with positive slack (`bal_job_table` +145 ps), see the implementation chapter | `make synth` |
| Layout at 360 MHz on ASAP7 | not run | no unit finished, see known issue 5 | `make pnr BUILD=small` |

## Known issues

Each line is a failing test, a missed or unmeasured target, or a feature not
yet built. The failing tests are listed by name in `dv/tests/known_issues.txt`.

1. The large build's subsystem testbench builds in Verilator's hierarchical
   mode (each check node and variable node column compiled once), but its
   build took 69 minutes at four jobs on a loaded machine, so CI does not run
   it. Of its tests, ten pass with seed 7 (see Features), and the others have
   not been seen to pass and are listed by name. `make test BUILD=large
   SEED=7` has not been run whole.
2. Target 2 is not measured over 500 jobs on either build. The small build
   gives 0.230 GB/s over 16 jobs. The 500-job run of the large build had not
   finished after 30 minutes.
3. Verilator lints flat, and `bal_core` alone at the large build's
   parameters needed 4.4 GB and nine minutes, so `make lint` lints the small
   top whole and the large build's differing units one by one. Yosys did not
   read the large top within an hour, so `make elab` also reads the large
   build unit by unit. slang reads both tops whole.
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
5. `make pnr BUILD=small` has not finished any unit. `bal_vnp` was in the
   router's first optimization iteration at the deadline, with a worst setup
   slack of +511 ps after global routing, and `bal_cpl_writer` was in global
   routing. `bal_ecn`, `bal_regs` and `bal_ring_fetch` were not reached.
   Gate-level simulation of a netlist and the reset check from X in Icarus
   have not been run.
6. The pre-sort proof is split into a count lemma, an order lemma and the
   rank and round-trip proof, each proved by k-induction; the step that
   combines them is argued in the formal chapter and not checked by the
   tool. The standalone switch proof assumes that the ranks form a
   permutation. The job table is proved to a depth of 10 cycles with the
   recovery ports tied off. `make formal` is not part of CI.
7. Coverage is not collected.
8. Mutants: of the 30 rows, 25 are killed, rows 13 and 22 are waived as
   equivalent without an eqy or mcy proof, and rows 17 (encoder), 27 and 31
   (decoder core) survive. Row 27 removes the known-zero flag of shortened
   lanes and no test compares those flags. So the encoder's and the decoder
   core's shares are not in CI.
9. `.ci/run` on a 2-core machine is well over 45 minutes. A run of `.ci/run`
   on eight cores took 42 minutes and 123 CPU-minutes, without the host
   suites, most mutant rows and ten tests that were listed then and run
   separately since. Those add about 100 CPU-minutes, so two cores need at
   least about 112 minutes. Most of it is the small build's subsystem
   simulations.
10. The core bench prints a slot-start-to-release figure of 102 cycles against
    a budget of 78 in the small build and 114 against 82 in the large build
    (82 in the throughput test alone) without failing. The budget formula or
    the measurement is wrong.
11. The core checker forbids a read and a write of one word in the same
    cycle but has no assertion for a read that comes before the pending
    write of its word.
12. The address generator gives columns beyond dc wrapped bank numbers, so
    every reader of those fields must mask them with c < dc.
13. The encoder can return results out of job order when a job is dropped.
14. `bal_recovery` numbers its timeout-queue items so that an item left
    behind a slow request cannot time out a later request of the same waiting
    entry, read and generation after 16 takes of the entry. The hazard was
    found by reading the RTL. The host bench's slow-head test passes with and
    without that change, so no test has shown the hazard yet.
15. Every small build subsystem test passes with seed 7. `fer_rtl` runs 3
    frames of each channel point in `make test`; `make fer` with its 100 RTL
    frames a point has not been run, so the frame error rate of the RTL
    (target 3 on the hardware) rests on the model, held bit-exact on those 9
    frames and in the other subsystem tests.
16. Saturation of the statistics counters and the HI-word latch of the 48-bit
    counters are not exercised by any test, because no run reaches 2^32
    events.
17. Verilator 5.052 can convert a hierarchical block twice at once in a
    parallel build. Every build here succeeded, but a build that fails inside
    a block's folder must be run again.
