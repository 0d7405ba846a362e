Load and output side of the decoder core
========================================

Each decoder core has its own loader, intrinsic memory, channel hard decision
memory, output writer and variable node lanes. The loader turns a job's reads
into intrinsic messages in the bank layout of the microarchitecture chapter,
the lanes turn intrinsic and check-to-variable messages into
variable-to-check messages while the frame decodes, and the output writer
returns the user data and the correction counts. This chapter tells you how
these units are built and how long they take, so that you can place them in
the core's schedule.

Structure
---------

======================  ====================================================================
Module                  Contents
======================  ====================================================================
``bal_loader``          wiring between the parts below
``bal_loader_control``  command, frame shape, phase control, count and group memories
``bal_loader_fetch``    DMA read requests and the soft-read combiner
``bal_loader_gather``   column assembly and transpose into lane order
``bal_loader_sweep``    table lookup, ``bal_llr_gen``, staging slots, intrinsic writes
``bal_llr_gen``         ``SYMS`` symbol LLR messages a cycle (eight by default)
``bal_llr_merge``       the compare-exchange levels of one generator stage
``bal_intr_mem``        three buffers of 24 single-port banks
``bal_chd_mem``         channel hard symbols, four buffers of 24 banks
``bal_output``          decision readout, correction counts, packing, DMA write
``bal_vnp``             one variable node lane
======================  ====================================================================

The shared payloads of the engine channels (``load_cmd_t``,
``load_done_t``, ``out_cmd_t``, ``out_done_t``) are defined in
``bal_core_pkg``. ``load_cmd_t.hard`` selects the code slot's hard table and a
single read. When it is low, the job's LLR table and read count are used.

Loading a frame
---------------

A load runs in three phases, one frame at a time, because the engine never
has more than one buffer loading.

#. Fetch. All reads of the job are requested at once, each for the
   ceil(6(N-S)/8) bytes of a stored frame. The combiner accepts one 256-bit
   beat a cycle and adds the beat's bits to a 3-bit count per frame bit in the
   count memory (36 words of 256 counts). The first read writes its bits
   without reading the memory.
#. Gather. The count words are read in order through a two-word window.
   Chunks of 16 stored symbols are cut out of the window and placed in one of
   two column buffers, and the other buffer is transposed into lane order, one
   group of P symbols a cycle, into the group memory (one word per group,
   19 bits per lane: six counts and a known-zero flag). Known-zero symbols
   take no stream positions. A parity column whose first stored symbol does
   not start a chunk is shifted by the remainder before its first group.
#. Sweep. Groups are visited row by row across the banks (group g = bank x G
   + row). Each group's counts are mapped through the LLR table to bit LLRs,
   and its channel hard symbols are written to ``bal_chd_mem``. The symbol
   LLR generators take eight symbols a cycle in the large build and four in
   the small build (section Symbol LLR generator). Their output for a group is
   collected in a staging slot, which then writes one intrinsic word a cycle
   (couple n of all P lanes) to its bank. Known-zero symbols get the
   certain-zero message and hard symbol 0.

A bank is always served by the same slot (bank mod 8 in the large build,
bank mod 12 in the small build), and a slot takes a new group only after its
previous group has drained, so no two slots ever write one bank. A group
occupies its slot for P/8 + n_m cycles (18 large) or 1 + n_m cycles (13
small).

A ``ctrl_load_abort`` pulse stops further DMA requests. Beats of requests
already issued are accepted and dropped, and the answer follows the last of
them. An abort during the gather phase skips the sweep, and an abort during
the sweep stops new groups and lets those already started drain. A DMA read
error sets ``error`` in the answer, and the frame is not swept.
``load_ctrl_done`` can carry both ``error`` and ``aborted``.

No target measures the load time on its own. The lone-frame figure of the
subsystem test ``iteration_time`` includes the load of its frame (README,
Measured results). The budget is that a hard load stays below the frame
decode time of about 500 cycles (large) and 1,550 cycles (small). In the
large build the sweep takes about 216 cycles for 96 groups, because eight
slots serve 24 banks. In the small build it is one group a cycle, limited by
the twelve slots.

Writing the output
------------------

The output writer reads every group of the frame from ``bal_dec_mem`` and
``bal_chd_mem`` in group order, one group a cycle, and counts corrected
symbols and 0-to-1 and 1-to-0 bit corrections over all stored symbols. The
groups of a column are shifted into a column buffer so that they land in
symbol order. The user symbols of the column are then packed 16 a cycle,
LSB first, into 256-bit beats for the core's DMA write client. One write
request covers the ceil(6(K-S)/8) user bytes, and no beat is offered before
it is accepted. The answer follows the write's done pulse. A write error
sets ``error`` and the status AXI_ERROR in ``out_done_t.result``. A frame
with no user symbols writes nothing.

No test measures the writer's time on its own. It overlaps the decoding of
the core's other frames, and the subsystem test ``throughput_hard`` includes
it (README, Measured results).

Variable node lane
------------------

``bal_vnp`` has a fixed latency of n_m + 3 cycles from ``in_start`` to
``out_start`` (19 large, 15 small) and accepts a new message every
T = n_m + 4 cycles. It merges while the couples arrive, and its stages are
given in the microarchitecture chapter, section Load and output side. With
``in_no_message`` the intrinsic passes unchanged, so V is exactly I. With
``in_known_zero`` the certain-zero message is sent and the decision is 0.

Symbol LLR generator
--------------------

``bal_llr_gen`` has a fixed latency of 10 cycles and accepts ``SYMS``
symbols every cycle (eight by default). The sweep holds one generator with
``SYMS = 1`` for each lane that it feeds, four in the small build and eight
in the large build, so that synthesis maps a lane once. For each symbol the
list of the 16 smallest (sum, symbol) pairs is built bit by bit: the list of
bits 0 to k-1 is merged with a copy of itself in which bit k is flipped and
its magnitude added, by a bitonic merge, and only the lowest 16 are kept. The merge is exact at full width. Because sums
of 63 and more tie after saturation and must then be ordered by symbol, a
second path marks the saturated symbols in symbol order and picks the
smallest n_m - 7 of them (the empty flip and the six single flips never
saturate). The final message takes the unsaturated part of the merged list
and fills the rest with the picked symbols at LLR 63.

Every stage register is enabled by the valid bit of its stage, so a stage
without a symbol holds its contents and ``out_message`` is meaningful only
while ``out_valid`` is asserted.
