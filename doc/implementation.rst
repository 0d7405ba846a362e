Implementation
==============

The design is implemented with OpenROAD-flow-scripts on the ASAP7 PDK at
360 MHz (2.78 ns), one clock for the whole subsystem. Two make targets
cover it. ``make synth`` synthesizes the full ``bal_top`` of both builds
hierarchically with Yosys and lists cells and area per unit. ``make pnr``
takes the units one at a time through the stock flow, from one shared
constraint file, to a routed layout timed at the slow and fast corners.
``make gls`` simulates the synthesized netlists of the laid-out units. All
three targets need ``FLOW_HOME`` to point at the flow and fail if it is not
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

* the elementary check node ``bal_ecn`` in each of its three bubble shapes
  (``bal_ecn_2x2``, ``bal_ecn_1x2`` and ``bal_ecn_1x1``, rows by columns)
* the repeated blocks of a core: ``bal_vnp``, ``bal_cnp`` with its
  elementary check nodes as blackboxes, and ``bal_llr_gen`` with one symbol
  (``SYMS = 1``), which is how the loader holds it
* ``bal_core`` with those three as blackboxes, and with its RAM wrappers
  (``bal_ram_1r1w``, ``bal_ram_sp``) and lane rotators (``bal_rotate``) as
  blackboxes too
* each shape of those wrappers and rotators that the core holds, named
  after its parameters (``bal_ram_1r1w_48x384`` is 48 bits by 384 words)
* the units of ``bal_top``: ``bal_dma``, ``bal_encoder``, ``bal_regs``,
  ``bal_job_table``, ``bal_recovery``, ``bal_ring_fetch``,
  ``bal_cpl_writer`` and ``bal_code_table``
* ``bal_top`` with all of those as blackboxes, which leaves the glue, the
  statistics block and the reset synchronizer.

``bal_recovery``, ``bal_ring_fetch`` and ``bal_cpl_writer`` have no
parameters and are the same in both builds, so they are mapped once, into
``build/synth/common``, and counted in each build. The check node
processor's elementary check nodes differ only in their bubble shape, so
the summary reads the shape of every ``bal_ecn`` instance from the
``bal_cnp`` netlist and counts it against the unit of that shape. A core
holds several hundred RAM wrappers and rotators in a few shapes. ABC maps
every module that the slang frontend elaborates anew, at a cost of seconds
to tens of seconds even for a small one, so ``make synth`` lists the shapes
from the ``bal_core`` netlist (``syn/summary.py shapes``) and maps each
once.

``syn/synth_timing.tcl`` times each netlist in OpenSTA with the
slow-corner Liberty files of the flow's platform and ``syn/constraint.sdc``,
so the ports of every unit see the budgets of the constraint file. Resets
are not buffered before placement, so the recovery and removal checks and
the paths from ``rst_n`` are left out. The clock is ideal, and there are no
wire loads.

Every run has a memory cap (``SYNTH_MEMORY_KB``, 8 GB) and a time limit
(``SYNTH_TIMEOUT``, 60 minutes). ``bal_recovery``, ``bal_cnp`` and
``bal_core`` take longest, so they have their own limit
(``SYNTH_LONG_UNITS`` and ``SYNTH_LONG_TIMEOUT``, 120 minutes). A unit that
exceeds its limit or its cap, or whose synthesis or timing fails, is listed
as failed with its reason, and the target fails. It also fails when any
unit has negative slack. The table lists per unit its instance count in the
build, its own cells, macros, area and flip-flops without the units that it
holds, its worst and total negative slack, and the wall time of its
synthesis and timing. The build total adds every unit once per instance,
and the instance counts come from the ``bal_cnp``, ``bal_core`` and
``bal_top`` netlists. A line for each unit that holds others adds it up
with everything below it, and the three worst paths of each unit follow.

``SYNTH_ONLY`` reruns the named units and reuses the others' earlier
results, for example ``make synth SYNTH_BUILDS=large SYNTH_ONLY="bal_cnp
bal_ecn_2x2"``. A wrapper or rotator module name (``bal_ram_1r1w``) reruns
all of its shapes. Netlists, logs, ``stat`` reports and full path reports
are written under ``build/synth/<build>`` and ``build/synth/common``.

Layout
------

``make pnr BUILD=small`` runs the units listed in ``PNR_UNITS`` in turn,
each with its own ``syn/<unit>/config.mk``, which includes
``syn/common.mk``. A run is named after its configuration folder, so one
module can be laid out in several shapes (the three elementary check node
shapes are all ``bal_ecn``). The shared settings are:

* the slang frontend, with unit parameters passed as ``VERILOG_TOP_PARAMS``
* ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``, because the
  platform's adder map builds slow ripple chains
* timing at the WC and BC corners (``CORNERS = WC BC``, with the macro
  Liberty files added to both)
* the macro LEF and Liberty files of the wrappers, ``MACRO_PLACE_HALO = 2 2``
  and ``GDS_ALLOW_EMPTY = fake.*``
* ``HOLD_SLACK_MARGIN = 30`` (ps), see below.

``PNR_UNITS`` holds by default the units that synthesize to fewer than
40,000 cells, smallest first. Every one is laid out whole at 30 %
utilization and a placement density of 0.50.

==============  ========  ==================================
Unit            Module    Parameters (small)
==============  ========  ==================================
bal_cpl_writer  own name  none
bal_ecn_1x1     bal_ecn   T = 16, 1 x 1 bubbles
bal_ecn_1x2     bal_ecn   T = 16, 1 x 2 bubbles
bal_ecn_2x2     bal_ecn   T = 16, 2 x 2 bubbles
bal_vnp         own name  NM = 12
bal_ring_fetch  own name  none
bal_regs        own name  BUILD small
==============  ========  ==================================

The configurations of ``bal_llr_gen``, ``bal_dma``, ``bal_job_table`` and
``bal_encoder`` are kept, so you can name them in ``PNR_UNITS``, but they
are left out of the default list because each is past 40,000 cells and
none has been laid out at a reduced size yet.

The other units are too large to lay out whole, so ``make synth`` covers
them. ``bal_cnp`` with its 66 elementary check nodes synthesizes to about
495,000 cells in the small build, so its three elementary check node
shapes are laid out in its place. ``bal_core`` of the small build, with its
96 VNP lanes and four check node processors, synthesizes to about 4.6
million cells. ``bal_dma`` (96,000 cells), ``bal_job_table`` (59,000) and
``bal_code_table`` (73,000) are mostly flip-flops, and the flow needs about
18 GB for 60,000 cells. None of these has been laid out at a reduced size
or as submodules yet, and neither has the processor's own logic.

After each unit is routed, ``syn/pnr_report.tcl`` loads the final database
with its extracted parasitics and records cells (without fill, decap and
tap cells), macros, area, utilization of the core area, the worst and total
negative slack for setup and hold at each corner, the number of signal nets
without wires, and the router's final violation count. The flow itself runs
under ``/usr/bin/time``, which gives its wall time and the peak memory of
its largest step. ``make pnr`` ends with a table of these figures and fails
when a unit's flow fails, a figure is missing, any slack is negative, a net
is unrouted or the router reports a violation. The flow runs with
``PNR_CORES`` threads (3 by default).

Routing and hold
~~~~~~~~~~~~~~~~

The earlier runs at 40 to 50 % utilization and a density of 0.60 to 0.65
had not finished detailed routing. In the run of ``bal_cpl_writer`` at 30 %
and 0.50, global routing used at most 23 % of any layer (M2) with no
overflow. The detailed router's first pass left 1,078 violations, mostly
end-of-line keep-out and recheck markers on M2, and three more iterations
brought them to 83, 26 and 0. The router's CPU
time was close to its wall time with three threads on a machine loaded to
about 25 on eight cores, so it ran at about one core's speed, and the
detailed routing of those 6,500 cells took 25 minutes.

Every output has a minimum delay of -5 % of the period, so a flop that
drives an output must hold its value for 159 ps after the clock edge,
uncertainty included. At the fast corner the clock tree, the flop and the
output buffer give about 140 ps, and the flow's repair adds hold buffers
until the estimate after global routing is met. The wires extracted after
detailed routing come out faster than that estimate, so the first routed
``bal_cpl_writer`` missed hold at BC by up to 19 ps on 88 output paths
(setup slack +935 ps at WC). ``HOLD_SLACK_MARGIN = 30`` makes the repair
overfix by 30 ps. A margin of 60 ps asked for more hold buffers than the
repair allows (``RSZ-0060``) in ``bal_cpl_writer`` and ``bal_ecn_1x1``.
There are no timing exceptions.

Layout results
~~~~~~~~~~~~~~

The units were run one at a time with ``make pnr BUILD=small
PNR_UNITS=<unit>`` and three threads, on a machine loaded to 25 to 30 on
eight cores. Slack is the worst slack after detailed routing with the
extracted parasitics, and every unit listed meets every criterion of
``make pnr``. Cells leave out fill, decap and tap cells, and utilization is
the cell area over the core area.

==============  =====  ========  ======  ========  =======  ========  =======  ==========  ======  =======
Unit            Cells  Area um2  Util %  Setup WC  Hold WC  Setup BC  Hold BC  Violations  Wall s  Peak GB
==============  =====  ========  ======  ========  =======  ========  =======  ==========  ======  =======
bal_cpl_writer  6,506  785.2     33.5    +888 ps   +56 ps   +1012 ps  +6 ps    0           1,836   2.97
bal_ecn_1x1     5,163  694.9     30.6    +176 ps   +61 ps   +1134 ps  +14 ps   0           2,254   5.26
==============  =====  ========  ======  ========  =======  ========  =======  ==========  ======  =======

Both units are whole at the small build's parameters (the table above), with
every net routed, no macros and no negative slack, so the total negative
slack is zero at both corners.

``bal_cpl_writer`` was routed once with ``HOLD_SLACK_MARGIN`` at zero, which
missed hold at BC as described above, and then rerun from the clock tree
with the margin, on the same synthesis and placement. ``bal_ecn_1x1`` had
stopped in its first attempt at the clock tree step, with the 60 ps
margin, and was rerun from there. So both wall times count the flow from
the clock tree on, and synthesis to placement took about 4 minutes more in
the earlier attempt. The detailed router took 25 and 30 minutes of these,
and it set the peak memory. ``bal_ecn_1x1`` needed five router iterations
(1,309, 183, 100, 4, 4 and 0 violations). Its worst setup path at WC has
+176 ps, against +509 ps before placement in ``make synth``.

``bal_ecn_1x2`` was started at 15:18 and was still running at the
deadline. ``bal_ecn_2x2``, ``bal_vnp``, ``bal_ring_fetch`` and ``bal_regs``
were not reached, so ``make pnr BUILD=small`` does not pass yet.

Gate-level checks
-----------------

``make gls BUILD=small`` checks the synthesized netlist of every unit in
``GLS_UNITS`` (by default the units of ``PNR_UNITS``). The netlist is the
flow's own synthesis result (``1_2_yosys.v``), from which the layout
starts, and ``make gls`` runs the flow's synthesis step first, which reuses
an earlier result. Two checks follow.

The reset check runs in Icarus with the platform's cell models (the
``*RVT*.v`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``).
``dv/gls/bal_gls_reset.py`` writes a bench from the netlist's ports that
holds ``rst_n`` low for four clock cycles and every other input low, as the
units beside it are in reset too, and every flop starts at X. At every
falling clock edge from the second reset cycle to 16 cycles after the
release, each control output of ``dv/gls/control_outputs.txt`` must be
known, or the check fails. The bench then names the other outputs that are
still unknown.

==============  ==========================================================
Unit            Control outputs checked
==============  ==========================================================
bal_cpl_writer  ``cpl_jt_ready``, ``cpl_regs_tail``, ``cpl_regs_stalled``,
                ``cpl_regs_holding``, ``cpl_regs_error``,
                ``cpl_regs_commit_valid``, ``cpl_dma_wr_req_valid``,
                ``cpl_dma_wr_valid``
bal_ecn_*       ``out_cz``, ``out_couple.valid`` (bit 12)
bal_vnp         ``out_start``
bal_ring_fetch  ``fetch_regs_sq_head``, ``fetch_regs_sq_stopped``,
                ``fetch_regs_sq_busy``, ``fetch_regs_error``,
                ``fetch_dma_rd_req_valid``, ``dma_fetch_rd_ready``,
                ``fetch_jt_desc_valid``
bal_regs        the AXI-Lite ready and valid outputs, ``irq``,
                ``regs_ctrl_enable``, ``regs_ctrl_halt``,
                ``regs_fetch_sq_tail``, ``regs_fetch_sq_reset``,
                ``regs_fetch_sq_restart``, ``regs_cpl_head``,
                ``regs_cpl_reset``, ``regs_cpl_retry``,
                ``regs_jt_abort_valid``, ``regs_jt_hold``,
                ``regs_code_wr_valid``, ``regs_rec_epoch_write``,
                ``regs_stats_clear``, ``regs_stats_rd_valid``
==============  ==========================================================

A qualifier that is read only together with a handshake valid is not
checked. ``cpl_dma_wr_last`` qualifies a write beat and stays unknown until
the first batch, because it is computed from the batch size register, which
has no reset. ``fetch_jt_desc_invalid`` qualifies a descriptor and is
computed from the descriptor buffer, which has no reset either. Both
were in the first list and were taken out after the first runs showed them
unknown, so the bench names them among the unknown outputs. The elementary
check node has no handshake of its own, so the valid bit of its output
couple is checked.

The unit benches then run on the netlists in Verilator
(``dv/gls/bal_gls_bench.sh``, ``GLS_BENCHES``): the variable node bench on
the ``bal_vnp`` netlist, the check node processor bench with its 66
elementary check nodes taken from the three ``bal_ecn`` netlists, and the
host bench with the netlists of ``bal_regs``, ``bal_ring_fetch`` and
``bal_cpl_writer``. A small shell in ``dv/gls`` stands in for ``bal_vnp``
and for ``bal_ecn``, because the benches read ``LATENCY`` from the lane and
the processor picks a node by its bubble shape. For these runs Yosys first
flattens each netlist over the functions of the cells' Liberty files. The
platform's Verilog cell models are not used here, because under Verilator
the ``bal_vnp`` netlist over them gave a wrong last couple in every message
(4,467 failures), while the same netlist over the Liberty functions passes,
and so does a netlist of the RTL written by Yosys before mapping.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gls BUILD=small`` was run once, with ``fetch_jt_desc_invalid`` still
on the list. Its reset checks gave:

==============  ======  ===================================================
Unit            Result  Outputs unknown out of reset
==============  ======  ===================================================
bal_cpl_writer  pass    none checked (``cpl_dma_wr_last`` unchecked)
bal_ecn_1x1     fail    ``out_couple.valid``
bal_ecn_1x2     fail    ``out_couple.valid``
bal_ecn_2x2     fail    ``out_couple.valid``
bal_vnp         pass    none
bal_ring_fetch  fail    ``fetch_jt_desc_invalid``, since taken off the list
bal_regs        pass    none
==============  ======  ===================================================

With ``fetch_jt_desc_invalid`` taken off the list, the reset check of
``bal_ring_fetch`` passes. That rerun used the same script and Icarus
command by hand, not ``make gls``.

The elementary check node's output couple register (``out_couple_q`` in
``bal_ecn``) has no reset, and its valid bit stays unknown until the first
message. It is loaded only while the node emits, so the check fails in all
three shapes. The check node processor bench on the RTL starts every flop
from a random value, which does not show an unknown.

The variable node bench (seed 1) checked 4,467 messages with no failure on
the ``bal_vnp`` netlist, as it does on the RTL. The host bench (seed 1,
small build) passed with 100,720 checks and no failure on the netlists of
``bal_regs``, ``bal_ring_fetch`` and ``bal_cpl_writer``. The check node
processor bench did not build: Verilator's front end had reached 6.5 GB
after 10 minutes on the RTL with the 66 gate-level nodes, and it was
stopped to stay within the memory of the layout run beside it. The whole
``make gls BUILD=small`` run took 67 minutes of wall time, most of it the
flow's synthesis of ``bal_ring_fetch`` and ``bal_regs`` and the Verilator
builds, and it failed on the reset checks and the check node processor
bench above.

Results
-------

The figures below are from ``make synth`` on the slow corner at 2.78 ns.
The units were run in groups with ``SYNTH_ONLY``, at most two at a time, on
a shared machine whose load stayed between 18 and 27 on eight cores, so the
run times say little about an idle machine. Cells, area and flip-flops are
the unit's own, without the units that it holds, and the area includes the
RAM macros. The time is the wall time of the unit's synthesis and timing.
The small build's elementary check nodes and check node processor were run
before the flow recorded times, and their logs give about 45 s for each
elementary check node and 330 s for the processor. The ``bal_top`` row
holds the statistics block and the reset synchronizer beside the glue.

Small build:

===================  =========  =======  ======  ========  ======  =================  ======
Unit                 Instances  Cells    Macros  Area um2  Flops   Worst setup slack  Time s
===================  =========  =======  ======  ========  ======  =================  ======
bal_ecn_2x2          56         7,934    0       949.8     665     +245 ps            -
bal_ecn_1x2          88         6,327    0       788.6     646     +263 ps            -
bal_ecn_1x1          120        5,455    0       695.9     641     +509 ps            -
bal_vnp              96         8,444    0       1,063.6   785     +1,022 ps          51
bal_cnp              4          81,009   0       15,273.2  26,551  +1,079 ps          -
bal_llr_gen          4          23,875   0       3,009.7   2,199   +1,368 ps          155
bal_dma              1          96,418   36      18,605.3  16,085  +1,092 ps          198
bal_encoder          1          103,847  4       14,725.0  11,679  +936 ps            446
bal_regs             1          22,790   0       2,924.6   3,214   +446 ps            102
bal_job_table        1          59,020   3       8,658.1   8,448   +145 ps            295
bal_recovery         1          163,199  0       22,449.7  27,368  +441 ps            1,288
bal_ring_fetch       1          12,514   0       1,717.2   2,140   +881 ps            35
bal_cpl_writer       1          5,638    0       691.5     670     +1,030 ps          21
bal_code_table       1          73,477   0       9,745.4   11,484  +831 ps            166
bal_core             1          267,425  0       35,721.3  36,159  +1,238 ps          1,267
bal_top (glue)       1          16,088   0       2,284.7   2,555   +1,746 ps          66
bal_ram_1r1w_24x16   96         2,123    0       299.4     408     +1,650 ps          7
bal_ram_1r1w_24x64   48         8,104    0       1,142.3   1,560   +1,550 ps          22
bal_ram_1r1w_48x384  48         187      3       845.3     2       +1,614 ps          7
bal_ram_1r1w_48x64   48         16,142   0       2,277.3   3,120   +1,530 ps          33
bal_ram_1r1w_768x36  1          1        12      2,751.9   0       +1,682 ps          6
bal_ram_1r1w_76x384  1          283      6       1,683.1   2       +1,614 ps          7
bal_ram_sp_48x192    72         182      6       422.5     2       +1,614 ps          7
bal_rotate_4x12x0    24         267      0       27.9      0       +926 ps            7
bal_rotate_4x12x1    24         267      0       27.2      0       +924 ps            8
bal_rotate_4x1x0     24         22       0       2.2       0       +964 ps            6
===================  =========  =======  ======  ========  ======  =================  ======

Large build:

==============  =========  =======  ======  ========  ======  =================  ======
Unit            Instances  Cells    Macros  Area um2  Flops   Worst setup slack  Time s
==============  =========  =======  ======  ========  ======  =================  ======
bal_ecn_2x2     not known  9,330    0       1,112.9   795     +246 ps            49
bal_ecn_1x2     not known  7,600    0       940.8     776     +298 ps            43
bal_ecn_1x1     not known  6,344    0       819.0     771     +457 ps            29
bal_vnp         not known  10,657   0       1,366.5   1,009   +952 ps            62
bal_cnp         not known  81,397   0       15,267.9  26,377  +1,242 ps          301
bal_llr_gen     not known  26,144   0       3,295.5   2,479   +1,355 ps          192
bal_dma         1          126,961  48      24,476.0  20,870  +1,139 ps          277
bal_encoder     1          103,847  4       14,725.0  11,679  +936 ps            409
bal_regs        1          25,034   0       3,143.6   3,214   +481 ps            106
bal_job_table   1          60,978   3       8,830.3   8,451   +116 ps            438
bal_recovery    1          163,199  0       22,449.7  27,368  +441 ps            1,288
bal_ring_fetch  1          12,514   0       1,717.2   2,140   +881 ps            35
bal_cpl_writer  1          5,638    0       691.5     670     +1,030 ps          21
bal_code_table  1          92,214   0       11,713.5  12,122  +829 ps            212
bal_core        2          -        -       -         -       not run            -
bal_top (glue)  1          29,910   0       4,241.1   4,730   +1,746 ps          119
==============  =========  =======  ======  ========  ======  =================  ======

The small build comes to 5,109,580 cells, 637 macros, 768,544.7 um2 and
745,220 flip-flops. Of that, one core with everything it holds is 4,556,589
cells, 594 macros, 686,743.1 um2 and 661,577 flip-flops. The large build has
no total, because its ``bal_core`` did not finish. ``make synth`` prints
these sums as "with the units it holds" lines.

Check node processor
~~~~~~~~~~~~~~~~~~~~

A check node processor holds 66 elementary check nodes: 14 of two bubble
rows and two columns, 22 of one row and two columns, and 30 of one row and
one column, in both builds. Its own logic is the presorter, the switches,
the delay lines of the forward-backward network, the compaction and the
context store. The whole processor, its own part and its elementary check
nodes together, comes to:

=====  =======================  =========  ==========  ==========
Build  Part                     Cells      Area um2    Flops
=====  =======================  =========  ==========  ==========
small  own                      81,009     15,273.2    26,551
small  66 elementary nodes      413,920    51,524.3    42,752
small  whole processor          494,929    66,797.5    69,303
large  own                      81,397     15,267.9    26,377
large  66 elementary nodes      488,140    60,849.0    51,332
large  whole processor          569,537    76,116.9    77,709
=====  =======================  =========  ==========  ==========

The whole-processor lines are printed by ``make synth`` ("bal_cnp with the
units it holds"). The worst path of every elementary check node starts at
``in_start`` with its 30 % input budget, and the processor's own worst path
runs from its start pipeline into the compaction queue (small build) or the
context head (large build).

Recovery sequencer
~~~~~~~~~~~~~~~~~~

``bal_recovery`` maps with the flow's own settings in 21 minutes, and it
meets 2.78 ns with +441 ps, so its RTL is unchanged. Before ABC its own logic
is about 63,000 generic gates (122,700 AIG nodes, 91 levels), most of it the
bookkeeping per entry, generation and read (3,584 reserved-id bits and the
last queue number of every entry and read) with their multiplexers. No path
is structurally deep. After the first delay-driven mapping of the flow's
script the AIG is 42 levels deep. The time goes into ABC's choice
computation, which the script runs six times (``&dch`` once and ``&synch2``
in each of its five rounds). ``&dch`` alone took 3.5 minutes on this AIG.
On a machine loaded to 26 to 40 the whole script took longer than the
60-minute limit, so the unit now runs last with the long limit. Its worst
path runs from ``regs_rec_epoch`` through the response match to the
``rec_jt_failed`` output, an input-to-output path with 40 % of the period.

Symbol LLR generator and core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep of the loader holds one single-symbol generator per lane
(``bal_llr_gen`` with ``SYMS = 1``), four in the small build and eight in
the large build, so the lane is mapped once. As one flat module with eight
lanes it had not finished in any run. The lane maps in under four minutes
and meets 2.78 ns with more than 1.3 ns to spare, so its pipeline is
unchanged.

The first run of the small build's ``bal_core`` was stopped by the
kernel's out-of-memory killer after 35 minutes, when the shared machine ran
short of memory, with 60 of its 430 modules mapped. ABC maps every module
that the slang frontend elaborates, and a core holds 242 two-port RAM
wrappers, 72 single-port RAM wrappers and 72 rotators. With those held as
blackboxes and mapped once per shape, the core's own part maps in 21
minutes and each shape in under a minute.

The large build's core ran out of its 8 GB cap in Yosys's latch check
(``proc_dlatch``) of ``bal_loader_sweep``. Each staging slot wrote its lanes
at an index computed from the half of the group (``message_q`` at half times
lanes plus i), and Yosys expands every such write over the whole slot, 3,072
bits in the large build, for each of the 128 lane and couple writes. The
slot now enables each lane by comparing the half with the lane's own, which
is the same logic with a static index, and the large core gets through
elaboration. The decoder core testbench passes on both builds with the
change (seed 7, 122 checks each), and so do the small build's
``smoke_decode_hard`` and ``recover_ladder`` subsystem tests. The small
build's figures above include the change, which took the core's own part
from 272,121 to 267,425 cells.

Worst paths
~~~~~~~~~~~

Every unit meets 2.78 ns, and most worst paths are port paths, so they
depend on the budgets of the constraint file. The closest is
``bal_job_table``. Its worst path runs from a record source's valid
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

The worst path of each unit in the small build:

==============  ==========================  =============================  =========
Unit            Start                       End                            Slack
==============  ==========================  =============================  =========
bal_ecn_2x2     ``in_start``                ``queue_q`` registers          +245 ps
bal_ecn_1x2     ``in_start``                ``pass_delayed`` registers     +263 ps
bal_ecn_1x1     ``in_start``                ``queue_q`` registers          +509 ps
bal_vnp         ``in_start``                ``merge_shared_q`` registers   +1,022 ps
bal_cnp         ``start_q`` registers       compaction ``queue_q``         +1,079 ps
bal_llr_gen     ``mag_s1`` registers        ``list_s3`` registers          +1,368 ps
bal_dma         ``halt``                    read splitter ``span_q``       +1,092 ps
bal_encoder     ``sched_enc_job_valid``     ``enc_code_rd_valid``          +936 ps
bal_regs        ``cpl_regs_tail``           ``regs_fetch_sq_reset``        +446 ps
bal_job_table   ``enc_sched_result_valid``  ``jt_rec_next_entry``          +145 ps
bal_recovery    ``regs_rec_epoch``          ``rec_jt_failed``              +441 ps
bal_ring_fetch  ``code_slot_valid``         ``fetch_jt_desc_invalid``      +881 ps
bal_cpl_writer  ``dma_cpl_wr_done``         ``cpl_regs_error``             +1,030 ps
bal_code_table  ``regs_code_wr_slot``       ``code_regs_wr_refused``       +831 ps
bal_core        ``u_iter_ctrl`` register    ``u_addr_gen`` ``above_s2``    +1,238 ps
bal_top         reset synchronizer          ``m_axi_arvalid``              +1,746 ps
==============  ==========================  =============================  =========

Every RAM wrapper and rotator shape of the core has at least +924 ps.

The RAM wrappers were checked in simulation with their macro models by the
DMA testbench (both client counts), the host testbench (both builds) and the
encoder testbench (small build), all without a failure, and by a directed
random comparison against a flop array for the depth-tiled and width-tiled
shapes used by the cores, including same-address collisions and idle
cycles. The decoder core testbench, which builds the cores with the macro
models, passes all 122 of its checks on both builds (seed 7).

What was not run
----------------

* ``make synth`` as one command. The units were run in groups with
  ``SYNTH_ONLY``, two groups at a time, and the tables above collect them.
  ``make synth`` alone maps every unit in turn.
* ``bal_core`` of the large build, with its RAM wrapper and rotator shapes.
  Its first run ran out of the 8 GB cap in Yosys's latch check of
  ``bal_loader_sweep``. The rerun after the staging slot change got through
  elaboration and had mapped 25 of its modules in ABC when it was stopped
  for the deadline after 35 minutes, in ``bal_slot_decide``. So the large
  build has no total.
* Timing across unit boundaries. Each unit is timed alone against the port
  budgets of the constraint file, and a path through a blackbox is not
  timed in its holder.
* ``make pnr BUILD=small`` as one command. Each unit was run alone with
  ``PNR_UNITS``, and the layout table collects them. ``bal_ecn_2x2``,
  ``bal_vnp``, ``bal_ring_fetch`` and ``bal_regs`` were not reached, and
  ``bal_ecn_1x2`` had not finished at the deadline.
* A layout of ``bal_dma``, ``bal_job_table``, ``bal_code_table``,
  ``bal_encoder``, ``bal_recovery``, ``bal_llr_gen``, the check node
  processor's own logic or ``bal_core``'s own units, whole, at a reduced
  size or split into submodules.
* ``smoke_decode_hard`` on the small build's synthesized netlist. The whole
  netlist is about 5.1 million cells and has never been built in one piece,
  because ``make synth`` maps the units one at a time and Yosys needed over
  21 GB to read the large top flat. It was not attempted. Verilator's RTL
  lint of the large top alone took 7 GB, and the small build's RTL bench
  runs at 750 to 950 cycles per CPU second, so a gate-level model of about
  5 million cells was judged to be past the 9 GB and the time available on
  this machine. The unit benches ran on the netlists of the laid-out units
  instead, see the gate-level checks.
