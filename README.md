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
| `make elab` | Yosys elaboration of each build's top whole with the hierarchy kept, the check node processor, its elementary nodes, the variable node and LLR generator lanes and the macro models read once per shape, failing on latches, loops, bad drivers and resized blackbox ports |
| `make test BUILD=large SEED=7` | every unit suite, core bench test and subsystem test of one build |
| `make test BUILD=small TEST=recover_abort` | one test: a unit suite (`cnp`), a core bench test (`core_nominal`), `core`, `top`, or a subsystem test name; several names can be given separated by commas |
| `make test FORM=short` | the short form of the subsystem tests that decode many frames, as CI runs them (verification chapter, Short form) |
| `make mutants` | the 30 drawn RTL mutants, each on a copy, against the test step's command for its test (seed 7), taking the unmutated verdict from that step's fresh result, one run of each bench first so that the bench's other rows find its objects in the compiler cache, and the eqy proof of the row proved equivalent |
| `make coverage BUILD=small` | the build's tests instrumented for line, branch and cover point coverage, and the coverage report (`make test COVERAGE=1` runs them instrumented, `make coverage-report` reports) |
| `make model` | the Murphi model of the re-read protocol (needs the rumur package) |
| `make model-faults` | copies of the Murphi model, each with one planted fault, every one of which must fail |
| `make fer BUILD=small FRAMES=2000` | frame error rate of the fixed-point model against the floating-point decoder, and the first `FER_RTL_FRAMES` (default 100) frames of each point through the subsystem testbench against the model |
| `make test BUILD=large TEST=throughput_hard SEED=7 THROUGHPUT_JOBS=500` | target 2 over 500 jobs, and likewise with `BUILD=small` (without `THROUGHPUT_JOBS`, `throughput_hard` runs 16 jobs) |
| `make formal` | SymbiYosys proofs of the check node pre-sort and switches, of the job table with its recovery ports free (k-induction) and with the recovery sequencer (bounded), and of the statistics counters |
| `make synth` | Yosys synthesis of every distinct unit of both builds (each elementary check node shape, LLR generator lane and core RAM shape once), timed at the slow corner with OpenSTA, then `bal_cnp`, `bal_core` and `bal_top` timed again with their units as extracted timing models |
| `make pnr BUILD=small` | the stock OpenROAD flow on every run of the Layout table (`PNR_UNITS`), each block of a hierarchical run before its parent, several at once while their declared peak memory stays within `PNR_MEMORY_GB` (18 GB), each with `PNR_CORES` threads (2), and a table of their figures (implementation chapter, Layout) |
| `make gls BUILD=small` | the flow's synthesized netlists of every run of the Layout table: a reset check from X in Icarus with the ASAP7 cell models for each unit with a control output (a parent with its blocks' netlists, after `make pnr` in the same `OUT`), and the variable node, check node processor, host, encoder and core benches on the netlists in Verilator |
| `dv/gls/bal_gls_top.sh small UNIT...` | `smoke_decode_hard` with the named units' `make synth` netlists in place of their RTL (implementation chapter, Subsystem test on netlists) |
| `make ci` | what continuous integration runs |

The test command of this repository is `make ci`, sized for a machine with
two cores. It runs lint, elab, the formal proofs (without the histogram
proof `bal_stats_hist`), every test of the small build instrumented for
coverage with the coverage report after them, the mutants, and four
subsystem tests of the large build (`smoke_decode_hard`, `dual_core`,
`decode_soft` and `recover_abort`, which run both cores, the recovery
ladder and DECODE_SOFT), skipping the tests listed in
`dv/tests/known_issues.txt`. Every test runs with seed 7 and the subsystem
tests in their short form. The full forms and the large build's unit
suites, core bench and other 38 subsystem tests run only under `make
test`, because CI must finish within an hour on two cores (known issue 7
gives the measured run).

## Features

"Subsystem" means the unit has run inside `bal_top` under the subsystem
testbench.

| Unit | State |
|------|-------|
| Check node processor (`bal_cnp`): weighting, pre-sort by second LLR, switch module, 3 x 22 two-selection S-bubble elementary nodes, compaction that reads each result while its stream arrives, division | unit bench against the model passes, both builds, and the pre-sort and switch round trip are proved by k-induction |
| Variable node lane (`bal_vnp`), merging while the messages arrive; symbol LLR generator (`bal_llr_gen`) | unit benches against the model pass, both builds |
| DMA (`bal_dma`): 16 outstanding bursts each way, realignment, per-client buffers, halt and idle | unit bench passes, 3 and 4 clients |
| Registers, rings, job table, completion writer, recovery sequencer, ladder table and statistics (`bal_regs`, `bal_ring_fetch`, `bal_job_table`, `bal_cpl_writer`, `bal_recovery`, `bal_ladder_table`, `bal_stats`) | host unit bench passes on both builds (seed 7, and earlier also seeds 1 to 5 small and 1 large). The job table is proved by k-induction at four entries with its recovery ports free, and 8 cycles deep with the recovery sequencer, and its share of the ladder bound is asserted in its checker. The statistics counters have bounded proofs (20 cycles, histograms 17) |
| Encoder (`bal_encoder`) | unit bench against the model passes, both builds |
| Decoder core (`bal_core`): loader, soft-read combiner, two-frame layered schedule with early row release, output writer | core bench against the model passes on both builds (all 12 tests with seed 7, and the 11 earlier tests also with seed 1) |
| DECODE_HARD, DECODE_SOFT and ENCODE through rings, DMA and completions | every subsystem test passes on both builds with seed 7 (`make test BUILD=large SEED=7` and `BUILD=small`, whole), and the large build's also with seed 1, among them `decode_soft` with 1 to 7 reads, `dual_core`, `mixed_dc`, `reset_traffic`, `throughput_hard` over 500 jobs and every SLVERR and abort test |
| RECOVER through the re-read port | every RECOVER test passes on both builds with seed 7 in its full form (and in its short form in CI's small build run), and on the large build also with seed 1, among them `recover_many` with 32 jobs waiting and a 33rd behind them and `recover_timeouts`, whose ladder meets every timeout. The scoreboard checks every tag of every subsystem test against a bound built from the interface specification's limits |
| Statistics: record counts per status, correction sums, busy counts and per-core iteration histograms | host unit bench passes, both builds; the subsystem `stats` test passes on both builds (seed 7) |

## Measured results

Every figure names the command that measured it. Figures marked "model" come
from the C reference model, which the unit benches hold bit-exact to the RTL
of the units it covers.

| Figure | Large | Small | Measured by |
|--------|-------|-------|-------------|
| CNP latency, new check every n_m + 4 cycles | 58 cycles | 58 cycles | `make test TEST=cnp` |
| Slot request to last write-back | 103 cycles | 95 cycles | `make test TEST=core_throughput` |
| VNP lane latency | 19 cycles | 15 cycles | `make test TEST=vnp` |
| Symbol LLR generator latency, eight symbols a cycle | 10 cycles | 10 cycles | `make test TEST=llr_gen` |
| DMA read and write streaming | 1.00 beat a cycle each way | same | `make test TEST=dma` |
| Encoder, cycles per frame (dc 12 Z 128 / dc 16 Z 96 / dc 24 Z 64) | 36 / 36 / 36 | same | `make test TEST=encoder` |
| Target 1, cycles per iteration of the nominal code (at most 180 / 560) | 171.8 (core 0) and 171.8 (core 1) back to back, 320.6 for a lone frame with its load, met (seed 7) | 515.5 back to back, 696.9 for a lone frame with its load, met (seed 7) | `make test BUILD=large TEST=iteration_time SEED=7`, `BUILD=small` |
| Target 1 in the core bench | 168.6 back to back, 298.0 lone (seed 1, an earlier revision, core chapter, Results) | 519.8 back to back, 650.0 lone (seed 1, an earlier revision) | `make test BUILD=large TEST=core`, `BUILD=small` |
| Target 2, sustained DECODE_HARD throughput of 500 back-to-back jobs on the nominal code (at least 1.0 GB/s / 180 MB/s) | 1.509 GB/s, 528,000 user bytes in 125,935 cycles, three iterations a frame, met (seed 7) | 0.247 GB/s, 528,000 user bytes in 769,899 cycles, three iterations a frame, met (seed 7) | `make test BUILD=large TEST=throughput_hard THROUGHPUT_JOBS=500 SEED=7`, `BUILD=small` |
| Target 3, frame errors against floating-point EMS (at most 1.5 times), 2,000 hard-read frames at cell spreads 0.355 / 0.365 / 0.375 (raw bit error rates 2.43e-3 / 3.08e-3 / 3.83e-3) | FER 7.50e-3 / 1.80e-2 / 5.10e-2 against 5.50e-3 / 1.40e-2 / 4.65e-2, ratio 1.36 / 1.29 / 1.10, met (model, `make fer BUILD=large FRAMES=2000`, whose RTL part stopped when its testbench build was killed for lack of memory, so the large build's RTL has decoded none of these points' frames) | FER 9.00e-3 / 2.25e-2 / 6.70e-2 against 7.50e-3 / 1.95e-2 / 6.55e-2, ratio 1.20 / 1.15 / 1.02, met (model). The RTL decoded the first 100 frames of each point exactly as the model (1, 1 and 6 frame errors, 466, 553 and 698 iterations) | `make fer BUILD=small FRAMES=2000`, which passed whole on this revision; every record and output byte of the RTL frames checked, and the full figure rests on the model held bit-exact on those 300 frames (known issue 8) |
| Synthesis at 2,777 ps, slow corner, before placement, each unit timed alone | met by every unit, the smallest slacks `bal_job_table` +78.8 ps, `bal_ecn_2x2` +283.9 ps and `bal_recovery` +469.7 ps; 30,395,404 cells, 4,225,663.7 um2, 3,711,136 flip-flops and 1,673 macros in all | met by every unit, the smallest slacks `bal_job_table` +166.7 ps, `bal_ecn_2x2` +336.2 ps and `bal_recovery` +469.7 ps; 4,912,054 cells, 744,086.6 um2, 709,520 flip-flops and 637 macros in all | `make synth` |
| Timing with held units as extracted models | `bal_cnp` +1,127.3 ps, `bal_core` +703.0 ps, `bal_top` +343.9 ps, met | `bal_cnp` +1,172.7 ps, `bal_core` +1,085.9 ps, `bal_top` +459.4 ps, met | `make synth` (its boundary step, `make synth-boundary` alone) |
| Layout at 360 MHz on ASAP7 (2,777 ps, 3.898 fF on every output) | not run | 39 of the 59 runs of the Layout table routed clean on this revision, among them the three shallowest check node parts with settings of their own; the rest have no finished run under these constraints, and four units missed twice (known issue 3) | `make pnr BUILD=small PNR_UNITS=...` |
| Line and branch coverage, cover points (at least 90 %, every point) | not run | 98.8 % of lines, 98.5 % of branches, 46 of 46 checker cover properties, every testbench cover point (seed 7, short form) | `make ci` (`ci-test-small`, `ci-coverage-small`) |

## Layout table

Every module of the small build that holds logic of its own, and the run
that lays it out. Cells are from `make synth` (small build) unless marked
"flow", which is the flow's own synthesis of the layout configuration. A
module's own cells leave out the modules that have rows of their own. A run
written as parent/block hardens a block of a hierarchical run, which is laid
out before its parent and placed in it as a macro (implementation chapter,
Layout). A module not named here is a submodule laid out with the unit that
holds it (`bal_fifo`, `bal_llr_merge`, `bal_cnp_count`, `bal_dma_funnel`,
`bal_dma_arbiter`), or a wrapper or column of lanes with no logic of its own
(`bal_cnp_small`, `bal_cnp_large`, `bal_vnp_column_small`,
`bal_vnp_column_large`). The results of `make pnr BUILD=small` are in the
implementation chapter (Layout results).

| Module | Cells | Layout run and size | State |
|--------|-------|---------------------|-------|
| `bal_ecn` 2 x 2, 1 x 2, 1 x 1 bubbles | 8,038, 6,390, 5,371 | `bal_ecn_2x2`, `bal_ecn_1x2`, `bal_ecn_1x1`, whole | all three routed clean |
| `bal_vnp` | 8,043 | `bal_vnp`, whole | routed clean |
| `bal_cnp_presort` with its rank counters | 7,941 flow | `bal_cnp_presort`, whole | routed clean |
| `bal_cnp_compact`, 24 in a processor | 447 flow | `bal_cnp_compact`, `NM = 12` | routed clean |
| `bal_cnp` own logic | 1 flow (37 instances) | none | wiring only |
| `bal_cnp_start_line`, the start delay lines of the processor (58 stages) and of its network (49) | 118 flow at 58 | `bal_cnp_start_line`, `LENGTH = 58` | routed clean |
| `bal_cnp_entry`: weighting, certain-zero substitution, parity and pre-sort keys | 5,091 flow | `bal_cnp_entry`, `NM = 12` | routed clean |
| `bal_cnp_switch`, input switch (13-bit lanes to sorted positions) and output switch (12-bit couples back to the inputs), combinational | 7,413 and 11,166 flow | `bal_cnp_switch_to_sorted`, `bal_cnp_switch_to_input`, whole each | `bal_cnp_switch_to_input` routed clean, `bal_cnp_switch_to_sorted` no clean run (known issue 3) |
| `bal_cnp_append`, the sorted streams with their four invalid positions | 1,224 flow | `bal_cnp_append`, `NM = 12` | routed clean |
| `bal_cnp_context`, the context FIFO (`bal_fifo`) with the inverse coefficient table | 10,249 flow | `bal_cnp_context`, `DEPTH = 5` | routed clean |
| `bal_cnp_divide`, division and output registers | 2,814 flow | `bal_cnp_divide`, `NM = 12` | routed clean |
| `bal_cnp_phase`, two over n_m couples (entry, read) and two over T positions (switch, compaction) | 30 and 29 flow | `bal_cnp_phase_nm`, `LENGTH = 12`, and `bal_cnp_phase_slot`, `LENGTH = 16` | both routed clean |
| `bal_cnp_network` own logic | 1 flow (179 instances) | none | wiring only |
| `bal_cnp_delay`, 51 shapes of 13 or 14 bits and 1 to 46 stages in the network (21,166 flip-flops) | 658 flow at 14 x 46 | `bal_cnp_delay_46`, `WIDTH = 14`, `DELAY = 46`, the deepest line | routed clean |
| `bal_llr_gen`, one symbol a cycle as the sweep holds it | 25,375 flow | block `bal_loader_sweep/bal_llr_gen`, `SYMS = 1` | no clean run (known issue 3) |
| `bal_loader_fetch` | 3,909 flow | `bal_loader_fetch`, whole | routed clean |
| `bal_loader_gather` | 33,767 flow | `bal_loader_gather`, whole | no clean run (known issue 3) |
| `bal_loader_sweep` own logic | 39,788 flow | `bal_loader_sweep` with its four LLR generators as blocks | no clean run (known issue 3) |
| `bal_loader_control`, the load sequencer and RAM ports, with its count and group RAM wrappers (`bal_ram_1r1w` 768 x 36 and 76 x 384 on macros) | 3,350 flow, 614 flip-flops and 18 register file macros | `bal_loader_control`, whole | no clean run (known issue 3) |
| `bal_loader` own logic | 0 flow (4 instances) | none | wiring only |
| `bal_output` | 12,260 flow | `bal_output`, whole | routed clean |
| `bal_iter_ctrl` | 37,668 flow | `bal_iter_ctrl`, whole | no clean run (known issue 3) |
| `bal_addr_gen` | 20,561 flow | `bal_addr_gen`, whole | routed clean |
| `bal_slot_read` | 23,514 flow | `bal_slot_read`, whole, 18 % utilization | no clean run (known issue 3) |
| `bal_slot_decide` | 14,284 flow | `bal_slot_decide`, whole, 20 % utilization | routed clean |
| `bal_slot_ring` | 43,311 flow at 8 tags | `bal_slot_ring_4`, `TAGS = 4` (21,021 flow) | no clean run (known issue 3) |
| `bal_slot_write` own logic with its lane rotators (`bal_rotate`) | 25,736 flow | `bal_slot_write` with its 24 delay RAMs as blocks | no clean run (known issue 3) |
| `bal_slot_align` own logic with its lane rotators (`bal_rotate`) | 13,075 flow | `bal_slot_align` with its 24 delay RAMs as blocks | no clean run (known issue 3) |
| `bal_ram_1r1w` 48 x 64 in flops, 24 in each of those stages | 16,142 flow | blocks `bal_slot_write/bal_ram_1r1w` and `bal_slot_align/bal_ram_1r1w` | `bal_slot_write/bal_ram_1r1w` routed clean, `bal_slot_align/bal_ram_1r1w` no clean run (known issue 3) |
| `bal_dec_mem` own logic (bank read multiplexers) | 10,139 flow | `bal_dec_mem` with its 96 bank RAMs as blocks | no clean run (known issue 3) |
| `bal_ram_1r1w` 24 x 16 in flops, the decision memory's banks | 2,123 flow | block `bal_dec_mem/bal_ram_1r1w` | routed clean |
| `bal_chd_mem` own logic | 1,231 flow | `bal_chd_mem` with its 24 bank RAMs as blocks | no clean run (known issue 3) |
| `bal_ram_1r1w` 24 x 64 in flops, the channel decision memory's banks | 8,104 flow | block `bal_chd_mem/bal_ram_1r1w` | routed clean |
| `bal_c2v_mem` with its 48 RAM wrappers (48 x 384, three register file macros each) | 10,425 flow | `bal_c2v_mem`, whole, 144 macros | no clean run (known issue 3) |
| `bal_intr_mem` with its 72 RAM wrappers (`bal_ram_sp` 48 x 192, six SRAM macros each) | 19,648 flow | `bal_intr_mem`, whole, 432 macros | no clean run (known issue 3) |
| `bal_core` own logic | 0 flow (41 instances) | none | wiring only |
| `bal_regs` with its tables (`bal_regs_tables`, `bal_code_stage`, `bal_ladder_table`) | 22,863 | `bal_regs`, whole | routed clean |
| `bal_ring_fetch` | 12,619 | `bal_ring_fetch`, whole | routed clean |
| `bal_job_table` with its dispatch, usage and record logic (`bal_job_record`) | 64,347 | `bal_job_table_8`, `ENTRIES = 8` (22,470 flow) | not run again on this revision's RTL (known issue 3) |
| `bal_job_dispatch` at 64 entries with its three register file macros | 5,162 flow | `bal_job_dispatch`, whole | routed clean |
| `bal_job_usage` | 3,271 flow | `bal_job_usage`, whole | routed clean |
| `bal_cpl_writer` | 5,641 | `bal_cpl_writer`, whole | routed clean |
| `bal_recovery_entry`, one waiting entry (32 in the sequencer) | 1,647 flow | `bal_recovery_entry`, whole | not run again on this revision's RTL (known issue 3) |
| `bal_recovery_timeout`, the re-read deadline queue | 18,335 flow | `bal_recovery_timeout`, whole | not run again on this revision's RTL (known issue 3) |
| `bal_recovery_release`, the buffer banks and release engine | 81,781 flow at 32 entries | `bal_recovery_release_8`, `ENTRIES = 8` (27,372 flow) | no clean run (known issue 3) |
| `bal_recovery` own logic: entry selection (`bal_recovery_select`), re-read request stage (`bal_recovery_request`) and response stage (`bal_recovery_response`) | 2,407, 3,522 and 429 flow at 32 entries (5,946 flow as one block before the split) | `bal_recovery_select` at 25 % utilization, `bal_recovery_request` at 18 %, `bal_recovery_response`, whole each | all three routed clean |
| `bal_recovery` around its parts | 1 flow (37 instances) | none | wiring only |
| `bal_code_table` | 73,514 at 16 slots | `bal_code_table_8`, `SLOTS = 8` (36,356 flow) | no clean run (known issue 3) |
| `bal_stats` | 16,082 flow | `bal_stats`, whole | routed clean |
| `bal_dma` with its read and write engines (`bal_dma_rd`, `bal_dma_wr`, 54,367 and 39,772 flow at three clients) and their per-client parts | 96,587 | `bal_dma_1`, `CLIENTS = 1` (36,524 flow) | no clean run (known issue 3) |
| `bal_encoder_setup`, `bal_encoder_unpack` | about 6,800, 7,400 | whole each | both routed clean |
| `bal_encoder_output` with its info RAM's four macros | about 14,300 | `bal_encoder_output`, whole | routed clean |
| `bal_encoder_chain` | about 18,200 | `bal_encoder_chain`, whole | routed clean |
| `bal_encoder_accum_row`, one check row of the accumulator (two in it) | 22,452 flow | block `bal_encoder_accum/bal_encoder_accum_row` | no clean run (known issue 3) |
| `bal_encoder_accum` own logic (word data and stage control) | 948 flow, 294 flip-flops | `bal_encoder_accum` with its two rows as blocks | no clean run (known issue 3) |
| `bal_encoder_control`, the job registers and result FIFOs | 5,944 flow, 1,584 flip-flops | `bal_encoder_control`, whole | routed clean |
| `bal_encoder` own logic | 0 flow (6 instances) | none | wiring only |
| `bal_top` own logic (reset synchronizer `bal_rst_sync`, one enable register, glue) | 35 flow, 3 flip-flops | none | wiring and a few registers |

`bal_dma_1` holds one copy of every per-client part of the DMA
(`bal_dma_rd_split`, `bal_dma_rd_align`, `bal_dma_wr_align` and their
funnels) at its full size, and the engines and arbiters at one client. The
DMA's own logic outside its engines is 33 cells (flow).

The check node processor and its network hold only wiring between their
parts (one tie cell each in the flow's synthesis), so neither needs a run
of its own. Each part with logic has a configuration of its own, and the
66 elementary nodes are laid out in their three shapes. The encoder and the
loader keep their own logic in `bal_encoder_control` and
`bal_loader_control`, which are laid out whole, so their parents hold only
wiring (no cell of their own in the flow's synthesis). A hierarchical run of
either parent would take a block that is itself a hierarchical run (the
accumulator, the sweep), and the configurations do not nest.

## Runs of this revision

This revision ends a ring's fetch visit when the ring is empty, stopped,
unconfigured or of weight 0, so a ring that refills starts a visit with
its SQ_WEIGHT of that time. The host test `order visit empty` fails on the
previous revision's fetcher and passes here. It also drives three more
Ordering rows to their meeting cycles (subsystem tests
`abort_finish_sweep`, `abort_error_meet` and `units_finish_together`),
makes `order two ladders` meet a stale release with each held release,
runs the planted faults of the newer ordering tests, gives the ladder
bound's load and output figures for both builds and every code, and lays
out the runs of the Layout table below. It also keeps the recovery
sequencer's timeout queue head in a register, gives every waiting entry its
own copy of the head's fields and looks up the job table's next waiting
entry beside the record arbiter, with the same behaviour at the ports, and
`make synth` now passes at 2,777 ps. Every run had every checker of its
commit bound, on an eight-core machine shared with other runs.

| Command | Result | Wall time |
|---------|--------|-----------|
| `.ci/run` under `taskset -c 0,1`, empty HOME, on f612649 | passed: lint, elab, formal 10 of 10, small tests 70 of 70, coverage 2,495 of 2,526 lines, 1,854 of 1,882 branches, 46 of 46 cover properties and every testbench cover point, large tests 4 of 4, mutants 28 killed, 1 proved, 1 waived | 57 min 58 s on two cores beside one or two layout flows (known issue 7) |
| `BUILDS="0 1" dv/unit/host/run.sh out_host 7` (host bench of both builds, as `make test TEST=host SEED=7` runs it) | passed, 123,498 checks in 358,030 cycles (small) and 124,522 in 336,511 cycles (large) | 21.0 and 22.6 CPU-seconds of simulation |
| the same bench, small build, with the previous revision's `bal_ring_fetch.sv` | failed: `order visit empty` failed 6 checks, the first at cycle 303,792 (a fetch of 2 descriptors with 16 left of its visit's count) | |
| `make test BUILD=small FORM=short TEST=abort_finish_sweep,abort_error_meet,units_finish_together`, seeds 1 to 8, and seed 7 in the full form | passed | 24 CPU-seconds of simulation for the three short forms, seed 7 |
| the same three tests, `BUILD=large SEED=7` | passed (the revision before the last edit of a comment in the tests) | |
| planted faults of the newer ordering tests, each on a copy (unit verification chapter, Deliberate test bugs of the ordering tests, and verification chapter, Deliberate test bugs for the ordering tests) | small build, seed 7: every newer test caught a fault aimed at its rule, two faults stopped the run in an earlier test, two tests caught theirs only past a bound checker (known issue 14) | |
| `smoke_decode_hard`-style lone jobs with a probe bound to the core, both builds, 15 code shapes (probe and test not committed) | the Ladder bound figures of the interface specification | |
| the 19 subsystem abort and recover tests (`abort_attempt_end`, `abort_decode`, `abort_error_meet`, `abort_finish_sweep`, `abort_full_ring`, `abort_load_overlap`, `abort_queued`, `abort_slverr_decode`, `abort_slverr_encode`, `abort_slverr_recover`, `recover_abort`, `recover_abort_error`, `recover_errors`, `recover_ladder`, `recover_many`, `recover_mid_soft`, `recover_stale`, `recover_timeouts`, `units_finish_together`), small build, short form, seed 7 | passed | |
| the job table and recovery proof (`bal_job_recovery`, bounded, 8 cycles) and its cover run | passed | |
| planted faults on the timeout queue, the waiting entries' copies of its head and the job table's next waiting entry, each on a copy (unit verification chapter, Timeout queue head) | five of six caught by the host bench, two of them only by the two new `bal_recovery_chk` assertions, and one survives (known issue 15); the formal Next rung fault and an inverted core select fail the job table proof at step 8 | |
| `make synth` | passed: every unit of both builds meets 2,777 ps timed alone, and `bal_cnp`, `bal_core` and `bal_top` meet it timed with their units as models | 2 h 49 min on a heavily loaded eight-core machine beside layout flows and test builds, peak memory not measured |
| `make pnr BUILD=small PNR_UNITS=...`, twelve commands on the RTL of 90ef65c and 5b6a538 (implementation chapter, Layout results) | 18 runs of the Layout table routed clean, among them `bal_ring_fetch`, `bal_regs`, `bal_job_table_8` and `bal_recovery_timeout`, and `bal_cnp_switch_to_sorted` was stopped after more than four hours of detailed routing with 1,149 violations. `bal_job_table_8` and `bal_recovery_timeout` were not run again on this revision's RTL, which changes their units (known issue 3) | up to 1 h 32 min a unit on six shared cores |

## Known issues

Each line is a failing test, a missed or unmeasured target, a feature not
yet built or a known weakness of the checks. A failing test is listed by
name in `dv/tests/known_issues.txt`, which lists none at this revision.

1. CI runs `throughput_hard` with 16 jobs, not the 500 of target 2. The
   500-job runs (`make test TEST=throughput_hard THROUGHPUT_JOBS=500
   SEED=7`) took 807 s (large) and 353 s (small) of simulation on a loaded
   six-core machine.
2. `make lint` lints each top with port-only stand-ins for its check node
   and variable node column wrappers (`dv/verilator/lint/`) and each
   wrapper as a top of its own, because Verilator converts every instance
   anew and `bal_core` alone at the large build's parameters needed 4.4 GB
   and nine minutes. The wrappers come in large and small pairs, because
   Verilator 5.052 does not reuse a parameterized hierarchical block. A
   port change of a wrapper must be made in both wrappers and both
   stand-ins (implementation chapter, Simulation speed).
3. Layout is not complete. Under the current constraints (2,777 ps, 3.898
   fF on every output), 36 of the 59 runs of the Layout table routed clean
   on this revision's RTL (implementation chapter, Layout results). These
   have no clean layout on this revision:
   - `bal_job_table_8`, `bal_recovery_entry` and `bal_recovery_timeout`
     were not run again on this revision's RTL, which changes their units.
     Their runs on the earlier RTL routed clean.
   - `bal_cnp_switch_to_sorted` has not run at its present 15 %
     utilization with cell padding. At 30 % its detailed routing was
     stopped with 1,149 violations after 13 passes.
   - `bal_iter_ctrl`, `bal_dma_1` and `bal_slot_read` have clock trees two
     or three times the port clock's 135 ps, so their inputs need more
     than 13,000 hold buffers each. `bal_iter_ctrl` met hold and then
     needed 15.6 GB in detailed routing, `bal_dma_1` met hold and was not
     routed, and `bal_slot_read` stopped at the buffer limit with hold
     232 ps short and has not run with the raised limit.
   - `bal_intr_mem` stopped at the default buffer limit with its macros'
     write data and address pins 549 ps short of hold, and
     `bal_loader_control` at the buffer limit with its count RAM's macro
     write data 45.6 ps short, because the macros' clock pins sit behind a
     deeper tree than the port clock.
   - `bal_loader_gather` did not clear its detailed routing violations
     (17,369 left), and has not run with cell padding.
   - `bal_loader_sweep/bal_llr_gen` and `bal_slot_align/bal_ram_1r1w` have
     no finished run under the current constraints. Under the earlier ones
     the first, laid out alone, missed hold at BC by 2.9 ps and the second
     routed clean.
   - The hierarchical parents `bal_loader_sweep`, `bal_slot_write`,
     `bal_slot_align`, `bal_dec_mem`, `bal_chd_mem` and `bal_encoder_accum`
     and the block `bal_encoder_accum/bal_encoder_accum_row` have no routed
     layout. `bal_slot_align` failed in the clock tree step with its
     registers behind the blocks' read data up to 1,327 ps short of hold,
     and `bal_chd_mem`'s detailed router reached 12.5 GB in its first pass.
   - `bal_c2v_mem` has gone through floorplan only, and
     `bal_recovery_release_8`, `bal_code_table_8` and `bal_slot_ring_4`
     have not been run.

   The detailed router's memory, 7 to 16 GB for the larger units, limits
   how many flows run at once on the 23 GB machine, so `make pnr` over the
   whole table takes longer than one working stretch on this machine.
   `make gls BUILD=small` over the whole table has not been run either,
   because its parents need the abstracts that `make pnr` writes
   (implementation chapter, Gate-level checks).
4. The proofs are partial (formal chapter, Not covered). The pre-sort
   proof is split into a count lemma, an order lemma and the rank and
   round-trip proof, and the step that combines them is argued in the
   formal chapter, not checked by the tool. The standalone switch proof
   assumes that the ranks form a permutation, which the rank proof shows
   for one input at a time, and that link is argued on paper too. The job
   table is proved by k-induction at four entries with its recovery ports
   free, and only 8 cycles deep with `bal_recovery` attached. The
   statistics proofs are bounded (20 cycles, 17 for the histograms) and
   never write STAT_CLEAR.
5. Coverage is in CI and passes over CI's small build runs (seed 7, short
   form). A few line and branch points are still unhit, and the
   verification chapter (Coverage, Results) lists them with their reasons.
   The large build's coverage has not been run.
6. Row 17 of the 30 mutants (encoder) is waived as equivalent with a
   written reason, which no tool backs in full. The unpacker half of its
   argument is proved by k-induction and no engine decided the
   accumulator half (verification chapter, Rows that needed a new check or
   a proof). Of the other rows, 28 are killed and row 13 is proved
   equivalent by eqy in both builds (`make mutants`).
7. CI fits its hour on two cores only when the machine is not loaded much
   further. `.ci/run` on a clean clone of this revision (f612649) with an
   empty HOME under `taskset -c 0,1` passed in 57 minutes 58 seconds of
   wall time, while the other six cores ran one or two layout flows. Its
   steps took: lint 98 s, elab 104 s, formal 1,201 s and the large build's
   four tests 891 s in one chain, and the small build's instrumented tests
   1,925 s, the coverage report 3 s and the mutants 1,546 s (2,712
   CPU-seconds) in the other, which set the wall time. An earlier run of
   the same code (300e3e8) took 68 minutes 51 seconds beside three or four
   layout flows and other testbench builds, with memory nearly exhausted
   for part of it. It has not been timed on an idle machine. `.ci/run`
   stops at once when less than 4 GB of disk is free. The requirements aim
   at 30 minutes, which this does not meet.
8. Target 3 on the hardware rests on the model beyond the 100 RTL frames
   of each point, and in the large build on the model alone at the present
   points, whose RTL head frames were not run there. `make fer` takes 23 to 27 minutes per build (Runs of
   this revision), so CI runs `fer_rtl` with one frame a point.
9. Verilator 5.052 can convert a hierarchical block twice at once in a
   parallel build and break its compile, so the core and subsystem bench
   scripts build a second time after a failure, each time in an emptied
   folder. A rebuild in a used folder made Verilator convert the design
   without end, because it keeps an unchanged makefile with its old time.
10. The subsystem scoreboard's ladder bound allows eight times the
    requirements' iteration target per iteration and 1,024 cycles per
    attempt, and it counts the jobs ahead of a job one after another. The
    interface specification's Ladder bound section gives a lone job's
    load, iteration and output cycles of both builds, and the scoreboard
    has not been tightened to them. So the bound is loose, with a largest ratio of counted cycles
    to bound of 0.168 (`make test BUILD=small FORM=short SEED=7 TEST=top`),
    and it does not count the cycles that a test stops on purpose
    (verification chapter, Ladder bound). The ratio is that of the small
    build's short forms, and the ratios of the full forms and of the large
    build were not read.
11. The variable node lane's lists stayed unpacked after the check node
    speed changes, which made the lane slower to simulate, and the symbol
    LLR generator's merge networks are continuous assignments, which the
    simulator evaluates in every cycle (implementation chapter, Simulation
    speed). The `llr_gen` suite in the small build (`make test BUILD=small
    TEST=llr_gen SEED=7`, 10,105 cycles) simulated in 1.25 to 1.38
    CPU-seconds with the merge module against 1.34 to 1.45 with the
    previous code, run alternately on the same loaded machine. The
    generator's share of the core bench's time was not measured.
12. The Murphi model of the re-read protocol (`make model`, 72 to 81 s on
    two threads) has one waiting entry, two jobs, two generations and two
    resets. It leaves out the reads of a rung, later rungs, the dispatch,
    release and timeout queues and RR_TIMEOUT = 0. Its liveness property is
    rumur's, that every job can end once firmware stops aborting and
    resetting, which means every job does end only under a fair schedule.
    Its DMA read and terminal status are one step, so it cannot see a buffer
    released while an aborted job's read is outstanding. The host test
    `recover reserved at reset` checks that an id reserved at a reset is
    taken again after it, but a reset that keeps the reserved ids is caught
    only by an assertion of `bal_recovery_chk`, because the RR_EPOCH write
    that must follow every reset frees them too (verification chapter,
    Protocol model). `make model` is not part of CI.
13. Two runs of one subsystem test with `COVERAGE=1` at once write the same
    coverage data file (`tb_<test>.dat`). Runs of `dv/tb/run.sh` side by
    side in one `OUT` otherwise keep their own logs and results, each in a
    folder of its own under the testbench folder.
14. The host tests named `order ...` check the Ordering table's register,
    fetch, re-read, release, interrupt and statistics rows at exact cycles,
    and the subsystem tests `abort_slverr_decode`, `abort_slverr_recover`,
    `abort_slverr_encode`, `abort_load_overlap`, `recover_abort_error`,
    `write_meets_read`, `halt_bursts`, `slverr_output`,
    `abort_finish_sweep`, `abort_error_meet` and `units_finish_together`
    check the rows where an abort meets a job's end, an error response, a
    draining load, a re-read error or a timeout, where two units finish
    together, where a job's write meets another job's read, and where HALT
    or an error response meets a job's bursts (the unit verification and
    verification chapters map every row to its tests). Cycles that the
    ports do not show are read as the interface chapter's sections on
    clearing ENABLE and on abort and descriptor acceptance give them, and
    some rules are checked only at their ends (unit verification chapter,
    Ordering tests at exact cycles). The subsystem's AXI4-Lite slave takes
    a second write only after the first write's response, so `order write
    pair` checks two writes with the second offered while the first's
    response is held, never two accepted at once. `halt_bursts` infers
    write addresses from the count of outstanding bursts, so a write
    response handed over in the cycle of a new write address would hide
    that address. Each newer ordering test caught a planted fault aimed at
    its rule (deliberate test bugs, in the small build), but two faults
    aimed at `order answer reverse` and `order two ladders` stopped the run
    in an earlier test, `order abort answer` and `units_finish_together`
    caught theirs only after a bound checker had stopped the run, and none
    of these faults has run in the large build. `order reset access` checks
    the first cycle after a reset only, because the host bench drives the
    units' reset without the subsystem's synchronizer. `order visit empty`
    fails on the fetcher before its visit mend in its empty-ring trials,
    not in its weight 0 trial, saw only ring 1 visited first and has no
    trial of a stopped ring. `abort_error_meet` covers DECODE_HARD and
    ENCODE jobs, not RECOVER or DECODE_SOFT. In the short form
    `abort_finish_sweep` reached an ENCODE abort response before the last
    source beat in two trials, and two of the seven trials of
    `units_finish_together` brought the two results into one cycle, whose
    dropped record the test sees only at its 40,000-cycle wait. A core never
    took a job while its own aborted load was still draining, because the
    design takes the next job 13 cycles after the drained load's last beat,
    so `abort_load_overlap` requires the next job to be taken between the
    abort and the aborted job's record instead.
15. A planted fault that decides that every item pushed straight into the
    timeout queue's empty head register has not expired in the next cycle
    survives the host bench. It differs from the design only at
    RR_TIMEOUT = 1, which no test sets, and it was not run again after the
    two timeout queue assertions were added to `bal_recovery_chk`, whose
    firing check would see it only at that value (unit verification
    chapter, Timeout queue head).
