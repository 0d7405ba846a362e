Microarchitecture
=================

The subsystem runs on one clock with one active-low asynchronous reset,
released through ``bal_rst_sync``. ``bal_top`` takes a build parameter
(``bal_pkg::BUILD_LARGE`` or ``bal_pkg::BUILD_SMALL``). Both builds have the
same ports, register map and 16 code slots. Shared types and the GF(64)
functions live in ``bal_pkg``.

.. code-block:: text

   AXI4-Lite --> bal_regs ---------------------------------+--> irq
                   | doorbells       completion records ^   |
                   v                                    |   |
               bal_ring_fetch --> bal_job_table --------+---+--> re-read port
                                    |        |        |
                               bal_encoder  bal_core 0  bal_core 1 (large)
                                    |        |        |
                                    +--------+--------+--> bal_dma --> AXI4

Units
-----

=================  ============  ==================================================
Unit               Directory     Role
=================  ============  ==================================================
bal_regs           rtl/host      AXI4-Lite slave, registers, table loading, interrupt
bal_ring_fetch     rtl/host      doorbells, weighted round-robin, descriptor prefetch
bal_job_table      rtl/host      64 jobs, dispatch, abort, completion queue
bal_cpl_writer     rtl/host      completion records to the completion ring
bal_code_table     rtl/top       16 code slots
bal_dma            rtl/dma       AXI4 master, read and write engines, realignment
bal_encoder        rtl/enc       systematic encoder
bal_core           rtl/core      one decoder core
bal_cnp            rtl/cnp       check node processor
bal_fifo, RAMs     rtl/common    FIFO, RAM wrappers, reset synchronizer
bal_*_chk          rtl/check     bound checker modules
=================  ============  ==================================================

DMA clients
-----------

Every DMA client has its own AXI ID, so its responses come back in order.
Read client 0 is the descriptor fetcher, read client 1 the encoder input and
read clients 2 and 3 the loaders of cores 0 and 1. Write client 0 is the
completion writer, write client 1 the encoder output and write clients 2 and
3 the outputs of cores 0 and 1. The small build has clients 0 to 2 only.

A read client issues a request (``dma_req_t``: byte address and byte count,
at least 1) on a valid/ready channel. The DMA returns the requested bytes as
a stream of 32-byte beats on a valid/ready channel, in request order. Byte b
of beat k is byte 32k + b of the buffer, in bits 8b+7 to 8b. Bytes beyond
the count in the last beat are zero. The last beat of a request carries
``last``, and ``error`` is set on it when any AXI response of the request
was not OKAY (the data of such a request is undefined). The DMA buffers each
client's data internally and issues a burst only when the client's buffer
has room for it, so a client that stalls its stream never blocks another
client.

A write client issues a request the same way and then supplies exactly
ceil(bytes/32) beats on a valid/ready data channel, laid out as for reads,
with ``last`` on the final beat. The DMA realigns the data and generates the
write strobes. When every write response of a request has arrived, the DMA
pulses ``done`` for that client, with ``error`` set when any response was
not OKAY. Done pulses come in request order.

Bursts never cross a 4 KiB boundary and carry at most 16 beats. At most 16
bursts are outstanding in each direction. A write burst's address is issued
only when all of its data is buffered.

Job dispatch
------------

The job table hands a decode job to a core on a valid/ready channel carrying
``core_job_t`` (job index, code slot, read count, LLR table, destination and
up to seven source addresses). For DECODE_HARD the job table fills the LLR
table field with the slot's hard table and sets the read count to 1, so a
core treats both decode modes alike. A core raises ready while it has a free
load buffer. Once raised, ready stays high until the core takes a job,
because only an accepted job takes a load buffer or starts a load. It
returns one ``job_result_t`` per job on a valid/ready channel, after the
job's last data write has had its response. An abort request
(valid with a job index) names a job the core holds. The core drops a loading
or decoding job at its next slot boundary, drains the DMA transfers already
issued for it and returns ABORTED. A job whose output writing has begun runs
to completion. The encoder has the same channels with ``enc_job_t``.

Code and LLR tables
-------------------

``bal_code_table`` holds the 16 slots as ``code_slot_t``. It has one write
port from ``bal_regs`` and one read port per reader (each core, the
encoder), which returns the selected slot one cycle after the request. A
reader copies what it needs when a frame starts, so a later slot write never
affects a frame in flight. ``bal_regs`` holds the 32 LLR tables and offers
the same kind of read port.

Unit ports
----------

The ports below are the contract between units. Types come from
``bal_pkg``. Every valid/ready channel transfers when both are high in the
same cycle, holds its payload stable while valid waits for ready, and never
drops valid before the transfer. No port accepts a transfer while its unit
is in reset.

bal_cnp
~~~~~~~

Parameter ``NM`` (16 or 12). ``T`` is NM + 4.

==================  =========  ===========================  ==========================================
Port                Direction  Type                         Meaning
==================  =========  ===========================  ==========================================
clk, rst_n          in         logic                        clock and reset
in_start            in         logic                        first cycle of a check
in_coef             in         logic [23:0][5:0]            edge coefficients, valid with in_start
in_certain_zero     in         logic [23:0]                 certain-zero inputs, valid with in_start
in_couple           in         couple_t [23:0]              couple n of every input on cycle n of the check
out_start           out        logic                        first cycle of a result
out_couple          out        couple_t [23:0]              couple n of every output on cycle n of the result
out_parity          out        logic [5:0]                  parity of the check, valid with out_start
==================  =========  ===========================  ==========================================

A check presents couples 0 to NM-1 of all 24 inputs on NM consecutive cycles
starting with ``in_start``. Checks start at least T cycles apart, and any
gap is allowed. The couples of CZ inputs are ignored. ``out_start`` follows
``in_start`` after a fixed latency (the localparam ``LATENCY``), whatever
the data, and the result's NM couples follow on consecutive cycles. The
outputs of all 24 positions are defined by the algorithm chapter.

bal_core
~~~~~~~~

Parameters ``BUILD`` (``build_e``) and ``CORE_ID``.

===========================  =========  =============  ==========================================
Port                         Direction  Type           Meaning
===========================  =========  =============  ==========================================
clk, rst_n                   in         logic          clock and reset
scheduler_core_job_valid     in         logic          decode job offered
scheduler_core_job_ready     out        logic          a load buffer is free
scheduler_core_job           in         core_job_t     the job
scheduler_core_abort_valid   in         logic          abort request, one cycle
scheduler_core_abort_job     in         [5:0]          job index to abort
core_scheduler_result_valid  out        logic          job result
core_scheduler_result_ready  in         logic          result taken
core_scheduler_result        out        job_result_t   the result
core_code_rd_valid           out        logic          code slot read request
core_code_rd_slot            out        [3:0]          slot to read
code_core_rd_data            in         code_slot_t    slot contents, one cycle after the request
core_regs_table_sel          out        [4:0]          LLR table to read
regs_core_table              in         llr_table_t    table contents, same cycle
core_dma_rd_req_valid        out        logic          DMA read request
core_dma_rd_req_ready        in         logic
core_dma_rd_req              out        dma_req_t
dma_core_rd_valid            in         logic          DMA read beat
dma_core_rd_ready            out        logic
dma_core_rd_data             in         [255:0]
dma_core_rd_last             in         logic
dma_core_rd_error            in         logic
core_dma_wr_req_valid        out        logic          DMA write request
core_dma_wr_req_ready        in         logic
core_dma_wr_req              out        dma_req_t
core_dma_wr_valid            out        logic          DMA write beat
core_dma_wr_ready            in         logic
core_dma_wr_data             out        [255:0]
core_dma_wr_last             out        logic
dma_core_wr_done             in         logic          all responses of a write request arrived
dma_core_wr_error            in         logic          with done, a response was not OKAY
core_stats_busy              out        logic          the core holds at least one job
core_stats_iter_valid        out        logic          a frame finished decoding
core_stats_iterations        out        [5:0]          its iteration count
===========================  =========  =============  ==========================================

The core's result for a decode job carries OK or UNCORRECTABLE with the
iteration count and correction counts, AXI_ERROR when a DMA request of the
job reported an error, or ABORTED. An abort for a job that the core no longer
holds, or whose output writing has begun, is ignored.

bal_encoder
~~~~~~~~~~~

Parameter ``BUILD``. The ports are those of ``bal_core`` with ``core``
replaced by ``enc`` and ``enc_job_t`` in place of ``core_job_t``, without
the LLR table and statistics ports. An ENCODE job on a singular slot returns
ABORTED with ``invalid`` set.

bal_dma
~~~~~~~

Parameter ``CLIENTS`` (4 large, 3 small), the same count for reads and
writes. Client ports are packed arrays indexed by client number.

=====================  =========  ==========================  ==========================
Port                   Direction  Type                        Meaning
=====================  =========  ==========================  ==========================
clk, rst_n             in         logic                       clock and reset
halt                   in         logic                       issue no new burst
idle                   out        logic                       no AXI transfer outstanding
rd_req_valid           in         [CLIENTS-1:0]
rd_req_ready           out        [CLIENTS-1:0]
rd_req                 in         dma_req_t [CLIENTS-1:0]
rd_valid               out        [CLIENTS-1:0]
rd_ready               in         [CLIENTS-1:0]
rd_data                out        [CLIENTS-1:0][255:0]
rd_last                out        [CLIENTS-1:0]
rd_error               out        [CLIENTS-1:0]
wr_req_valid           in         [CLIENTS-1:0]
wr_req_ready           out        [CLIENTS-1:0]
wr_req                 in         dma_req_t [CLIENTS-1:0]
wr_valid               in         [CLIENTS-1:0]
wr_ready               out        [CLIENTS-1:0]
wr_data                in         [CLIENTS-1:0][255:0]
wr_last                in         [CLIENTS-1:0]
wr_done                out        [CLIENTS-1:0]
wr_error               out        [CLIENTS-1:0]
m_axi_*                                                       the AXI4 master of bal_top
=====================  =========  ==========================  ==========================

While ``halt`` is high the DMA issues no new burst, and bursts already issued
complete. ``idle`` is high when no address is on the bus and no burst is
outstanding, so under ``halt`` it rises once the issued bursts complete.

Decoder core
------------

A core is split into a load and output side (``bal_loader``,
``bal_llr_gen``, ``bal_intr_mem``, ``bal_chd_mem``, ``bal_output``,
``bal_vnp``) and a decode engine (``bal_core``, ``bal_addr_gen``,
``bal_iter_ctrl``, ``bal_c2v_mem``, ``bal_dec_mem``, ``bal_rotate`` and the
slot pipeline). ``bal_core`` instantiates both sides.

Bank layout
~~~~~~~~~~~

Every per-symbol memory of a core (intrinsic, check-to-variable, decision,
channel hard decision) uses one layout. With P lanes, W = Z/P groups per
column and G = 64/P groups per bank (4 large, 16 small), symbol (b, k) is in
group g = b x W + (k mod W) and lane k div W. Group g is placed in bank
g div G at row g mod G. Groups are packed in order, so a column whose W is
not a multiple of G shares a bank with its neighbour. A message word holds
couple n of the P lanes of a group, at word address row x n_m + n within a
frame's area of the bank. A decision word holds the P lanes' 6-bit symbols
at address row.

Load and output side
~~~~~~~~~~~~~~~~~~~~

``bal_core`` sends a load command (``ctrl_load_valid``/``ready``) with the
job (``core_job_t``), the code slot contents (``code_slot_t``), an intrinsic
buffer (0 to 2) and a decision buffer (0 to 3). The loader fetches the
job's reads through the core's DMA read client, forms the bit LLRs with the
LLR table it selects on ``core_regs_table_sel``, writes every group's
intrinsic words into the intrinsic buffer (the certain-zero message for
known-zero symbols) and the channel hard symbols into ``bal_chd_mem`` at the
decision buffer's index. It then answers on ``load_ctrl_done_valid``/
``ready`` with both buffer indices and ``error`` (a DMA read error) or
``aborted``. A ``ctrl_load_abort`` pulse stops the current load at the next
beat. Its issued DMA reads are drained before the done answer.

``bal_intr_mem`` has three buffers of 24 banks. The engine reads it with
``engine_intrinsic_rd_valid``, ``engine_intrinsic_rd_buf``, a per-bank enable
``engine_intrinsic_rd_bank_en`` and a per-bank word address
``engine_intrinsic_rd_addr``. ``intrinsic_engine_rd_data`` (24 banks of P
couples) follows one cycle later. The loader writes only a buffer that the
engine does not read.

An output command (``ctrl_out_valid``/``ready``) carries the job, the code
slot contents, the decision buffer, the status and the iteration count. The
output writer reads the final decisions from ``bal_dec_mem`` through
``out_dec_rd_valid``, ``out_dec_rd_bank`` and ``out_dec_rd_row``
(``dec_out_rd_data`` one cycle later, P symbols), and the channel hard
symbols from ``bal_chd_mem``. It writes the user data through the core's DMA
write client, counts corrections over all stored symbols and answers on
``out_ctrl_done_valid``/``ready`` with the counts and ``error`` after the
write's done pulse. The engine then frees the decision buffer and returns
the job result.

The loader writes the intrinsic banks on ``load_intrinsic_wr_valid``,
``load_intrinsic_wr_buf``, ``load_intrinsic_wr_bank_en``,
``load_intrinsic_wr_addr`` and ``load_intrinsic_wr_data``, and the channel
hard symbols on the ``load_channel_hd_wr_*`` port. Only the output writer
reads ``bal_chd_mem``, on ``out_channel_hd_rd_*``. The output writer names the decision
buffer it reads on ``out_dec_rd_buf``. A load answer can carry both ``error``
and ``aborted``.

``bal_llr_gen`` turns the bit LLRs of eight symbols a cycle into their
intrinsic messages. It takes ``in_valid`` and ``in_bit_llr`` (eight symbols
of six signed 6-bit LLRs, bit i of the symbol first) and returns
``out_valid`` and ``out_message`` (eight messages of n_m couples) after the
fixed latency ``LATENCY``, one set every cycle.

``bal_vnp`` is one variable node lane. It takes the n_m couples of the
intrinsic and of the check-to-variable message on n_m consecutive cycles
starting with ``in_start``, with ``in_no_message``, ``in_known_zero`` and
``in_offset`` valid on ``in_start``. After the fixed latency ``LATENCY``
(n_m + 3, so 19 in the large build and 15 in the small build) it returns
the n_m couples of the variable-to-check message on consecutive cycles
starting with ``out_start``, and ``out_decision`` with ``out_start``.
Messages start at least T cycles apart.

The lane merges while the couples arrive. Each new couple is looked up
among the earlier couples of the other message. A symbol found in both has
its exact sum at once, and the sum is inserted into a sorted list, two a
cycle. A symbol seen in one message only stays in a list of its own. Its sum
is its LLR plus the other message's last LLR and the offset, the same for
the whole list, so the intrinsic-only list is already in final order as it
arrives, and the check-only list only needs equal LLRs ordered by symbol on
insertion. Every intrinsic symbol is either unmatched or has a sum, so the
intrinsic-only list and the sorted sums share one array of n_m entries, the
couples from the bottom and the sums in reverse order from the top. When the last sum is
in, this array and the check-only list are copied into merge registers,
which frees them for the next message. The merge then takes the smallest of
the three list heads each cycle, and the output stage subtracts the first
sum and saturates at 63.

=====================  ================================================
Cycle after in_start   Step
=====================  ================================================
0 to n_m - 1           Lookup, single-list update, sums of matches
1 to n_m               Sums inserted into the sorted list
n_m + 1 to 2 n_m       Merge, one couple a cycle
n_m + 2 to 2 n_m + 1   Normalize and saturate
n_m + 3 to 2 n_m + 2   ``out_couple``, with ``out_start`` in the first
=====================  ================================================

The result matches the specification only when the intrinsic is sorted by
LLR and then by symbol, the check-to-variable message is sorted by LLR, and
neither repeats a symbol. The symbol LLR generator and the check node
produce messages of this kind, and the bound checker asserts these rules on
every message that is merged. With "no message" the lookups are off and the
intrinsic passes unchanged. A known-zero message still runs through the
lists, and the output stage replaces it with the certain-zero message.

Decode engine
~~~~~~~~~~~~~

The engine issues slots, reads the intrinsic and check-to-variable words of
every column, feeds the VNP lanes, rotates lanes into CNP order, runs the P
CNPs, rotates back and writes the check-to-variable words and decisions.
Reads of one bank in one slot are serialized and buffered so that every VNP
lane still sees n_m consecutive cycles. Writes of one bank in one slot are
buffered and written in turn, and a row counts as written back only after
its last delayed write. Iteration control alternates rows of two frames,
issues a row only after its frame's previous row has written back, stops a
frame at convergence or at its limit, and hands it to the output writer.
