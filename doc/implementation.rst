Implementation
==============

The design is implemented with OpenROAD-flow-scripts on the ASAP7 PDK at
360 MHz (a 2,777 ps period), one clock for the whole subsystem. Three make targets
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

=========================  ========================================
Constraint                 Value
=========================  ========================================
clock ``clk``              2,777 ps (360 MHz is 2,777.8 ps)
clock uncertainty          20 ps on both clocks
port clock ``clk_ports``   virtual, 2,777 ps, source latency 135 ps
``clk`` before its tree    ideal, latency 135 ps
input delay, maximum       30 % of the period (833.1 ps)
input delay, minimum       0.5 % of the period (13.9 ps)
output delay, maximum      30 % of the period (833.1 ps)
output delay, minimum      -0.5 % of the period (-13.9 ps)
input driver               BUFx2_ASAP7_75t_R
output load                3.898 fF
=========================  ========================================

A path from an input straight to an output therefore has 40 % of the
period. There are no timing exceptions.

The port delays are taken from the virtual clock ``clk_ports``. In the
subsystem the flops that drive a unit's inputs and take its outputs sit at
the end of a clock tree like the unit's own, so the virtual clock's source
latency stands for that tree. Measured from an ideal clock instead, every
flop that registers an input straight from the port would have to absorb its
own tree's whole latency as hold time, which is what stopped
``bal_iter_ctrl``'s earlier layouts. The latency is one figure for every
unit, the mean insertion delay at the fast corner (where hold is checked)
of six units after clock tree synthesis, rise to rise, averaged over each
unit's earliest and latest flop:

==================  =================  =================
Unit                BC insertion (ps)  WC insertion (ps)
==================  =================  =================
bal_cpl_writer      83 to 98           134 to 156
bal_vnp             85 to 108          138 to 167
bal_output          116 to 150         190 to 232
bal_ring_fetch      121 to 151         189 to 226
bal_regs            153 to 190         232 to 276
bal_job_table_8     172 to 211         264 to 312
==================  =================  =================

The mean of the six units' mid-points is 136.5 ps at BC, rounded down to
135 ps. At the slow corner the same trees are about 75 ps longer, so there
the inputs arrive about 75 ps early and the outputs are required about 75
ps early, compared with a neighbour whose tree matches the unit's own.

The hold budget of a port is split at one point, 0.5 % of the period
(13.9 ps) after the neighbours' edge. A driving unit must hold its outputs
that long, and a receiving unit may assume its inputs hold that long, so
the two sides of a unit-to-unit path agree. The figure is the fastest
clock-to-output delay of a DFFHQNx1 at BC (about 34 ps with a light load)
less the 20 ps uncertainty. A flop at the end of a 135 ps tree that drives
an output therefore meets the output's hold requirement (169 ps after the
ideal edge) with no buffer, and an input that goes straight to a flop at
that latency keeps about 14 ps against a hold time of at most 5 ps. A unit
whose own tree is shorter or longer than 135 ps moves the difference onto
its outputs or its inputs (Layout under the split hold budget).

Until its tree is built, the unit's own clock carries the same
latency as ideal network latency, so synthesis and placement see the ports
where they will be. The flow makes the clock propagated after clock tree
synthesis, which replaces that latency with the tree's own. The insertion
delays were read with ``report_clock_latency`` from the clock tree step's
database of each unit, with the placement parasitics estimated.

Elaboration
-----------

``make elab`` reads the whole design of each build into Yosys through the
slang frontend with the hierarchy kept, runs ``proc`` and fails on a latch,
a combinational loop, or an undriven or multiply driven net (``check
-assert``). The check node processor, its elementary check nodes, the
variable node lane, the symbol LLR generator lane and the RAM macro models
repeat in one shape per build. ``syn/elab.tcl`` reads them as blackboxes in
the top and then elaborates each shape once on its own, with the
parameters taken from the top's instances. The RAM wrappers, lane rotators
and FIFOs come in several shapes with different port widths. A blackbox
takes the port widths of one instance, so these are elaborated in place,
and ``make elab`` fails when Yosys resizes a blackbox port, because the
resized nets would go unchecked. ``ELAB_BUILDS`` selects the builds.

=====  =================================  =========  ===========
Build  Shapes elaborated after the top    CPU time   Peak memory
=====  =================================  =========  ===========
small  10                                 39 s       364 MB
large  10                                 127 s      1.33 GB
=====  =================================  =========  ===========

The ten shapes are one check node processor, three elementary check nodes,
one variable node lane, one LLR generator lane and four macro models. The
figures are user and system time and the peak resident size from
``/usr/bin/time -v make elab ELAB_BUILDS=SMALL`` and ``ELAB_BUILDS=LARGE``,
run one after the other on a shared machine loaded to about 29 on eight
cores. Most of the large build's time is the two cores, whose several
hundred RAM wrappers slang elaborates once per instance.

Wide arrays written at a computed index
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys turns a register write at a computed index into a packed array into
logic that spans the whole array, once for every such write. At the large
build's parameters this kept ``bal_loader_sweep``, ``bal_loader``,
``bal_core`` and ``bal_top`` from getting through elaboration until the
loader sweep's staging slot was written at fixed lane indices, each lane
enabled by its own half. The slot ring of the core and the code table,
which stored a slot at its tag or slot number, now write each entry on its
own decoded enable too. The table gives the CPU time of ``read_slang
--keep-hierarchy`` with the check node and variable node column wrappers as
blackboxes, followed by ``hierarchy``, ``proc`` and ``check``, at the large
build's parameters, on the revision with the staging slot change and on
this one.

====================  =========  ============  ===========
Module (large build)  Before     After         Peak memory
====================  =========  ============  ===========
``bal_loader_sweep``  8.8 s      unchanged     248 MB
``bal_loader``        13.2 s     unchanged     319 MB
``bal_core``          47.2 s     57.3 s        705 MB
``bal_top``           140.4 s    133.8 s       1.43 GB
====================  =========  ============  ===========

Both columns were taken on the loaded machine, and the differences of the
last two rows are within its spread. The loader files did not change after
the staging slot change, so they were not measured again.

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

A held unit that comes in several shapes (``bal_ecn`` in the check node
processor, and ``bal_ram_1r1w``, ``bal_ram_sp`` and ``bal_rotate`` in the
core) gets one blackbox per shape, named after its parameters
(``bal_ram_1r1w_48x384`` is 48 bits by 384 words). ``syn/synth.tcl`` renames
the instances of each shape, elaborates the shape alone to take its ports
and turns it into a blackbox. One blackbox for all shapes has the port
widths of one instance, and Yosys then resizes the ports of every other
shape, which cuts the upper bits of wider read data and lets synthesis
remove the logic behind them.

The summary counts every instance of a shape against the unit of that
name. A core holds several hundred RAM wrappers and rotators in a few
shapes. ABC maps every module that the slang frontend elaborates anew, at a
cost of seconds to tens of seconds even for a small one, so ``make synth``
lists the shapes from the ``bal_core`` netlist (``syn/summary.py shapes``)
and maps each once.

Each build starts with its core, the longest and least known unit, and the
large build comes first. ``bal_recovery``, ``bal_ring_fetch`` and
``bal_cpl_writer`` have no parameters and are the same in both builds, so
they are mapped once, last, into ``build/synth/common``, and counted in
each build.

``syn/synth_timing.tcl`` times each netlist in OpenSTA with the
slow-corner Liberty files of the flow's platform and ``syn/constraint.sdc``,
so the ports of every unit see the budgets of the constraint file. Resets
are not buffered before placement, so the recovery and removal checks and
the paths from ``rst_n`` are left out. The clock is ideal, and there are no
wire loads.

Paths across unit boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A unit timed alone sees 30 % of the period outside each of its ports. A path
from one unit's output to another unit's input is therefore covered by the two
runs only if the driver's logic after its last register and the receiver's
logic before its first register fit in one period together. The constraint file
lets each side take up to 70 %, 140 % in all, so the budgets prove nothing on
their own. Not every boundary is registered at one end either. Several units
have paths from an input straight to an output (in the results below,
``bal_job_table`` from ``regs_job_table_abort_valid`` to
``job_table_recovery_src_entry``, ``bal_recovery`` from ``regs_recovery_epoch`` to
``recovery_job_table_failed`` and ``bal_code_table`` from ``regs_code_wr_slot`` to
``code_regs_wr_refused``), and these chain through the top.

So ``make synth`` ends by timing each unit that holds others (``bal_cnp``,
``bal_core`` and ``bal_top``) a second time with every held unit replaced
by a timing model (``syn/synth_boundary.tcl``). OpenSTA extracts each model
from the held unit's netlist with ``write_timing_model``, bottom up: the
units without held units first, then ``bal_cnp`` with the elementary check
node models, ``bal_core`` with the models of the check node processor, the
variable node lane, the LLR generator lane and each RAM and rotator shape,
and ``bal_top`` with the core and the other top units. A model keeps the
setup and hold arcs of every input, the clock-to-output arcs and the
combinational arcs from input to output of its unit. The holding unit's
worst slack then covers every path into, out of and between its held units
through its own logic, and its own ports keep the budgets of the
constraint file. A held unit without a model fails the run, so no instance
is left untimed. The results follow the unit table as "Timing across unit
boundaries", and a negative slack or a missing result fails the target.
``make synth-boundary`` reruns this step on earlier results. It extracts
the model of a unit without held units again only when the unit was mapped
after its model was written.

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

The design is laid out unit by unit. ``make pnr`` runs the units listed in
``PNR_UNITS``, each with its own ``syn/<unit>/config.mk``, which includes
the shared settings of ``syn/common.mk``, and every run reads the one
constraint file ``syn/constraint.sdc``. A unit past 40,000 cells is laid
out at a reduced size, as its parts, or with its repeated submodules as
blocks (Reduced sizes and parts, Hierarchical runs). ``make pnr`` lays out
the small build unless you give ``BUILD`` on the command line
(``LAYOUT_BUILD`` in ``syn/pnr.mk``). A run is named after its
configuration folder, so one module can be laid out in several shapes (the
three elementary check node shapes are all ``bal_ecn``). The shared
settings are:

* the slang frontend, with unit parameters passed as ``VERILOG_TOP_PARAMS``
* ``SYNTH_ARGS = -noabc`` and an empty ``ADDER_MAP_FILE``, because the
  platform's adder map builds slow ripple chains
* timing at the WC and BC corners (``CORNERS = WC BC``, with the macro
  Liberty files added to both)
* the macro LEF and Liberty files of the wrappers, ``MACRO_PLACE_HALO = 2 2``
  and ``GDS_ALLOW_EMPTY = fake.*``
* ``HOLD_SLACK_MARGIN = 40`` (ps), and a hold repair buffer limit of the
  instance count (``BAL_MAX_BUFFER_PERCENT = 100`` through
  ``syn/repair_limit.tcl``)
* in a few units, a shallower clock tree, a clock root chain, a lower hold
  margin, cell padding or a lower utilization (Routing and hold)

By default ``PNR_UNITS`` holds every run of the README's Layout table, 59
in all, with the blocks and parents of six hierarchical runs. The standalone
configurations of ``bal_llr_gen``, ``bal_encoder_accum_row`` and the three
RAM shapes are not in the list, because the sweep, the accumulator, the
slot stages and the decision memories harden the same shapes as their
blocks. ``make gls`` takes the same list. Every unit is laid out at 30 %
utilization and a placement density of 0.50, unless the table below gives
other figures.

=========================  ================  ==========================================================
Unit                       Module            Parameters (small)
=========================  ================  ==========================================================
bal_ecn_1x1                bal_ecn           T = 16, 1 x 1 bubbles
bal_ecn_1x2                bal_ecn           T = 16, 1 x 2 bubbles
bal_ecn_2x2                bal_ecn           T = 16, 2 x 2 bubbles
bal_vnp                    own name          NM = 12
bal_cnp_presort            own name          none
bal_cnp_compact            own name          NM = 12
bal_cnp_start_line         own name          LENGTH = 58, at 15 % utilization
bal_cnp_entry              own name          NM = 12
bal_cnp_switch_to_sorted   bal_cnp_switch    WIDTH = 13, TO_SORTED = 1, at 15 % and a density of 0.30
bal_cnp_switch_to_input    bal_cnp_switch    WIDTH = 12, TO_SORTED = 0
bal_cnp_append             own name          NM = 12
bal_cnp_context            own name          DEPTH = 5
bal_cnp_divide             own name          NM = 12
bal_cnp_phase_nm           bal_cnp_phase     LENGTH = 12, at 3 % utilization
bal_cnp_phase_slot         bal_cnp_phase     LENGTH = 16, at 3 % utilization
bal_cnp_delay_46           bal_cnp_delay     WIDTH = 14, DELAY = 46
bal_llr_gen                own name          NM = 12, SYMS = 1
bal_loader_fetch           own name          WORDS = 36, at 15 % utilization
bal_loader_gather          own name          BUILD small, at a density of 0.40
bal_loader_sweep           own name          BUILD small, four bal_llr_gen blocks
bal_loader_control         own name          BUILD small
bal_output                 own name          BUILD small
bal_iter_ctrl              own name          BUILD small, at 24 % and a density of 0.40
bal_addr_gen               own name          BUILD small
bal_slot_read              own name          BUILD small, at 18 % utilization
bal_slot_decide            own name          BUILD small, at 20 % and a density of 0.35
bal_slot_write             own name          BUILD small, 24 bal_ram_1r1w blocks
bal_slot_align             own name          BUILD small, 24 bal_ram_1r1w blocks
bal_ram_1r1w_48x64         bal_ram_1r1w      WIDTH = 48, DEPTH = 64
bal_ram_1r1w_24x64         bal_ram_1r1w      WIDTH = 24, DEPTH = 64
bal_ram_1r1w_24x16         bal_ram_1r1w      WIDTH = 24, DEPTH = 16
bal_dec_mem                own name          BUILD small, 96 bal_ram_1r1w blocks
bal_chd_mem                own name          BUILD small, 24 bal_ram_1r1w blocks
bal_c2v_mem                own name          BUILD small
bal_intr_mem               own name          BUILD small
bal_regs                   own name          BUILD small
bal_ring_fetch             own name          none
bal_job_table_8            bal_job_table     BUILD small, ENTRIES = 8
bal_job_dispatch           own name          BUILD small, ENTRIES = 64
bal_job_usage              own name          none
bal_cpl_writer             own name          none
bal_recovery_select        own name          ENTRIES = 32, at 25 % utilization
bal_recovery_request       own name          ENTRIES = 32, at 18 % utilization
bal_recovery_response      own name          ENTRIES = 32
bal_stats                  own name          BUILD small
bal_dma_1                  bal_dma           CLIENTS = 1
bal_encoder_*              own name          none (setup, unpack, output, chain)
bal_encoder_control        own name          none
bal_encoder_accum          own name          none, two bal_encoder_accum_row blocks
bal_encoder_accum_row      own name          none
=========================  ================  ==========================================================

The RAM shapes take their parameters from their instances: 48 x 64 is the
delay buffer of each of the 24 columns of the slot write and align stages,
24 x 64 a bank of the channel hard decision memory and 24 x 16 a bank of
the decision memory. A block configuration, for example
``syn/bal_slot_write/bal_ram_1r1w/config.mk``, includes the shape's own
configuration.

Hierarchical runs
~~~~~~~~~~~~~~~~~

A unit that is past 40,000 cells because of its repeated submodules is laid
out in the flow's hierarchical mode. Its configuration names the submodule in
``BLOCKS``, and the submodule is laid out once on its own, ends in the
flow's ``generate_abstract`` step (a LEF view and a Liberty timing model
per corner), and is placed in the parent as a macro wherever the parent
instantiates it. In this version of the flow a block works as follows:

* The block is named after its module, and its configuration is the file
  ``<block>/config.mk`` in the parent's configuration folder.
* The parent's flow takes the abstract from the results of the run named
  ``<parent run>_<block>`` (``bal_slot_write_small_bal_ram_1r1w``), so
  ``syn/abstract.mk`` names the block's run that way.
* The flow's Makefile makes the parent's synthesized database depend on the
  block's LEF and ``<block>_typ.lib``, and lays the block out itself when
  either is missing. With ``CORNERS`` set the abstract step writes
  ``<block>_WC.lib`` and ``<block>_BC.lib`` instead, so ``syn/abstract.mk``
  adds a third corner named ``typ`` with the WC libraries in that step.
* The platform's block grid (``BLOCK_grid_strategy.tcl``) rings a block on
  M4 and M5 and gives its power pins on M5, and the parent's grid
  (``BLOCKS_grid_strategy.tcl``, picked by the platform when ``BLOCKS`` is
  set) connects its M6 stripes to them. A block therefore routes on M2 to
  M5 only (``MAX_ROUTING_LAYER = M5``).

``syn/blocks.mk``, which each parent includes after ``BLOCKS``, sets the
parent's libraries. Each corner reads the block's model of that corner. The
flow passes every Liberty cell to the slang frontend as a blackbox, and
slang then gives each instance all of its module's parameters, local ones
and genvars included, which a Liberty cell does not declare, so elaboration
stops. The block's Liberty model is therefore kept out of synthesis
(``LIB_FILES``), the block is named in ``SYNTH_BLACKBOXES`` instead, and
``syn/blocks_params.tcl`` removes the parameters from its instances after
elaboration (``SYNTH_CANONICALIZE_TCL``), because OpenROAD's netlist reader
stops at parameters on an instance (STA-0171).

``make pnr`` lists a block as ``parent/block`` in ``PNR_UNITS``, before
its parent. ``syn/pnr_run.py`` runs the block's flow and report like any
unit, then its abstract step, and starts the parent only when all of its
listed blocks have written their abstracts. A block whose flow or abstract
fails keeps its parent from starting, and both then have no result. The
slot write and align stages each harden their own copy of the 48 x 64 RAM,
because the parent's flow looks for the abstract under its own run name.

These units are laid out as hierarchical runs. The cells are from the
flow's synthesis step, the parent's with each block as one instance.

==================  ==========  =========================  ===========  ======
Parent              Own cells   Block                      Block cells  Copies
==================  ==========  =========================  ===========  ======
bal_loader_sweep    39,788      bal_llr_gen                25,375       4
bal_slot_write      25,736      bal_ram_1r1w 48 x 64       16,142       24
bal_slot_align      13,075      bal_ram_1r1w 48 x 64       16,142       24
bal_dec_mem         10,139      bal_ram_1r1w 24 x 16       2,123        96
bal_chd_mem         1,231       bal_ram_1r1w 24 x 64       8,104        24
bal_encoder_accum   948         bal_encoder_accum_row      22,452       2
==================  ==========  =========================  ===========  ======

A parent's die is drawn at 30 % of its cell and macro area, like any
unit's, and the blocks bring their own free space, so the parent's own
cells fill little of it (5 % of the sweep's core and 0.3 % of the align
stage's). The configurations do not nest, so a block cannot itself be a
hierarchical run.

Reduced sizes and parts
~~~~~~~~~~~~~~~~~~~~~~~

The job table holds 64 entries in the design and synthesizes to about
59,000 cells. ``bal_job_table_8`` lays it out with ``ENTRIES = 8``, its own
parameter, which the formal proofs also reduce, and the flow's synthesis
gives 22,470 cells at that size. Below 32 entries the 163-bit dispatch
payload RAM stays in flops (4,096 bits or less), so 16 and 32 entries give
38,357 and 37,599 cells, neither much smaller than 40,000. The completion
record queue (``CPL_QUEUE_DEPTH``) and the dispatch registers of each unit
do not depend on ``ENTRIES`` and keep their size. The dispatch queues
(``bal_job_dispatch``, 5,162 cells and three register file macros at 64
entries) and the usage counters (``bal_job_usage``, 3,271 cells) are also
laid out alone at full size.

The encoder synthesizes to about 104,000 cells and has no size parameter,
so it is laid out as its parts, each with a configuration of its own: the
job setup (``bal_encoder_setup``, about 6,800 cells in ``make synth``), the
input unpacker (7,400), the frame output (14,300, with the info RAM's four
register file macros), the staircase chain (18,200) and the job registers
and result FIFOs (``bal_encoder_control``, 5,944 cells with 1,584
flip-flops in the flow's synthesis). The check-sum accumulator holds one
lane per check row (``bal_encoder_accum_row``, 22,452 cells in the flow's
synthesis), and ``bal_encoder_accum`` is laid out with its two rows as
blocks. ``bal_encoder`` itself holds only the wiring between its parts.

The core is laid out as its own units below ``bal_core``, each whole at
the small build's parameters as ``bal_core`` and ``bal_loader`` give them
(``BUILD`` small, and the default ``WORDS`` of 36 for the loader's fetch
and gather). ``bal_core``'s own logic is wiring between its 41 instances,
and ``bal_loader``'s between its parts, because its load sequencer and RAM
ports are the module ``bal_loader_control``. The flow's synthesis step, run
alone with the configuration that ``make pnr PNR_UNITS=<unit>`` uses,
gives these cell counts:

=======================  ======================================================
Unit                     Cells
=======================  ======================================================
``bal_loader_control``   3,350, with 614 flip-flops and 18 register file macros
``bal_loader_fetch``     3,909
``bal_output``           12,260
``bal_slot_decide``      14,284
``bal_addr_gen``         20,561
``bal_slot_read``        23,514
``bal_llr_gen``          25,375
``bal_loader_gather``    33,767
``bal_iter_ctrl``        37,668
``bal_slot_ring``        43,311 at 8 tags, laid out at 4
=======================  ======================================================

``bal_slot_ring`` holds the context of every slot in flight, one per slot
tag, and ``bal_slot_ring_4`` lays it out with ``TAGS = 4`` (21,021 cells)
in place of the design's 8. The slot write and align stages hold a 64-entry
delay buffer for each of their 24 columns, 48 bits wide at four lanes, so
each buffer (3,072 bits) stays in flops, and ``bal_slot_write`` whole gave
439,119 cells in the flow's synthesis. Both stages are therefore laid out
with their buffers as blocks. The memories of the core hold their RAM
wrappers in one shape each. The decision and channel hard decision
memories keep their banks in flops and are laid out with the banks as
blocks. The check-to-variable and intrinsic memories map their banks to
register file and SRAM macros and are laid out whole with 144 and 432
macros. The flow's macro placer finds no placement of the intrinsic
memory's 432 macros, whose halos double their area (MPL-0040), so
``syn/bal_intr_mem/macro_grid.tcl`` places its 72 banks in a 9 by 8 grid of
blocks, each two macros wide facing a pin channel.

The other units are too large to lay out whole, so ``make synth`` covers
them. ``bal_cnp`` with its 66 elementary check nodes synthesizes to about
495,000 cells in the small build, so it is laid out as its parts, each
alone at the small build's parameters. The processor and its network hold
only the wiring between their parts (one tie cell each in the flow's
synthesis), so neither has a run. The three elementary check node shapes
are laid out in place of the 66 nodes, and the flow's synthesis step gives
these cell counts for the other parts:

============================  ======  =====================================================
Unit                          Cells   Part
============================  ======  =====================================================
``bal_cnp_start_line``        118     start delay line, 58 stages (the network's has 49)
``bal_cnp_entry``             5,091   weighting, certain-zero substitution, parity, keys
``bal_cnp_presort``           7,941   pre-sort with its rank counters
``bal_cnp_switch_to_sorted``  7,413   input switch
``bal_cnp_append``            1,224   sorted streams with their four invalid positions
``bal_cnp_delay_46``          658     deepest of the network's 86 delay lines
``bal_cnp_compact``           447     compaction of one stream, 24 in a processor
``bal_cnp_context``           10,249  context FIFO of five checks and the inverse table
``bal_cnp_switch_to_input``   11,166  output switch
``bal_cnp_divide``            2,814   division and output registers
``bal_cnp_phase_nm``          30      phase counter over NM, two in a processor
``bal_cnp_phase_slot``        29      phase counter over T, two in a processor
============================  ======  =====================================================

The switches are combinational and have no clock port, so only their port
to port paths are timed, against the port clock. Every delay line is a
shift register of one flip-flop per stage and bit, so the deepest of the
network's 51 shapes (14 bits, 46 stages) stands for all of them, and the
processor's start line for the network's shorter one. ``bal_core`` of the
small build, with its 96 VNP lanes and four check node processors,
synthesizes to about 4.6 million cells.

``bal_dma`` synthesizes to about 96,000 cells with three clients, and its
read and write engines gave 54,367 and 39,772 cells in the flow's
synthesis. ``bal_dma_1`` sets ``CLIENTS`` to 1, the smallest value, at
which the arbiter keeps a one-bit index, and the flow's synthesis gives
36,524 cells and 12 register file macros. Every per-client part of the DMA
is in it once at full size.

The recovery sequencer holds its 32 waiting entries, a deadline queue, the
buffer banks with their release engine, the entry selection and the
re-read request and response stages as modules of their own, so
``bal_recovery`` itself is wiring (one buffer cell in the flow's
synthesis). Each part is laid out alone: one entry
(``bal_recovery_entry``, 1,647 cells), the deadline queue
(``bal_recovery_timeout``, 18,335 cells, most of them its 64-deep FIFO),
the release engine at 8 of its 32 entries (``bal_recovery_release_8``,
27,372 cells, against 81,781 at 32), and the entry selection
(``bal_recovery_select``, 2,407 cells), the request stage
(``bal_recovery_request``, 3,522 cells) and the response stage
(``bal_recovery_response``, 429 cells) at 32 entries. The sequencer's
``ENTRIES`` parameter sizes all of them, and the whole sequencer gave
43,971 cells even at 4 entries. The selection holds the wake-up register
that gates the entry offer and the response port's ready, so it has a
clock of its own like every other laid-out unit.

The code table holds 16 slots of about 700 bits in flops and gave about
73,500 cells in ``make synth``. ``bal_code_table_8`` lays it out with
``SLOTS = 8`` and its two readers (36,356 cells).

The configurations of ``bal_dma`` (three clients), ``bal_job_table`` (64
entries) and ``bal_encoder`` are kept, so you can name them in
``PNR_UNITS``, but they are left out of the default list because each is
past 40,000 cells.

Running and reporting
~~~~~~~~~~~~~~~~~~~~~

After each unit is routed, ``syn/pnr_report.tcl`` loads the final database
with its extracted parasitics and records cells (without fill, decap and
tap cells), macros, area, utilization of the core area, the worst and total
negative slack for setup and hold at each corner, the number of signal nets
without wires, and the router's final violation count. The flow itself runs
under ``/usr/bin/time``, which gives its wall time and the peak memory of
its largest step. ``make pnr`` ends with a table of these figures and fails
when a unit's flow fails, a figure is missing, any slack is negative, a net
is unrouted or the router reports a violation.

``syn/pnr_run.py`` runs several flows at once. Each configuration declares
the peak memory of its flow (``BAL_PEAK_GB``), and a unit starts only while
the declared peaks of the running units leave room within
``PNR_MEMORY_GB`` (18 GB by default), largest first, so the small units
fill in at the end. Each flow runs with ``PNR_CORES`` threads (2 by
default). The runner prints the total wall time and the peak resident
memory of the flows together, sampled every 10 seconds. The detailed
router takes most of a flow's memory, 7 to 16 GB in the larger units, so
on a machine of 23 GB only a few large flows run at once. You can lay out
part of the table by naming its runs, for example ``make pnr
PNR_UNITS="bal_vnp bal_ecn_1x1"``.

Layout under the split hold budget
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The port delays are taken from the port clock, whose source latency is
fixed at 135 ps (Constraints). The split hold budget works as intended
only where a unit's own clock tree is about that long, and most trees are
not:

* The trees of the smallest units are two or three buffers deep, so their
  registered outputs change about 40 ps before the neighbours' hold edge
  and need hold buffers.
* The trees of the largest units are five to seven buffers deep, 164 to
  309 ps at BC and 248 to 420 ps at WC, so every flop that takes an input
  directly needs up to 200 ps of delay at WC.
* The clock pins of RAM macros sit behind a deeper tree than the port
  clock assumes, so their write data and address pins need delay, most of
  all where the unit's inputs drive them directly.

The hold repair inserts these buffers in the clock tree step and after
global routing. They took some units to more than twice their synthesized
cells.

Routing and hold
~~~~~~~~~~~~~~~~

``syn/common.mk`` sets the hold repair for every unit:

* The margin is 40 ps (``HOLD_SLACK_MARGIN``). The repair works from the
  parasitics estimated after placement and after global routing, and the
  wires extracted after detailed routing come out faster, by about 25 ps
  on some paths.
* The buffer limit is the instance count (``BAL_MAX_BUFFER_PERCENT =
  100``), which ``syn/repair_limit.tcl`` passes to the repair before the
  clock tree and global route steps. Many units need more buffers than the
  default limit of 20 % of the instances (RSZ-0060) before hold is met, up
  to 61 % in the largest repair that met hold.

A few units take settings of their own, each set in its configuration:

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Unit
     - Setting
     - Reason
   * - ``bal_iter_ctrl``, ``bal_dma_1``, ``bal_slot_read``
     - ``CTS_ARGS`` with ``BUFx12f`` tree buffers and sink clusters of up
       to 40 sinks within 80 um (``BAL_SHALLOW_TREE_CTS_ARGS``)
     - The tree is shorter (``bal_iter_ctrl`` 164 to 213 ps at BC instead
       of 196 to 235 ps), so fewer inputs need hold delay.
   * - ``bal_cnp_delay_46``
     - a clock root chain of one ``HB4xp67`` cell, hold margin 10 ps
     - The tree is three buffers deep, so each registered output would
       need about 70 ps of hold buffers.
   * - ``bal_cnp_start_line``
     - a clock root chain of two ``HB4xp67`` cells, hold margin 20 ps
     - The tree is one or two buffers deep, so each registered output
       would need about 90 ps of hold buffers.
   * - ``bal_cnp_append``
     - hold margin 20 ps, no chain
     - Nearly every flop drives an output, and its inputs go nearly
       straight to flops, which a chain would leave short of hold.
   * - ``bal_slot_decide``, ``bal_loader_gather``
     - one site of cell padding in global and detailed placement, at 20 %
       and 30 % utilization and a density of 0.35 and 0.40
     - Without it, most violations of the detailed router are end-of-line
       keep-outs on M2 between the pins of neighbouring cells.
   * - ``bal_cnp_switch_to_sorted``
     - one site of cell padding, 15 % utilization and a density of 0.30
     - The crossbar's wires are spread over a larger die for the detailed
       router.
   * - ``bal_iter_ctrl``
     - 24 % utilization and a density of 0.40
     - The cells are spread for the detailed router.
   * - ``bal_loader_fetch``, ``bal_slot_read``, ``bal_recovery_request``,
       ``bal_recovery_select``
     - 15, 18, 18 and 25 % utilization
     - At 30 % the die edge has too few pin positions for the ports
       (PPL-0024), for example 1,768 for the 2,366 pins of
       ``bal_loader_fetch``.
   * - ``bal_cnp_phase_nm``, ``bal_cnp_phase_slot``, ``bal_cnp_start_line``
     - 3, 3 and 15 % utilization
     - Even these few cells get a core two power stripe pitches (5.4 um)
       wide.

A clock root chain (``BAL_CLOCK_ROOT_CELLS``, built by
``syn/clock_root.tcl`` after clock tree synthesis) is a chain of hold
buffer cells between the unit's clock pin and its own tree. It stands for
the share of the top tree that taps such a shallow unit, so that its
leaves see the clock about as late as the port budget assumes. The lower
margins of the three check node parts keep the repair within its buffer
limit, because their flop-to-flop and flop-to-port wires add a few
picoseconds at most after routing. There are no timing exceptions.

Layout results
~~~~~~~~~~~~~~

The table gives every run of the Layout table that routed clean under the
current constraints (2,777 ps, 3.898 fF on every output): every net
routed, no router violation and no negative setup or hold slack at WC and
BC, so the total negative slack is zero at both corners. Slack is the worst
slack after detailed routing with the extracted parasitics. Cells leave out
fill, decap and tap cells and include the hold buffers, and utilization is
the cell area over the core area. The wall time is that of the unit's
whole flow from synthesis, and the peak memory is that of its largest step.
The runs were made by ``make pnr BUILD=small PNR_UNITS=...`` commands on
six cores of an eight-core machine (``taskset -c 2-7``), with several flows
side by side while tests ran on the machine, so a wall time can be several
times that of the unit alone.

The RTL column gives the commit whose RTL a run used. From 28bd7d6 to
5b6a538 the synthesized RTL changed only in ``bal_job_table``,
``bal_job_record``, ``bal_cpl_writer``, ``bal_regs``,
``bal_encoder_control`` and ``bal_ring_fetch``, and the runs of those
units are on their changed RTL.
This revision changes the RTL of the job table, the recovery sequencer's
waiting entry and its deadline queue. ``bal_job_table_8``,
``bal_recovery_entry`` and ``bal_recovery_timeout`` were not run again on
this revision's RTL, so they have no clean layout of this revision. Every
other run of the table is on the RTL of this revision.

===============================  ======  ========  ======  ==========  =========  ==========  =========  ======  =======  =============================================
Unit                             Cells   Area um2  Util %  Setup WC    Hold WC    Setup BC    Hold BC    Wall s  Peak GB  RTL
===============================  ======  ========  ======  ==========  =========  ==========  =========  ======  =======  =============================================
bal_addr_gen                     23,764   3,193.1    33.4   +794.4 ps   +91.6 ps  +1362.3 ps    +7.7 ps   3,043     7.88  5b6a538
bal_chd_mem/bal_ram_1r1w          9,288   1,270.2    33.6   +927.1 ps   +81.7 ps  +1382.0 ps   +17.0 ps   1,776     8.58  5b6a538
bal_cnp_append                    3,352     363.7    53.8  +1347.3 ps   +56.4 ps  +1595.8 ps   +13.3 ps     785     1.61  28bd7d6
bal_cnp_compact                     578      70.7    35.2   +559.9 ps   +54.6 ps   +854.3 ps   +32.1 ps     706     1.16  28bd7d6
bal_cnp_context                  11,266   1,405.1    32.8   +834.9 ps   +61.7 ps  +1432.1 ps   +18.2 ps   8,456     4.01  28bd7d6
bal_cnp_delay_46                    831     259.3    33.3  +1669.6 ps   +41.2 ps  +1797.9 ps    +4.2 ps   5,770     1.32  28bd7d6
bal_cnp_divide                    5,319     582.1    44.7  +1209.5 ps   +51.5 ps  +1497.4 ps   +22.9 ps   1,020     1.98  28bd7d6
bal_cnp_entry                    10,255   1,220.3    44.8   +855.6 ps   +77.7 ps   +984.9 ps   +18.2 ps   6,986     3.17  28bd7d6
bal_cnp_phase_nm                     96       8.9     6.7   +778.2 ps   +68.8 ps   +949.7 ps   +38.6 ps     403     1.08  28bd7d6
bal_cnp_phase_slot                   93       8.6     6.6   +775.9 ps   +69.4 ps   +949.5 ps   +33.4 ps     365     1.04  28bd7d6
bal_cnp_presort                   8,959   1,137.8    33.0  +1171.9 ps   +62.7 ps  +1501.7 ps   +18.7 ps   2,848     3.47  28bd7d6
bal_cnp_start_line                  327      40.3    23.6   +883.8 ps   +44.9 ps   +996.8 ps   +17.1 ps   5,573     1.12  28bd7d6
bal_cnp_switch_to_input          10,624   1,060.5    28.7   +430.2 ps  +154.6 ps   +784.3 ps   +60.3 ps  10,383     2.20  28bd7d6
bal_cpl_writer                    7,564     859.2    37.0   +742.8 ps   +64.5 ps   +940.4 ps   +15.7 ps   1,986     2.68  0dbacf9
bal_dec_mem/bal_ram_1r1w          2,575     337.1    34.1  +1345.6 ps   +63.8 ps  +1589.0 ps   +26.1 ps     326     1.69  5b6a538
bal_ecn_1x1                       5,780     737.5    31.9    +42.5 ps   +65.7 ps   +970.6 ps   +26.5 ps   1,160     2.58  5b6a538
bal_ecn_1x2                       6,793     849.4    31.8    +40.0 ps   +54.2 ps   +984.0 ps   +23.3 ps   1,289     3.06  5b6a538
bal_ecn_2x2                       7,672     943.8    31.3    +33.0 ps   +61.7 ps   +961.4 ps   +18.8 ps   5,782     3.24  28bd7d6
bal_encoder_chain                23,738   3,131.9    35.4  +1390.3 ps   +87.8 ps  +1650.3 ps   +10.3 ps   3,079     7.93  5b6a538
bal_encoder_control              13,017   1,511.6    47.8   +616.6 ps   +62.6 ps   +871.9 ps   +13.9 ps   3,649     3.86  0dbacf9
bal_encoder_output               29,039   4,200.0    36.1   +496.2 ps   +98.8 ps   +819.6 ps   +31.2 ps   5,499     9.52  5b6a538
bal_encoder_setup                 8,446     961.6    35.3   +650.0 ps   +65.4 ps  +1289.2 ps   +25.5 ps   3,263     3.19  28bd7d6
bal_encoder_unpack               11,631   1,331.5    40.4   +622.3 ps   +58.2 ps   +870.9 ps   +19.6 ps   1,746     3.99  5b6a538
bal_job_dispatch                  9,966   1,740.5    38.1   +547.4 ps   +53.6 ps   +842.1 ps   +16.6 ps  10,057     3.71  28bd7d6
bal_job_table_8                  33,919   4,169.4    37.3   +162.4 ps   +98.8 ps   +668.0 ps   +19.3 ps   4,099     9.92  90ef65c, not run again on this revision's RTL
bal_job_usage                     3,995     498.0    33.6   +740.6 ps   +60.6 ps   +930.5 ps   +19.4 ps   1,489     1.97  28bd7d6
bal_loader_fetch                  7,317     735.3    23.2   +747.1 ps   +51.7 ps   +939.6 ps   +16.1 ps     781     4.52  5b6a538
bal_output                       15,102   1,872.7    34.7   +962.1 ps   +74.6 ps  +1421.9 ps   +14.0 ps   7,557     4.86  28bd7d6
bal_recovery_entry                3,254     340.2    46.3   +450.8 ps   +48.2 ps   +809.8 ps   +27.0 ps   3,701     1.69  28bd7d6, not run again on this revision's RTL
bal_recovery_request              5,432     458.0    26.1   +697.9 ps   +74.4 ps   +912.3 ps   +26.1 ps   2,023     2.28  28bd7d6
bal_recovery_response             1,390     130.3    67.1   +706.4 ps   +46.9 ps   +911.6 ps   +33.9 ps     266     1.22  5b6a538
bal_recovery_select               3,449     292.3    34.2   +289.2 ps  +101.1 ps   +726.9 ps   +37.4 ps   1,016     1.27  28bd7d6
bal_recovery_timeout             19,517   2,688.4    32.2   +429.2 ps   +84.9 ps   +950.1 ps   +10.5 ps   2,646     6.92  5b6a538, not run again on this revision's RTL
bal_regs                         30,447   3,578.4    35.8   +170.5 ps   +81.9 ps   +680.2 ps    +8.9 ps   4,981     9.24  5b6a538
bal_ring_fetch                   16,311   2,052.7    36.0   +718.5 ps   +73.7 ps   +915.2 ps    +8.9 ps   1,936     5.47  5b6a538
bal_slot_decide                  18,059   2,033.0    23.7   +237.3 ps   +68.1 ps   +685.0 ps   +18.4 ps   4,239     8.77  5b6a538
bal_slot_write/bal_ram_1r1w      18,423   2,538.6    33.5   +862.4 ps   +92.0 ps  +1335.1 ps    +7.3 ps   2,434     6.36  5b6a538
bal_stats                        22,455   2,758.0    36.4   +904.7 ps   +90.2 ps  +1368.6 ps   +18.8 ps   3,059     6.82  5b6a538
bal_vnp                           8,113   1,079.9    30.7   +435.3 ps   +58.4 ps  +1183.6 ps   +19.3 ps   1,637     3.67  5b6a538
===============================  ======  ========  ======  ==========  =========  ==========  =========  ======  =======  =============================================

These runs of the Layout table have no clean run under the current
constraints. Each line gives the furthest step of the unit's best run and
its worst figure, and says when that run was made under the earlier
constraints (a 2,780 ps period and no output load).

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Run
     - Furthest step
     - Worst figure
   * - ``bal_cnp_switch_to_sorted``
     - detailed routing, stopped after 13 passes
     - 1,149 violations, at 30 % utilization, not run in its present
       configuration
   * - ``bal_loader_gather``
     - detailed routing, stopped after 58 minutes
     - 17,369 violations at 14.5 GB, earlier constraints, not run with
       cell padding
   * - ``bal_loader_sweep/bal_llr_gen``
     - routed, laid out alone as ``bal_llr_gen``
     - hold at BC -2.9 ps (total -51.6 ps) with a 20 ps margin, earlier
       constraints
   * - ``bal_loader_sweep``
     - floorplan, with placeholder abstracts of its blocks
     - none
   * - ``bal_loader_control``
     - clock tree, stopped at the buffer limit after 8,966 buffers
     - the count RAM's macro write data 45.6 ps short of hold, earlier
       constraints
   * - ``bal_iter_ctrl``
     - detailed routing, stopped after its first pass
     - 9,430 violations at 15.6 GB, earlier constraints
   * - ``bal_slot_read``
     - clock tree, stopped at the buffer limit after 6,169 buffers
     - hold -232 ps, earlier constraints
   * - ``bal_slot_write``
     - synthesis, with placeholder abstracts of its blocks
     - none
   * - ``bal_slot_align/bal_ram_1r1w``
     - routed clean under the earlier constraints (8a28227)
     - hold at BC +6.5 ps, not run under the current constraints
   * - ``bal_slot_align``
     - clock tree, then detailed placement failed (DPL-0036)
     - 2,917 endpoints up to 1,327 ps short of hold, earlier constraints
   * - ``bal_dec_mem``
     - synthesis, with placeholder abstracts of its blocks
     - none
   * - ``bal_chd_mem``
     - detailed routing, stopped at 20 % of its first pass
     - 12.5 GB, earlier constraints
   * - ``bal_c2v_mem``
     - floorplan
     - 144 macros placed in a die 376 um square
   * - ``bal_intr_mem``
     - clock tree, stopped at the default buffer limit after 13,303
       buffers
     - macro write data and address pins 549 ps short of hold, earlier
       constraints
   * - ``bal_dma_1``
     - clock tree, hold met with 17,994 buffers, stopped before detailed
       routing
     - no global routing overflow, earlier constraints
   * - ``bal_encoder_accum/bal_encoder_accum_row``
     - detailed routing, laid out alone as ``bal_encoder_accum_row`` and
       stopped
     - none, earlier constraints
   * - ``bal_encoder_accum``
     - not run
     - none
   * - ``bal_recovery_release_8``
     - not run
     - none
   * - ``bal_code_table_8``
     - not run
     - none
   * - ``bal_slot_ring_4``
     - not run
     - none

Gate-level checks
-----------------

``make gls BUILD=small`` checks the synthesized netlist of every unit in
``GLS_UNITS`` (by default every run of ``PNR_UNITS``). The netlist is the
flow's own synthesis result (``1_2_yosys.v``), from which the layout
starts, and ``make gls`` runs the flow's synthesis step first, which reuses
an earlier result in the same build folder. Two checks follow, a reset
check of every unit and the unit benches of ``GLS_BENCHES`` on the
netlists. The target fails if a unit has no netlist or no list of control
outputs, or if a bench prints no result line, and it ends with a list of
the units and benches that passed and failed.

A parent of a hierarchical run is reset with its blocks' netlists in place
of the blocks. Its synthesis needs the blocks' abstracts (Hierarchical
runs), so ``make gls`` fails such a parent unless ``make pnr`` has written
them in the same ``OUT``, rather than lay the blocks out itself. A unit
whose outputs are all data has ``none`` as its list: the RAM shapes, the
four memories of the core, the pre-sorter (whose ranks the processor reads
by its own phase) and the compaction. Such a unit is only synthesized, and
``make gls`` lists it apart from the units that passed.

The reset check runs in Icarus with the platform's cell models (the
``*RVT*.v`` files and ``empty.v`` of ``platforms/asap7/verilog/stdcell``)
and the simulation models of the RAM macros in ``rtl/macros``.
``dv/gls/bal_gls_reset.py`` writes a bench from the netlist's ports that
holds ``rst_n`` low for four clock cycles and every other input low, as the
units beside it are in reset too, and every flop starts at X. At every
falling clock edge from the second reset cycle to 16 cycles after the
release, each control output of ``dv/gls/control_outputs.txt`` must be
known, or the check fails. The bench then names the other outputs that are
still unknown.

======================  ==========================================================
Unit                    Control outputs checked
======================  ==========================================================
bal_cpl_writer          ``cpl_job_table_ready``, ``cpl_regs_tail``, ``cpl_regs_stalled``,
                        ``cpl_regs_holding``, ``cpl_regs_error``,
                        ``cpl_regs_commit_valid``, ``cpl_dma_wr_req_valid``,
                        ``cpl_dma_wr_valid``
bal_ecn_*               ``out_certain_zero``, ``out_couple.valid`` (bit 12)
bal_vnp                 ``out_start``
bal_ring_fetch          ``fetch_regs_sq_head``, ``fetch_regs_sq_stopped``,
                        ``fetch_regs_sq_busy``, ``fetch_regs_error``,
                        ``fetch_dma_rd_req_valid``, ``dma_fetch_rd_ready``,
                        ``fetch_job_table_desc_valid``
bal_job_table_8         ``job_table_fetch_desc_ready``, ``job_table_fetch_free``,
                        ``job_table_regs_abort_ready``, ``job_table_regs_jobs``, ``job_table_slot_busy``,
                        ``scheduler_core_job_valid``, ``scheduler_core_abort_valid``,
                        ``core_scheduler_result_ready``, ``scheduler_enc_job_valid``,
                        ``scheduler_enc_abort_valid``, ``enc_scheduler_result_ready``,
                        ``job_table_cpl_valid``, ``job_table_regs_llr_busy``,
                        ``job_table_regs_recover_busy``, ``job_table_recovery_take_valid``,
                        ``job_table_recovery_start_valid``, ``job_table_recovery_ready_ready``,
                        ``job_table_recovery_src_valid``, ``job_table_recovery_next_valid``, ``job_table_recovery_end``,
                        ``job_table_recovery_fail_ready``
bal_regs                the AXI-Lite ready and valid outputs, ``irq``,
                        ``regs_ctrl_enable``, ``regs_ctrl_halt``,
                        ``regs_fetch_sq_tail``, ``regs_fetch_sq_reset``,
                        ``regs_fetch_sq_restart``, ``regs_cpl_head``,
                        ``regs_cpl_reset``, ``regs_cpl_retry``,
                        ``regs_job_table_abort_valid``, ``regs_job_table_hold``,
                        ``regs_code_wr_valid``, ``regs_recovery_epoch_write``,
                        ``regs_stats_clear``, ``regs_stats_rd_valid``
bal_encoder_*           ``out_valid`` (setup), ``beat_ready``, ``frame_done``,
                        ``group_valid`` (unpack), ``active``, ``info_done``,
                        ``out_valid`` (output), ``release_valid``,
                        ``parity_ready`` (chain)
bal_output              ``ctrl_out_ready``, ``out_ctrl_done_valid``,
                        ``out_dec_rd_valid``, ``out_channel_hd_rd_valid``,
                        ``core_dma_wr_req_valid``, ``core_dma_wr_valid``
bal_loader_fetch        ``fetch_done``, ``fetch_error``, ``core_dma_rd_req_valid``,
                        ``dma_core_rd_ready``, ``count_rd_enable``,
                        ``count_wr_enable``
bal_loader_gather       ``gather_done``, ``count_rd_enable``, ``group_wr_enable``
bal_llr_gen             ``out_valid`` (the sweep's block)
bal_loader_sweep        ``sweep_done``, ``group_rd_enable``, ``load_intrinsic_wr_valid``,
                        ``load_intrinsic_wr_bank_en``, ``load_channel_hd_wr_valid``
bal_iter_ctrl           ``scheduler_core_job_ready``, ``core_scheduler_result_valid``,
                        ``core_code_rd_valid``, ``ctrl_load_valid``,
                        ``ctrl_load_abort``, ``load_ctrl_done_ready``,
                        ``ctrl_out_valid``, ``out_ctrl_done_ready``,
                        ``ctrl_addr_req_valid``, ``core_stats_busy``,
                        ``core_stats_iter_valid``
bal_addr_gen            ``addr_slot_valid``
bal_slot_read           ``read_busy``, ``engine_intrinsic_rd_valid``,
                        ``engine_intrinsic_rd_bank_en``, ``engine_c2v_rd_bank_en``,
                        ``read_vnp_start``
bal_slot_decide         ``engine_dec_rd_bank_en``, ``engine_dec_wr_bank_en``,
                        ``decide_ctrl_valid``
bal_slot_write          ``engine_c2v_wr_bank_en``, ``write_ctrl_done``,
                        ``write_ctrl_release``, ``write_ctrl_parity_valid``
bal_slot_align          ``align_cnp_start``
bal_job_dispatch        ``dispatch_job_table_idle``, ``dispatch_job_table_launch_dec``,
                        ``dispatch_job_table_launch_enc``, ``scheduler_core_job_valid``,
                        ``scheduler_enc_job_valid``
bal_job_usage           ``job_table_slot_busy``, ``job_table_regs_llr_busy``,
                        ``job_table_regs_recover_busy``
bal_stats               ``stats_regs_rd_valid``
bal_dma_1               ``idle``, ``rd_req_ready``, ``rd_valid``, ``wr_req_ready``,
                        ``wr_ready``, ``wr_done``, and the AXI valid and ready
                        outputs
bal_recovery_entry      ``available``, ``issue_due``, ``ready``, ``failed``,
                        ``ended``, ``held``, ``outstanding``
bal_recovery_timeout    ``fire``
bal_recovery_release    ``rr_release_valid`` (at 8 entries)
bal_recovery_select     ``awake``, ``recovery_job_table_entry_available``,
                        ``recovery_job_table_ready_valid``,
                        ``recovery_job_table_fail_valid``, ``recovery_job_table_failed``,
                        ``end_valid``, ``timeout_live``, ``timeout_suppress`` and
                        every per-entry event (``entry_take`` to ``entry_release``,
                        ``failing_entries``)
bal_recovery_request    ``rr_req_valid``, ``req_load``, ``req_fire``
bal_recovery_response   ``rr_rsp_ready``, ``rsp_valid_q``, ``rsp_take``, ``rsp_stale``,
                        ``rsp_zombie``, ``response_store``, ``response_stale``
bal_code_table          ``code_regs_wr_refused``, ``code_slot_valid`` (at 8 slots)
bal_encoder_accum_row   ``placed_s3``
======================  ==========================================================

A qualifier that is read only together with a handshake valid is not
checked. ``cpl_dma_wr_last`` qualifies a write beat and stays unknown until
the first batch, because it is computed from the batch size register, which
has no reset. ``fetch_job_table_desc_invalid`` qualifies a descriptor and is
computed from the descriptor buffer, which has no reset either. Both
were in the first list and were taken out after the first runs showed them
unknown, so the bench names them among the unknown outputs. The elementary
check node has no handshake of its own, so the valid bit of its output
couple is checked.

The unit benches then run on the netlists in Verilator
(``dv/gls/bal_gls_bench.sh``). Each bench is built from the RTL with the
netlists in place of the RTL of their units, and runs from random initial
state with seed 1. The units below are covered, and the other runs of the
layout table have no bench that takes their netlists.

==================  =======  =========================================
Unit                Bench    Other netlists in the bench
==================  =======  =========================================
bal_vnp             vnp      none
bal_ecn_1x1         cnp      ``bal_ecn_1x2``, ``bal_ecn_2x2``
bal_ecn_1x2         cnp      ``bal_ecn_1x1``, ``bal_ecn_2x2``
bal_ecn_2x2         cnp      ``bal_ecn_1x1``, ``bal_ecn_1x2``
bal_regs            host     ``bal_ring_fetch``, ``bal_cpl_writer``
bal_ring_fetch      host     ``bal_regs``, ``bal_cpl_writer``
bal_cpl_writer      host     ``bal_regs``, ``bal_ring_fetch``
bal_encoder_setup   encoder  the other three parts of the encoder
bal_encoder_unpack  encoder  the other three parts of the encoder
bal_encoder_output  encoder  the other three parts of the encoder
bal_encoder_chain   encoder  the other three parts of the encoder
bal_output          core     ``bal_loader_fetch``
bal_loader_fetch    core     ``bal_output``
bal_job_table_8     none
==================  =======  =========================================

The check node processor bench takes all 66 of its elementary check nodes
from the three node netlists. The host bench holds the job table at its 64
entries, and its tests fill them, so the 8-entry layout configuration has
no bench. The encoder's four parts have no parameters, so their netlists
are exactly the modules that ``bal_encoder`` instantiates. The encoder
bench leaves out ``bal_encoder_chk``, because the checker probes nets
inside the output stage and the chain that the netlists no longer have, and
the bench's own checks against the model remain. The core bench runs all of
its tests (``+test=all``) with the netlists of the output writer and the
loader's fetch, whose layout configurations take ``BUILD`` and ``WORDS`` as
the core sets them. A small shell in ``dv/gls`` stands in for ``bal_vnp``
and for ``bal_ecn``, because the benches read ``LATENCY`` from the lane and
the processor picks a node by its bubble shape.

For these runs Yosys first flattens each netlist over the functions of the
cells' Liberty files, with the RAM macros left as instances of their models
in ``rtl/macros``. The Liberty file list and the Yosys commands are in
``dv/gls/bal_gls_flatten.sh``, which the subsystem test on netlists uses
too. The platform's Verilog cell models are not used in
Verilator, because Verilator 5.052 schedules the sequential UDP of the flop
with asynchronous set and reset (``DFFASRHQNx1_ASAP7_75t_R``, UDP
``altos_dff_sr_0``) wrongly. When the set or reset input is a signal rather
than a constant, the UDP is evaluated like combinational logic, so a second
such flop samples the first flop's new value at the same clock edge. Every
flop with an asynchronous reset in these netlists is of this cell. In
``bal_vnp``, ``emit_valid_q`` takes ``merge_active_q``, so the output valid
dropped one cycle early and the last couple (couple 11 at n_m = 12) was
wrong in every message. Icarus runs the same UDP correctly. You can see the
fault in two ways:

* ``dv/gls/bal_udp_order.sh`` builds two of these flops in a chain (the
  first flop's output through an inverter into the second, set and reset
  driven inactive by the bench) over the platform's sequential cell file
  in both simulators, toggles the first flop's input every cycle and counts
  the cycles in which the second flop does not show the first flop's value
  from one cycle earlier. It passes only if both simulators ran and Icarus
  counts none, and it prints Verilator's count as a finding.
* ``GLS_CELL_MODELS=platform dv/gls/bal_gls_bench.sh vnp small <results>
  <folder>`` builds the variable node bench over the platform's cell models
  instead of the Liberty functions.

=======================================  ============  ==============================
Run                                      Icarus        Verilator 5.052
=======================================  ============  ==============================
``bal_udp_order.sh``, 996 cycles         0 mismatches  996 mismatches
``vnp`` bench, platform models           not run       4,467 of 4,467 messages failed
``vnp`` bench, ``DFFASRHQNx1`` replaced  not run       4,467 passed, 0 failed
``vnp`` bench, Liberty functions         not run       4,467 passed, 0 failed
=======================================  ============  ==============================

Every ``vnp`` bench failure was on couple 11. The third row replaced only
``DFFASRHQNx1_ASAP7_75t_R`` by a behavioral flop of the same function, in a
copy of the sequential cell file outside the repository. The ``vnp`` bench
calls the C model over DPI and was not run in Icarus. With set and reset
tied to constants the chain runs correctly in Verilator too, so the bench
drives them from signals as a netlist does. The Verilator issue
"t_udp_sequential is flaky" reports a mis-scheduled sequential UDP flop in
Verilator's own regression test, which may have the same cause. The reset
check keeps the platform's models, because it runs in Icarus.

The check node processor bench compiles each of the three node netlists
once as a Verilator hierarchical block (``dv/gls/bal_gls.vlt`` and
``--hierarchical``). Built flat, the 66 gate-level nodes had taken 6.5 GB
and 10 minutes without finishing. The hierarchical build peaks at about
1.1 GB.

Gate-level results
~~~~~~~~~~~~~~~~~~

On commit 53d19b4 ``make gls BUILD=small`` passed as one command with
``FLOW_HOME`` and ``OUT`` set, niced, on a machine shared with a layout run
and other jobs. From an empty build folder it synthesized the 14 units with
the flow and passed every reset check and all five benches in 21 min 32 s
of wall time, with at most 1.5 GB in one process (``/usr/bin/time -v``).

=======  ===========================================================================  =======
Bench    Result (seed 1)                                                              Time
=======  ===========================================================================  =======
vnp      4,467 messages passed, 0 failed                                              0.5 min
cnp      2,003 checks passed, 0 failed, latency 58 cycles, one check every 16 cycles  2 min
host     106,413 checks passed, 0 failed                                              4 min
encoder  643 checks passed, 0 failed                                                  2 min
core     134 checks passed, 0 failed                                                  3.5 min
=======  ===========================================================================  =======

The times are those of the run from an empty folder, each from the bench's
model build to its last line. Synthesis and the reset checks of the 14
units took 7 min 25 s before them. Both runs gave the same counts. The
measured check node processor latency matches its ``LATENCY``, and the
variable node lane reported its ``LATENCY`` of 15 cycles. Every reset check
passed, and the tables below name the outputs that were not checked and
were still unknown 16 cycles after the release.

===============  ======  ==============================================================
Unit             Result  Unchecked outputs still unknown 16 cycles after reset
===============  ======  ==============================================================
bal_cpl_writer   pass    ``cpl_dma_wr_data``, ``cpl_dma_wr_last``, ``cpl_dma_wr_req``,
                         ``cpl_regs_commit_record``
bal_ecn_1x1      pass    none
bal_ecn_1x2      pass    none
bal_ecn_2x2      pass    none
bal_vnp          pass    ``out_couple``, ``out_decision``
bal_ring_fetch   pass    ``fetch_dma_rd_req``, ``fetch_job_table_desc``,
                         ``fetch_job_table_desc_invalid``
bal_job_table_8  pass    ``job_table_cpl_record``, ``job_table_recovery_src_entry``, ``job_table_recovery_start_die``,
                         ``job_table_recovery_start_block``, ``job_table_recovery_start_page``,
                         ``job_table_recovery_take_job``, ``scheduler_core_job``, ``scheduler_enc_job``
bal_regs         pass    ``regs_code_wr_data``, ``regs_code_wr_slot``,
                         ``regs_job_table_abort_tag``, ``regs_stats_rd_sel``,
                         ``s_axil_rdata``, ``s_axil_rresp``
===============  ======  ==============================================================

==================  ======  ===========================================================
Unit                Result  Unchecked outputs still unknown 16 cycles after reset
==================  ======  ===========================================================
bal_encoder_setup   pass    ``out_const``, ``out_geometry``, ``out_row_scale``,
                            ``out_singular``
bal_encoder_unpack  pass    ``group_buffer``, ``group_row_scale``, ``group_word``,
                            ``group_z16``
bal_encoder_chain   pass    ``parity``, ``read_buffer``
bal_encoder_output  pass    ``buffer``, ``out_data``, ``out_last``
bal_loader_fetch    pass    ``count_wr_addr``, ``count_wr_data``
bal_output          pass    ``core_dma_wr_data``, ``core_dma_wr_last``,
                            ``core_dma_wr_req``, ``out_channel_hd_rd_buf``, ``out_ctrl_done``,
                            ``out_dec_rd_buf``
==================  ======  ===========================================================

Judged from the port lists, each output in the last column is a payload
that is sampled only with a valid or start output of its unit.

The runs added to ``PNR_UNITS`` since then have not been through one
``make gls`` command. Their reset checks ran with ``make gls`` on groups
of units (``GLS_UNITS``, no benches), on netlists of this revision. The
parents were synthesized against placeholder abstracts of their blocks
(Hierarchical runs) and reset with the blocks' netlists. Every
check passed: ``bal_iter_ctrl``, ``bal_slot_decide``, ``bal_addr_gen``,
``bal_slot_read``, ``bal_loader_gather``, ``bal_dma_1``, ``bal_llr_gen``
(the sweep's block), ``bal_loader_sweep``, ``bal_slot_write``,
``bal_slot_align``, ``bal_job_dispatch``, ``bal_job_usage`` and
``bal_stats``. The three RAM blocks, the four memories, the pre-sorter and
the compaction were synthesized and have no control output. The reset
checks of ``bal_cpl_writer`` and ``bal_vnp`` and the ``vnp`` bench (4,467
messages passed, 0 failed) also passed again with the shared flattening
script.

Subsystem test on netlists
~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/gls/bal_gls_top.sh BUILD UNIT...`` runs one subsystem test with the
named units' netlists from ``make synth`` in place of their RTL, and the
rest of ``bal_top`` and the testbench as usual. The test is
``smoke_decode_hard`` with seed 7 unless ``TEST`` and ``SEED`` say
otherwise, and its verdict is the test's own, as in ``dv/tb/run.sh``. You
synthesize the units first, for example ``make synth SYNTH_BUILDS=small
SYNTH_ONLY="bal_regs bal_job_table"``, and the script reads the netlists
from ``build/synth`` (``SYNTH``). The units are named as in ``make synth``.
A unit mapped once per shape (``bal_ecn``, ``bal_ram_1r1w``, ``bal_ram_sp``
and ``bal_rotate``) is taken in all of its shapes at once, and the shapes
that a netlist holds come with it, so ``bal_cnp`` brings the three
elementary check node shapes and ``bal_core`` its RAM and rotator shapes.
A shape brought in this way does not replace the RTL module of its unit,
because the host units, the DMA and the encoder hold RAM wrappers and
rotators of other shapes in RTL. Only a unit named on the command line
loses its RTL.

Each netlist is flattened by Yosys over the functions of the cells'
Liberty files, as for the unit benches, with its held units left as
instances, and is compiled once as a Verilator hierarchical block. The
internal names are dropped in that step, because the wire names that
synthesis derives from its cell names made the flattened ``bal_dma``
201 MB, nearly five times its 42 MB netlist. The netlists of the units in
``SPLIT`` are split into their modules (``dv/gls/top/bal_gls_split.py``)
and flattened one module at a time, with the instances of the other
modules kept. The core's netlist is 160 MB in 45 modules, and Yosys ran
out of memory at a 5.5 GB cap while still reading it whole. Split, its
largest module flattened in 0.5 GB and all 45 in 76 s. The held units'
parameter overrides that name local or package parameters are removed
(``dv/gls/top/bal_gls_params.py``), because Verilator refuses them. A
shell made from the RTL module's own header stands in for the unit, so the
parent's parameters and the testbench probe's ``CORE_ID`` still apply, and
it stops the build if a port's width differs from that of the netlist's
top module. Checkers bound to a unit at gate level are left out, because
they read its internal signals, and the script names them.

====================  ========================================================
Variable              Use
====================  ========================================================
``OUT``               build folder (``build/gls_top``)
``FLAT``              flattened netlists, reused while newer than their
                      synthesis result (``$OUT/flat``)
``SYNTH``             synthesis results (``build/synth``)
``TEST``, ``SEED``    test and seed (``smoke_decode_hard``, 7)
``JOBS``              Verilator and compiler jobs (2)
``SPLIT``             units whose netlists are flattened one module at a
                      time (``bal_core``)
``BAL_GLS_CAP_KB``    virtual memory cap for flattening and for the build,
                      retried without it past the cap
``BAL_GLS_LOCK``      lock file taken by a retry past the cap
====================  ========================================================

Results on netlists
^^^^^^^^^^^^^^^^^^^

Each row below is one run of ``dv/gls/bal_gls_top.sh small`` with the
units of the first column, on the small build's netlists of ``make synth``
of this revision, with seed 7, ``JOBS=1`` and
``BAL_GLS_CAP_KB=2000000``, beside the layout runs on a machine with
23 GB. Synthesis is the sum of the units' own synthesis and timing times
in ``make synth``. The build time is that of Verilator with the C++
compile, and the peak is that of its largest process. In every passing run
``smoke_decode_hard`` checked its one completion record with no error.
It took 4,082 cycles, and 4,090 with ``bal_dma`` and ``bal_top`` at gate
level, which was not traced further.

.. list-table::
   :header-rows: 1

   * - Units at gate level
     - Synthesis
     - Build
     - Build peak
     - Run
     - Verdict
   * - ``bal_regs``, ``bal_ring_fetch``, ``bal_cpl_writer``,
       ``bal_job_table`` (64 entries)
     - 154 s
     - 612 s
     - 1,356 MB
     - 1.9 s
     - pass
   * - ``bal_encoder``, ``bal_code_table``
     - 191 s
     - 869 s
     - 1,716 MB
     - 1.9 s
     - pass
   * - ``bal_dma``, ``bal_top`` (with the statistics block and reset
       synchronizer)
     - 98 s
     - 620 s
     - 2,440 MB
     - 2.2 s
     - pass, after the build within the cap ran out of memory compiling
       the ``bal_dma`` block and was repeated without it
   * - ``bal_cnp`` with its three elementary check node shapes,
       ``bal_vnp``, ``bal_llr_gen``
     - 188 s
     - 1,527 s
     - 3,735 MB
     - 7.2 s
     - pass, built with ``JOBS=2`` and without the cap (flattening 163 s)
       when the layout run had freed memory. Within the cap, and beside the layout run,
       the build had run out of memory at 3.7 GB
   * - ``bal_recovery``
     - 323 s
     - 382 s
     - 2,008 MB
     - 2.0 s
     - pass, built with ``JOBS=2`` and without the cap (flattening 51 s
       at 2.4 GB)

The core's own netlist (277,603 cells, with its ten RAM wrapper and
rotator shapes) passed in a run of its own, ``JOBS=1 dv/gls/bal_gls_top.sh
small bal_core``, without a cap, on the netlists of ``make synth
SYNTH_BUILDS=small SYNTH_ONLY=bal_core`` (7 min 52 s, 1.6 GB), beside the
layout run. Its 160 MB netlist in 45 modules flattened one module at a
time in 78 s, at most 499 MB. Verilator converted the bench with the core
block in 13 min 9 s at 4,319 MB, and the C++ of every block compiled in 18
min 58 s at 710 MB, one file at a time. The test ran in 10.9 s, checked its
one record with no error and took 4,082 cycles, as with the RTL.

Two earlier attempts at the core did not finish. Flattening the netlist
whole ran out of memory at a 5.5 GB cap while Yosys was still reading it,
so the script now splits the netlists of the units in ``SPLIT``
(``bal_core`` by default) into their modules first. With Verilator's
``--build``, the first pass kept its 3.7 GB through the blocks' conversion
and compile, and the core block's files compiled together took 3.3 GB, so
that build was stopped twice for lack of memory beside the layout run. The
script therefore converts without ``--build`` and then runs the generated
makefile, which frees the first pass's memory. The rows of the table above
ran with the earlier form of the script, which flattened every netlist
whole and built in one step, and have not been run again with this form.

Every unit's netlist has now run in ``smoke_decode_hard`` at least once,
in the six groups above, and no run failed the test. The whole netlist
(4.9 million cells, 4.3 million of them in the core with the units it
holds) was not built as one bench. Its unique netlists are those of the
six groups, whose largest conversion took 4.3 GB, but the whole build was
not tried for lack of time beside the layout run.

Results
-------

``make synth`` was run as one command, both builds and no ``SYNTH_ONLY``,
on this revision's RTL, and it passed. It took 2 hours 49 minutes of wall
time on an eight-core machine that was heavily loaded by layout flows and
testbench builds at the same time. Its peak memory was not measured. Every
unit of both builds meets 2,777 ps timed alone, and ``bal_cnp``,
``bal_core`` and ``bal_top`` meet it timed with their held units as models
(section Timing across unit boundaries).

Of the host units, two have the smallest margins:

* ``bal_job_table`` has +78.8 ps in the large build, from
  ``regs_job_table_abort_valid`` to a register of ``u_usage``, and
  +166.7 ps in the small build, from the same input to the output
  ``job_table_recovery_src_entry``.
* ``bal_recovery`` (32 entries, the same in both builds) has +469.7 ps from
  ``regs_recovery_epoch`` to the output ``recovery_job_table_failed``.

Both paths of the small build run from an input to an output, so they have
40 % of the period when the unit is timed alone.

Cells, area and flip-flops are the unit's own, without the units that it
holds, and the area includes the RAM macros. The time is the wall time of
the unit's synthesis and timing.

Large build:

====================  =========  =======  ======  ========  ======  =================  ======
Unit                  Instances  Cells    Macros  Area um2  Flops   Worst setup slack  Time s
====================  =========  =======  ======  ========  ======  =================  ======
bal_rotate_16x12x0    48         1,615    0       160.9     0       +811.0 ps          8
bal_rotate_16x1x0     48         140      0       13.8      0       +856.9 ps          5
bal_rotate_16x12x1    48         1,615    0       160.8     0       +811.0 ps          6
bal_ram_sp_192x64     144        1        7       526.8     0       +1,705.9 ps        4
bal_ram_1r1w_192x128  96         1        3       825.6     0       +1,705.9 ps        7
bal_ram_1r1w_96x16    48         8,387    0       1,177.9   1,632   +1,607.3 ps        15
bal_ram_1r1w_96x4     192        1,947    0       315.6     480     +1,695.3 ps        7
bal_ram_1r1w_768x36   2          1        12      2,751.9   0       +1,679.6 ps        5
bal_ram_1r1w_304x96   2          2        5       1,376.0   0       +1,705.9 ps        6
bal_ram_1r1w_192x64   96         1        3       688.0     0       +1,705.9 ps        4
bal_ecn_2x2           448        9,215    0       1,109.7   795     +283.9 ps          30
bal_ecn_1x2           704        7,561    0       931.4     776     +305.2 ps          24
bal_ecn_1x1           960        6,270    0       808.7     771     +462.9 ps          20
bal_vnp               768        11,932   0       1,489.5   1,009   +1,013.3 ps        67
bal_cnp               32         81,073   0       15,248.1  26,381  +1,244.5 ps        167
bal_llr_gen           16         28,798   0       3,537.0   2,369   +1,396.5 ps        108
bal_dma               1          127,287  48      24,503.1  20,870  +1,167.6 ps        166
bal_encoder           1          103,188  4       14,704.2  11,690  +1,045.9 ps        283
bal_regs              1          25,657   0       3,204.8   3,213   +525.7 ps          91
bal_job_table         1          65,445   3       9,169.5   8,515   +78.8 ps           297
bal_recovery          1          169,089  0       22,813.0  27,856  +469.7 ps          278
bal_ring_fetch        1          12,619   0       1,729.6   2,140   +853.6 ps          27
bal_cpl_writer        1          5,701    0       700.4     670     +847.5 ps          17
bal_code_table        1          92,138   0       11,724.2  12,122  +788.0 ps          221
bal_core              2          568,263  0       76,263.6  74,601  +1,167.1 ps        4916
bal_top               1          29,908   0       4,241.1   4,730   +1,736.6 ps        82
====================  =========  =======  ======  ========  ======  =================  ======

Small build:

====================  =========  =======  ======  ========  ======  =================  ======
Unit                  Instances  Cells    Macros  Area um2  Flops   Worst setup slack  Time s
====================  =========  =======  ======  ========  ======  =================  ======
bal_rotate_4x12x0     24         267      0       27.9      0       +910.9 ps          6
bal_rotate_4x1x0      24         22       0       2.2       0       +949.4 ps          5
bal_rotate_4x12x1     24         267      0       27.2      0       +909.1 ps          7
bal_ram_sp_48x192     72         182      6       422.5     2       +1,590.4 ps        5
bal_ram_1r1w_48x384   48         187      3       845.3     2       +1,590.4 ps        6
bal_ram_1r1w_24x64    24         8,104    0       1,142.3   1,560   +1,548.2 ps        29
bal_ram_1r1w_24x16    96         2,123    0       299.4     408     +1,647.8 ps        13
bal_ram_1r1w_768x36   1          1        12      2,751.9   0       +1,679.6 ps        7
bal_ram_1r1w_76x384   1          283      6       1,683.1   2       +1,590.4 ps        6
bal_ram_1r1w_48x64    48         16,142   0       2,277.3   3,120   +1,527.8 ps        46
bal_ecn_2x2           56         8,038    0       963.8     665     +336.2 ps          35
bal_ecn_1x2           88         6,390    0       801.1     646     +465.3 ps          28
bal_ecn_1x1           120        5,371    0       692.0     641     +503.3 ps          22
bal_vnp               96         8,043    0       1,045.1   785     +1,062.1 ps        32
bal_cnp               4          81,237   0       15,292.2  26,555  +1,244.5 ps        193
bal_llr_gen           4          26,968   0       3,310.9   2,148   +1,362.5 ps        105
bal_dma               1          96,587   36      18,618.4  16,085  +1,172.1 ps        208
bal_encoder           1          103,188  4       14,704.2  11,690  +1,045.9 ps        463
bal_regs              1          22,863   0       2,954.7   3,213   +550.4 ps          139
bal_job_table         1          64,032   3       9,066.9   8,512   +166.7 ps          299
bal_recovery          1          169,089  0       22,813.0  27,856  +469.7 ps          278
bal_ring_fetch        1          12,619   0       1,729.6   2,140   +853.6 ps          27
bal_cpl_writer        1          5,701    0       700.4     670     +847.5 ps          17
bal_code_table        1          73,514   0       9,766.0   11,484  +788.0 ps          109
bal_core              1          277,631  0       36,925.3  37,525  +1,252.5 ps        787
bal_top               1          16,086   0       2,284.7   2,555   +1,736.6 ps        50
====================  =========  =======  ======  ========  ======  =================  ======

The totals, and each holding unit with everything below it, as printed by
``make synth``:

=====================  =====  ===========  ======  ============  ==========
Part                   Build  Cells        Macros  Area um2      Flops
=====================  =====  ===========  ======  ============  ==========
check node processor   large  564,525      0       75,535.9      77,713
core                   large  14,882,186   809     2,066,436.9   1,809,665
whole build            large  30,395,404   1,673   4,225,663.7   3,711,136
check node processor   small  495,479      0       67,169.8      69,307
core                   small  4,348,375    594     661,448.7     625,315
whole build            small  4,912,054    637     744,086.6     709,520
=====================  =====  ===========  ======  ============  ==========

Timing across unit boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each unit that holds others, timed with its held units as extracted
models:

===========  =====  ==================  ==================  ==================================
Unit         Build  Worst setup slack   Total negative      Worst path
===========  =====  ==================  ==================  ==================================
bal_cnp      large  +1,127.3 ps         0                   network start register to an
                                                            elementary node's ``in_start``
bal_core     large  +703.0 ps           0                   ``u_write`` ring slot register to
                                                            a ``u_iter_ctrl`` register
bal_top      large  +343.9 ps           0                   ``u_regs``'s
                                                            ``regs_job_table_abort_valid`` to
                                                            ``u_job_table``
bal_cnp      small  +1,172.7 ps         0                   the same
bal_core     small  +1,085.9 ps         0                   a ``u_write`` register through
                                                            the write stage's look-ahead
bal_top      small  +459.4 ps           0                   ``u_regs``'s
                                                            ``regs_job_table_abort_valid`` to
                                                            ``u_job_table``
===========  =====  ==================  ==================  ==================================

The core's read, write and align stages drive the address and enable pins
of many RAM wrappers, and ABC maps each kept submodule on its own, so it
cannot buffer a net whose loads sit in other submodules. The first boundary
run missed by more than a period on such nets, first on the read stage's
word count (one inverter drove 121 bank addresses) and then on the write
and align stages' time counts (25 loads each in the large build). The read
stage now registers each bank's address and enable, fed from one of six
copies of the word counter, and takes one cycle more, which the slot timing
absorbs (see the decoder core chapter, Slot timing). The write and align
stages give each column's delay RAM its own time count and compute its
read address and enable a cycle ahead into flops of their own, so every
address and enable pin of a delay RAM is driven by a flop that reaches no
other RAM wrapper. A slot that starts in the next cycle is left out of the
look-ahead, because it reads no delayed data in that cycle, and
``bal_core_chk`` asserts that neither stage starts a slot while one runs.
No cycle of the slot timing changed. In both mapped cores each of the two
stages has 312 such flops, and the read stage's bank addresses take their
word from six distinct counter copies, which Yosys keeps apart because each
increments its own register.

Check node processor
~~~~~~~~~~~~~~~~~~~~

A check node processor holds 66 elementary check nodes: 14 of two bubble
rows and two columns, 22 of one row and two columns, and 30 of one row and
one column, in both builds. Its own logic is the presorter, the switches,
the delay lines of the forward-backward network, the compaction and the
context store. With its elementary nodes it comes to 495,479 cells, 67,169.8
um2 and 69,307 flip-flops in the small build and 564,525 cells, 75,535.9 um2
and 77,713 flip-flops in the large build. The worst path of every elementary
check node starts at ``in_start`` with its 30 % input budget, and the
processor's own worst path runs from its start pipeline into the compaction
queue (small build) or the context head (large build).

Recovery sequencer
~~~~~~~~~~~~~~~~~~

The timeout queue (``bal_recovery_timeout``) keeps its head in a register
and the other 63 items in a FIFO behind it, and it decides a cycle ahead
whether the next head will have expired. Each waiting entry
(``bal_recovery_entry``) keeps its own registered copy of the head's
generation, read and number, so the timeout match starts at registers and
no head field drives all 32 entries.

Before ABC, ``bal_recovery``'s logic was about 63,000 generic gates
(122,700 AIG nodes, 91 levels), counted on the RTL before the head
register. Most of it is the bookkeeping per entry, generation and read
(3,584 reserved-id bits and the last queue number of every entry and read)
with their multiplexers. No path is structurally deep, and the time goes
into ABC's choice computation, which the flow's script runs six times
(``&dch`` once and ``&synch2`` in each of its five rounds). On a machine
loaded to 26 to 40 the whole script once took longer than the 60-minute
limit, so the unit runs last with the long limit. Its worst path runs from
``regs_recovery_epoch`` to the ``recovery_job_table_failed`` output, an
input-to-output path with 40 % of the period, at +469.7 ps.

Symbol LLR generator and core
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep of the loader holds one single-symbol generator per lane
(``bal_llr_gen`` with ``SYMS = 1``), four in the small build and eight in
the large build, so the lane is mapped once. As one flat module with eight
lanes it had not finished in any run. ``syn/synth.tcl`` flattens the
generator's merge modules (``bal_llr_merge``) into the lane before mapping,
because mapped apart from the join logic that feeds them they made the lane
18 % larger and 332 ps slower.

A core holds 218 two-port RAM wrappers, 72 single-port RAM wrappers and 72
rotators in a few shapes. ABC maps every module that the slang frontend
elaborates, so with all of them in place the small core's first mapping
ran out of memory after 35 minutes. They are held as blackboxes, one per
shape, and each shape is mapped once. The large core's latch check
(``proc_dlatch``) once ran out of its 8 GB cap in ``bal_loader_sweep``,
whose staging slots wrote their lanes at a computed index, and Yosys
expanded every such write over the whole 3,072-bit slot. Each lane is now
enabled by comparing the half with the lane's own, the same logic with a
static index.

Worst paths
~~~~~~~~~~~

Most worst paths are port paths, so they depend on the budgets of the
constraint file. In the job table, each record source's release is decoded
from its own result beside the arbiter, and the grant only selects among
the decoded vectors, which removed an earlier miss of 153 ps. Each core's
waiting entry for ``job_table_recovery_next_entry`` is looked up from its
own result in the same way and selected by the core's grant, so the
arbiter is off that path too. The worst path of each unit in the small
build:

==============  ===============================  =================================  =========
Unit            Start                            End                                Slack
==============  ===============================  =================================  =========
bal_ecn_2x2     ``in_start``                     ``pass_delayed`` registers         +336 ps
bal_ecn_1x2     ``in_start``                     ``queue_q`` registers              +465 ps
bal_ecn_1x1     ``in_start``                     ``pass_delayed`` registers         +503 ps
bal_vnp         ``in_start``                     ``merge_shared_q`` registers       +1,062 ps
bal_cnp         ``in_start``                     entry ``weighted_q`` registers     +1,245 ps
bal_llr_gen     ``list_s8`` registers            ``list_s9`` registers              +1,363 ps
bal_dma         ``halt``                         read plan FIFO                     +1,172 ps
bal_encoder     ``code_enc_rd_data``             setup ``row_log_s1`` registers     +1,046 ps
bal_regs        ``cpl_regs_tail``                ``regs_stats_clear``               +550 ps
bal_job_table   ``regs_job_table_abort_valid``   ``job_table_recovery_src_entry``   +167 ps
bal_recovery    ``regs_recovery_epoch``          ``recovery_job_table_failed``      +470 ps
bal_ring_fetch  ``code_slot_valid``              ``fetch_job_table_desc_invalid``   +854 ps
bal_cpl_writer  ``regs_cpl_size``                ``cpl_job_table_ready``            +848 ps
bal_code_table  ``regs_code_wr_slot``            ``code_regs_wr_refused``           +788 ps
bal_core        ``u_iter_ctrl`` register         ``u_addr_gen`` ``offset_s1``       +1,253 ps
bal_top         ``rr_rsp_valid`` register        ``m_axi_arvalid``                  +1,737 ps
==============  ===============================  =================================  =========

Every RAM wrapper and rotator shape of the core has at least +909 ps in the
small build and +811 ps in the large build. The RAM wrappers were checked in
simulation with their macro models by the DMA, host, encoder and core
testbenches, and by a directed random comparison against a flop array for
the depth-tiled and width-tiled shapes used by the cores, including
same-address collisions and idle cycles.

Simulation speed
----------------

Most of the CI time is the Verilator simulation of the decoder. A perf
profile of the small build's subsystem test ``codeword`` (``dv/tb/run.sh
BUILD=small TEST=codeword``) put 49 % of the run in the check node
processors, 13 % in the variable node columns, 3 % in the symbol LLR
generators, 26 % in the rest of the design and the testbench and 8 % in
the Verilator runtime and the C model. Verilator
reported no unoptimizable (UNOPTFLAT) block. The check node's sequential
functions took 15 % of the run, most of it in the bound checkers, because
Verilator evaluates a property's function every cycle whatever its
antecedent, and the pre-sort checker's strict total order check loops
24 x 24 x 24 times. The changes below keep every assertion, register and
cycle of the design. The effects are from one profile of ``codeword``
before and one after all the changes, in CPU seconds of the part named.

=================================================  ==========================  ======================================
Change                                             Units                       Effect on the simulation
=================================================  ==========================  ======================================
check functions evaluated only in the cycle that   ``bal_cnp_presort_chk``,    the check node's sequential functions
their property reads, one-bit results sampled      ``bal_cnp_switch_chk``,     from 1.15 to 0.55 s
                                                   ``bal_cnp_chk``
inverse coefficients read from a constant table    ``bal_cnp``                 no ``gf_inv`` chain for 24 inputs
computed with ``gf_inv`` at elaboration                                        every cycle
node buffers and delay stages unpacked             ``bal_ecn``,                elementary check nodes from 1.91 to
                                                   ``bal_cnp_delay``           1.24 s
variable node lists unpacked                       ``bal_vnp``                 variable node columns from 1.03 to
                                                                               1.15 s, slower
every stage enabled by its valid bit               ``bal_llr_gen``             symbol LLR generators from 0.25 to
                                                                               0.12 s
=================================================  ==========================  ======================================

The figures below are CPU seconds (user and system) of the bench binaries
before and after the changes, each pair run side by side on the same loaded
machine, so only the ratio within a row carries over to another machine.
The ``codeword`` and ``nominal`` rows are the means of two pairs. The build
rows are the CPU seconds of ``dv/tb/run.sh BUILD=small`` and
``dv/unit/core/run.sh small`` from an empty build folder without the
compiler cache. The core bench after the changes was built by ``make test
BUILD=small TEST=core``, and its row is that command's CPU time less the
CPU time of its 11 simulations.

=========================================================  ========  =======  ======
Run                                                        Before    After    Change
=========================================================  ========  =======  ======
subsystem ``codeword``, small build, seed 1                10.8      8.1      -25 %
subsystem ``decode_soft``, small build, seed 1             59.2      42.1     -29 %
core bench ``nominal``, small build, seed 7                10.5      7.5      -29 %
build of the small subsystem bench (with its first test)   475       468      -1 %
build of the small core bench                              307       301      -2 %
=========================================================  ========  =======  ======

The subsystem bench was meant to lose a third of its simulation time, and
it did not. After the changes the elementary check nodes take 20 % of the
``codeword`` run and the variable node lanes 19 %. Their combinational
logic is evaluated in every cycle, also while no check is in flight. By the
schedule, the ten one-iteration frames of ``codeword`` keep the check nodes
busy for fewer than 6,000 of its 11,926 cycles. Skipping that work needs the
selection logic of ``bal_ecn`` and the list logic of ``bal_vnp`` inside the
blocks of the registers that they load, or gated by the activity flags,
which would add gates to the silicon. That was not done. The unpacked lists
made the variable node lanes slower in the profile above, and that change
was not taken back, for lack of time to test the lane again on both builds.

The elementary check node's part of the change was taken back after
``make synth`` on the changed RTL: with its buffers unpacked and read at a
truncated index, the 2 x 2 and 1 x 2 shapes missed 2.78 ns by 912 ps and
696 ps (small build) on the path from ``in_start`` through the stream read
into the selection, where the earlier RTL had +245 ps. ``bal_ecn`` is the
earlier RTL again, with its output valid flag now reset, so the figures
above overstate the gain of the elementary check nodes, and the profile
was not taken again.

The symbol LLR generator was recoded later to cut its compile time. Each
stage is now a generated network of single 14-bit elements with one
compare-exchange per assignment, where functions had copied the whole
16-entry list for every compare-exchange and were unrolled at every call.
The stages, enables and outputs are those of the earlier code, which the
eqy proof in the formal chapter checks. Built without the compiler cache,
the unit bench (``make test TEST=llr_gen``, eight symbols a cycle) dropped
from 37.5 MB of generated C++ and 113 CPU seconds to 9.6 MB and 64 CPU
seconds in the small build, and from 39.4 MB and 108 CPU seconds to 10.3 MB
and 63 CPU seconds in the large build. In the small core bench the
generator's class is 3.1 MB of C++. In synthesis the small lane went from
27,890 to 26,548 cells (3,425 to 3,272 um2) at +1,390 ps, and the large
lane from 30,745 to 29,081 cells (3,730 to 3,572 um2) at +1,321 ps (``make
synth SYNTH_ONLY=bal_llr_gen``). The mapped lanes have 51 (small) and 110
(large) fewer flip-flops than before, and which registers synthesis now
removes was not traced. The merge networks are continuous assignments now,
which Verilator evaluates in every cycle, so in simulation the stage
enables no longer skip the merge logic of an idle generator. The
generator's share of the simulation time was not measured again.

The benches compile the generated C++ at ``-O1`` (``OPT_FAST``), which is
unchanged. At ``-O2`` the small core bench took about 412 CPU seconds to
build instead of about 301 to 307, and its ``nominal`` test took 8.8 and
7.8 CPU seconds against 7.3 to 7.8 at ``-O1``, so ``-O2`` costs more than
the core bench's 11 tests (112 CPU seconds together) could win back. The
subsystem bench was not built at ``-O2``.

The check node processor and the variable node column are instantiated
through one wrapper per build (``bal_cnp_large`` and ``bal_cnp_small``,
``bal_vnp_column_large`` and ``bal_vnp_column_small``), because Verilator
5.052 does not reuse a parameterized hierarchical block. One wrapper per
unit with a ``BUILD`` parameter, marked as a hierarchical block and
instantiated with ``.BUILD(BUILD)`` in ``bal_core``, was tried in their
place. Verilator converted each wrapper once as a block, under a name with
its parameter set appended (``bal_cnp_block_6`` and ``bal_vnp_column_d`` in
the small build), and compiled its library, but the bench's own model never
called it. The final run converted every check node processor and variable
node lane again in the bench's model, as a flat build does. The small core
bench (``dv/unit/core/run.sh small 7 nominal``, empty build folder, no
compiler cache, two jobs, on the shared machine) then took 469 CPU seconds
and 1.2 GB at its peak, against 168 CPU seconds and 419 MB with the pairs,
and the conversion of its top level took 131 s instead of 10 s. Its
``nominal`` test passed in both forms. A two-module design with one parameterized and one fixed block
behaves the same in Verilator 5.052, and only the fixed block is called
through its library.

The Verilator guide (Verilating, Hierarchical Verilation) lists
parameterized hierarchy blocks as supported, with their parameters
overridden by ``#(.name(value))``. The behaviour above is the one reported
in the Verilator issue "Parametrized hierarchical blocks are broken", which
states that the final run ignores the stubs of parameterized blocks and
compiles those blocks again in the root model. At the large build's
parameters that is the flat conversion that does not fit (verification
chapter), so the pairs and their lint stand-ins stay. A port change must
therefore be made in both wrappers of the unit and in both stand-ins.

What was not run
----------------

* A finished layout of ``bal_slot_decide``, ``bal_addr_gen``,
  ``bal_slot_read``, ``bal_loader_gather``, ``bal_llr_gen`` with one symbol
  a cycle or ``bal_dma`` with one client, each configured under 40,000
  cells.
* A layout of ``bal_code_table``, ``bal_recovery``, ``bal_slot_ring``,
  ``bal_slot_write``, ``bal_slot_align``, ``bal_loader_sweep``'s own logic,
  the encoder's check-sum accumulator and own logic, the check node
  processor's own logic or ``bal_top``'s own logic, whole, at a reduced
  size, in the flow's hierarchical mode or split into submodules.
* ``smoke_decode_hard`` on the whole synthesized netlist of the small
  build, about 4.9 million cells, of which the core holds 4.3 million. The
  units ran at gate level in six groups instead, each unit's netlist at
  least once (Subsystem test on netlists).
