Implementation
==============

The design is implemented with OpenROAD-flow-scripts on the ASAP7 PDK at
360 MHz (2.78 ns), one clock for the whole subsystem. Two make targets
cover it. ``make synth`` synthesizes the full ``bal_top`` of both builds
hierarchically with Yosys and lists cells and area per unit. ``make pnr``
takes the units one at a time through the stock flow, from one shared
constraint file, to a routed layout timed at the slow and fast corners.
Both targets need ``FLOW_HOME`` to point at the flow and fail if it is not
set.

RAM mapping
-----------

Every memory sits behind ``bal_ram_1r1w`` (one read and one write port) or
``bal_ram_sp`` (one port). An array of 4,096 bits or less stays as flops in
the wrapper, because the flow refuses larger memories. A larger array is
tiled over platform macros in depth and width. The wrapper picks, at
elaboration, the macro whose tiling has the smallest total macro area.
``bal_ram_1r1w`` uses the 1R1W register files (fakeregfile 32x46, 64x64 and
128x64) with the write mask tied high, and ``bal_ram_sp`` uses the
single-port RAMs (fakeram7, all nine sizes). The last column of a tiling is
padded with unused bits, and a tile row is selected by the address bits
above the macro depth.

Read data is registered and appears one cycle after the read enable, as in
the flop version. A read and a write to one address in the same cycle of
``bal_ram_1r1w`` return the old word, because both land in the same tile
and the register file reads before it writes. The wrappers keep their read
data between reads by relying on the macros to hold their output while the
read port is idle. If a replacement macro does not hold its output, the
wrappers need an output register.

The platform ships no simulation models of the macros, so ``rtl/macros``
contains one behavioral model per macro used, with the port names of the
platform LEF. The simulation file lists must include them. The flow does
not read them, because it takes the macros from their Liberty views.

================  ===========  =================  =====================  =====================
Wrapper           Build        User               Shape (width x depth)  Macros
================  ===========  =================  =====================  =====================
bal_ram_1r1w      both         bal_job_table      172 x 64               3 fakeregfile_64x64
bal_ram_1r1w      both         bal_encoder        256 x 128              4 fakeregfile_128x64
bal_ram_1r1w      both         bal_dma read       257 x 64               5 fakeregfile_64x64
bal_ram_1r1w      both         bal_dma write      288 x 32               7 fakeregfile_32x46
bal_ram_1r1w      both         bal_loader         768 x 36               12 fakeregfile_64x64
bal_ram_1r1w      small        bal_c2v_mem        48 x 384               3 fakeregfile_128x64
bal_ram_1r1w      small        bal_loader         76 x 384               6 fakeregfile_128x64
bal_ram_sp        small        bal_intr_mem       48 x 192               6 fakeram7_64x25
bal_ram_1r1w      large        bal_c2v_mem        192 x 128              3 fakeregfile_128x64
bal_ram_1r1w      large        bal_slot_align     192 x 64               3 fakeregfile_64x64
bal_ram_1r1w      large        bal_loader         304 x 96               5 fakeregfile_128x64
bal_ram_sp        large        bal_intr_mem       192 x 64               7 fakeram7_64x28
================  ===========  =================  =====================  =====================

The counts are per wrapper instance. A core has 48 C2V banks and 72
intrinsic banks, so the small core alone holds 432 intrinsic and 144 C2V
macros.

Constraints
-----------

``syn/constraint.sdc`` is shared by every unit and by ``bal_top``. Port
delays are fractions of the clock period, with separate minimum and maximum
values on every port. ``rst_n`` is constrained as a data input. In
``bal_top`` it is released synchronously through ``bal_rst_sync``, and a
unit laid out alone sees it as a plain input.

=======================  ==============================
Constraint               Value
=======================  ==============================
clock ``clk``            2,780 ps (360 MHz)
clock uncertainty        20 ps
input delay, maximum     30 % of the period (834 ps)
input delay, minimum     5 % of the period (139 ps)
output delay, maximum    30 % of the period (834 ps)
output delay, minimum    -5 % of the period (-139 ps)
input driver             BUFx2_ASAP7_75t_R
=======================  ==============================

A path from an input straight to an output therefore has 40 % of the
period. There are no timing exceptions.

Synthesis
---------

``make synth`` maps every distinct unit of the small and the large build
once, times it, and adds the units up per instance (``SYNTH_BUILDS``
selects the builds). Each unit is read from ``rtl/bal.f`` by the slang
frontend with its build parameters, with the units that it holds as
blackboxes and the RAM macros as blackboxes from their Liberty files.
``syn/synth.tcl`` then maps it to the slow-corner RVT cells with the flow's
own ABC script (``abc_speed.script``), at the clock period and with the
flow's driver cell and load. The units are:

* the repeated blocks of a core: ``bal_vnp``, ``bal_cnp`` and
  ``bal_llr_gen``
* ``bal_core`` with those three as blackboxes
* the units of ``bal_top``: ``bal_dma``, ``bal_encoder``, ``bal_regs``,
  ``bal_job_table``, ``bal_recovery``, ``bal_ring_fetch``,
  ``bal_cpl_writer`` and ``bal_code_table``
* ``bal_top`` with all of those as blackboxes, which leaves the glue, the
  statistics block and the reset synchronizer.

``syn/synth_timing.tcl`` times each netlist in OpenSTA with the
slow-corner Liberty files of the flow's platform and ``syn/constraint.sdc``,
so the ports of every unit see the budgets of the constraint file. Resets
are not buffered before placement, so the recovery and removal checks and
the paths from ``rst_n`` are left out. The clock is ideal, and there are no
wire loads.

Every run has a memory cap (``SYNTH_MEMORY_KB``, 8 GB) and a time limit
(``SYNTH_TIMEOUT``, 60 minutes). ``bal_cnp``, ``bal_core`` and
``bal_llr_gen`` take longest, so they run last in each build and have their
own limit (``SYNTH_LONG_UNITS`` and ``SYNTH_LONG_TIMEOUT``, 120 minutes). A
unit that exceeds its limit or its cap, or whose synthesis or timing fails,
is listed as failed with its reason, and the target fails. It also fails
when any unit has negative slack. The table lists per unit its instance
count in the build, its own cells, macros, area and flip-flops without the
units that it holds, and its worst and total negative slack. The build total
adds every unit once per instance, and the instance counts come from the
``bal_core`` and ``bal_top`` netlists. The three worst paths of each unit
follow. ``SYNTH_ONLY`` reruns the named units and reuses the others' earlier
results. Netlists, logs, ``stat`` reports and full path reports are written
under ``build/synth/<build>``.

Layout
------

``make pnr BUILD=small`` runs the units listed in ``PNR_UNITS`` in turn,
each with its own ``syn/<unit>/config.mk``, which includes
``syn/common.mk``. The shared settings are:

* the slang frontend, with unit parameters passed as ``VERILOG_TOP_PARAMS``
* ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``, because the
  platform's adder map builds slow ripple chains
* timing at the WC and BC corners (``CORNERS = WC BC``, with the macro
  Liberty files added to both)
* the macro LEF and Liberty files of the wrappers, ``MACRO_PLACE_HALO = 2 2``
  and ``GDS_ALLOW_EMPTY = fake.*``.

The build selects the unit parameters. ``PNR_UNITS`` holds by default the
units that synthesize to fewer than 40,000 cells.

==============  ==================================  =============  =======
Unit            Parameters (small)                  Utilization %  Density
==============  ==================================  =============  =======
bal_vnp         NM = 12                             50             0.65
bal_ecn         T = 16, 2 x 2 bubbles               50             0.65
bal_regs        BUILD small                         40             0.60
bal_ring_fetch  none                                40             0.60
bal_cpl_writer  none                                40             0.60
==============  ==================================  =============  =======

The configurations of ``bal_llr_gen``, ``bal_dma``, ``bal_job_table`` and
``bal_encoder`` are kept, so you can name them in ``PNR_UNITS``, but they
are left out of the default list because each is past 40,000 cells.

After each unit is routed, ``syn/pnr_report.tcl`` loads the final database
with its extracted parasitics and records cells (without fill, decap and
tap cells), macros, area, the worst and total negative slack for setup and
hold at each corner, the number of signal nets without wires, and the
router's final violation count. ``make pnr`` ends with a table of these
figures and fails when a unit's flow fails, a figure is missing, any slack
is negative, a net is unrouted or the router reports a violation. The flow
runs with ``PNR_CORES`` threads (3 by default), and ``PNR_UNITS`` selects
the units.

The other units are too large to lay out whole, so ``make synth`` covers
them. ``bal_cnp`` alone synthesizes to about 259,000 cells in the small
build, so its largest elementary check node (``bal_ecn``) is laid out in its
place. ``bal_core`` holds 96 VNP lanes and four check node processors, well
over a million cells. ``bal_dma`` (96,000 cells), ``bal_job_table``
(59,000) and ``bal_code_table`` (73,000) are mostly flip-flops, and the flow
needs about 18 GB for 60,000 cells.

Results
-------

The figures below are from ``make synth`` on the slow corner at 2.78 ns.
The units were run a few at a time with ``SYNTH_ONLY`` on a shared machine
whose load stayed between 26 and 40 on eight cores, so the run times say
little about an idle machine. Cells, area and flip-flops are the unit's own,
without the units that it holds, and the area includes the RAM macros. A
unit without figures did not finish, and the last column gives the reason.
``bal_recovery`` of the small build stopped at its 60-minute limit inside
ABC.

Small build:

================  =========  ========  ======  ========  ======  ===================
Unit              Instances  Cells     Macros  Area um2  Flops   Worst setup slack
================  =========  ========  ======  ========  ======  ===================
bal_vnp           not known  8,444     0       1,063.6   785     +1,022 ps
bal_cnp           not known  -         -       -         -       not finished
bal_llr_gen       not known  -         -       -         -       not reached
bal_dma           1          96,418    36      18,605.3  16,085  +1,092 ps
bal_encoder       1          103,847   4       14,725.0  11,679  +936 ps
bal_regs          1          22,790    0       2,924.6   3,214   +446 ps
bal_job_table     1          59,020    3       8,658.1   8,448   +145 ps
bal_recovery      1          -         -       -         -       60 minute limit
bal_ring_fetch    1          12,514    0       1,717.2   2,140   +881 ps
bal_cpl_writer    1          5,638     0       691.5     670     +1,030 ps
bal_code_table    1          73,477    0       9,745.4   11,484  +831 ps
bal_core          1          -         -       -         -       not reached
bal_top (glue)    1          16,088    0       2,284.7   2,555   +1,746 ps
================  =========  ========  ======  ========  ======  ===================

Large build:

================  =========  ========  ======  ========  ======  ===================
Unit              Instances  Cells     Macros  Area um2  Flops   Worst setup slack
================  =========  ========  ======  ========  ======  ===================
bal_vnp           not known  -         -       -         -       not reached
bal_cnp           not known  -         -       -         -       not reached
bal_llr_gen       not known  -         -       -         -       not reached
bal_dma           1          -         -       -         -       not reached
bal_encoder       1          -         -       -         -       not reached
bal_regs          1          25,034    0       3,143.6   3,214   +481 ps
bal_job_table     1          60,978    3       8,830.3   8,451   +116 ps
bal_recovery      1          -         -       -         -       not finished
bal_ring_fetch    1          -         -       -         -       not reached
bal_cpl_writer    1          -         -       -         -       not reached
bal_code_table    1          -         -       -         -       not reached
bal_core          2          -         -       -         -       not reached
bal_top (glue)    1          -         -       -         -       not reached
================  =========  ========  ======  ========  ======  ===================

The instance counts of the lanes, the check node processors and the symbol
LLR generator are read from the ``bal_core`` netlist, which neither build
produced, so there is no total for either build, and the check node
processor's flip-flop count and area are not known. "Not finished" means
that the unit was still in ABC at the deadline, and "not reached" that it
had not started. The ``bal_top`` row holds the statistics block and the
reset synchronizer beside the glue.

Every unit that finished meets 2.78 ns, and every worst path is a port
path, so it depends on the budgets of the constraint file. The closest is
``bal_job_table``. Its worst path now runs from a record source's valid
(``enc_sched_result_valid`` in the small build, ``fetch_jt_desc_valid`` in
the large build) through the record arbiter and the result selection to
``jt_rec_next_entry``, with +145 ps in the small build and +116 ps in the
large build.

The job table used to miss by 153 ps on the paths from
``regs_jt_abort_valid`` through the arbiter's grant, the selected result's
job number and a 64-way read of its waiting entry to the release vector
``jt_rec_end``. Each record source's release is now decoded from its own
result beside the arbiter, and the grant only selects among the decoded
vectors, so ``jt_rec_end`` keeps its timing and the recovery sequencer is
unchanged. The host testbench (both builds, seed 7), the job table proof
and the small build's abort and RECOVER subsystem tests were rerun on the
change.

==============  ==========================  ============================  =========
Unit            Start                       End                           Slack
==============  ==========================  ============================  =========
bal_vnp         ``in_start``                ``merge_shared_q`` registers  +1,022 ps
bal_dma         ``halt``                    read splitter ``span_q``      +1,092 ps
bal_encoder     ``sched_enc_job_valid``     ``enc_code_rd_valid``         +936 ps
bal_regs        ``cpl_regs_tail``           ``regs_fetch_sq_reset``       +446 ps
bal_job_table   ``enc_sched_result_valid``  ``jt_rec_next_entry``         +145 ps
bal_ring_fetch  ``code_slot_valid``         ``fetch_jt_desc_invalid``     +881 ps
bal_cpl_writer  ``dma_cpl_wr_done``         ``cpl_regs_error``            +1,030 ps
bal_code_table  ``regs_code_wr_slot``       ``code_regs_wr_refused``      +831 ps
bal_top         reset synchronizer          ``m_axi_arvalid``             +1,746 ps
==============  ==========================  ============================  =========

The layouts were started with ``make pnr BUILD=small`` and ``PNR_UNITS``
set to ``bal_vnp bal_ecn bal_regs``, and beside it to ``bal_cpl_writer
bal_ring_fetch``. None finished, so there are no routed figures.
``bal_vnp`` reached the detailed router's second optimization iteration,
with 543 violations left at 40 % of it, and the flow's report after global
routing gave a worst setup slack of +511 ps. ``bal_cpl_writer`` was in the
detailed router's first pass, with 588 violations at 90 % of it. ``bal_ecn``, ``bal_regs`` and ``bal_ring_fetch`` were not
reached.

The RAM wrappers were checked in simulation with their macro models by the
DMA testbench (both client counts), the host testbench (both builds) and the
encoder testbench (small build), all without a failure, and by a directed
random comparison against a flop array for the depth-tiled and width-tiled
shapes used by the cores, including same-address collisions and idle
cycles.

What was not run
----------------

* ``make synth`` as one command. The units were run in groups with
  ``SYNTH_ONLY``. The small build's ``bal_recovery`` stopped at its limit,
  and its ``bal_cnp`` and the large build's ``bal_recovery`` were still in
  ABC when the runs were stopped for the deadline. ``bal_core`` and ``bal_llr_gen`` of both builds and the
  other large build units were not reached.
* ``bal_cnp`` of the small build had mapped 38 of its 66 elementary check
  nodes after 74 minutes when it was stopped. The slang frontend gives every
  instance its own module, so ABC maps each node anew. Holding ``bal_ecn``
  as a blackbox and mapping each of its parameter sets once would shorten
  the run.
* ``bal_llr_gen`` has not finished synthesis in any run. The generator is
  one flat module with eight symbol lanes, so ABC maps all of it in one
  piece. Splitting each lane into its own module would let ABC map one lane
  once.
* A routed layout of any unit, see the layout results above.
* Gate-level simulation of a synthesized netlist and the reset check from X
  in Icarus.
* A passing decoder core testbench with the mapped wrappers. The run
  reported failures, but the core designers' own runs of the same testbench
  with the flop wrappers failed at the same time, so the failures cannot be
  put down to the wrappers. The run must be repeated once the core passes.
