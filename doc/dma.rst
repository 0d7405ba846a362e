DMA
===

``bal_dma`` is the only AXI4 master of the subsystem. It moves each client's
buffers between memory and a stream of 32-byte beats, cuts the buffers into
bursts and realigns the data, so a client never sees the byte offset of its
buffer. The read engine and the write engine are independent. Every client
has its own request queue, its own data buffer and its own AXI ID, so a slow
client never holds up another one.

The client numbering, the request format and the stream layout are given in
the microarchitecture chapter (DMA clients), and the ports in its ``bal_dma``
port contract.

Structure
---------

.. code-block:: text

   read request --> split --> AR arbiter --> AR ------------------> AXI AR
   read stream  <-- output FIFO <-- funnel <-- read buffer <-- R <-- AXI R

   write request/data --> funnel --> write buffer --> AW arbiter --> AXI AW
                                          |               |
                                          +--> W reader <-+ order queue --> AXI W
   done/error <-- response count <-- B <------------------------------- AXI B

=====================  ================================================================
Module                 Contents
=====================  ================================================================
bal_dma                both engines, port opening after reset, ``idle``
bal_dma_rd             AR arbiter and register, R register, outstanding count
bal_dma_rd_split       per read client: request queue, decode, burst splitter, credit
bal_dma_rd_align       per read client: read buffer, realigner, output FIFO
bal_dma_wr             AW arbiter and register, W order queue, W reader, B routing
bal_dma_wr_align       per write client: request queue, realigner, write buffer,
                       ready-burst queue, response count
bal_dma_funnel         two-stage byte funnel shifter
bal_dma_arbiter        round-robin arbiter
bal_dma_pkg            internal types
=====================  ================================================================

Bursts and IDs
--------------

A request covers the memory beats from the one that holds its first byte to
the one that holds its last byte. The DMA cuts this range at every 512-byte
boundary, so a burst has at most 16 beats and never crosses a 4 KiB
boundary. Every burst starts at a 32-byte aligned address and uses size 32
bytes, type INCR, cache 0011 and protection 000. For example, a 512-byte
buffer at a 512-byte boundary is one 16-beat burst, while the same buffer one
byte higher spans 17 beats and is sent as a 16-beat and a 1-beat burst.

Read client c uses ARID c and write client c uses AWID c. Because each client
has one ID, its responses come back in issue order, while responses of
different clients can arrive in any order and R beats of different IDs can
interleave beat by beat.

Each arbiter grants at most one burst per cycle, round-robin over the
clients that have a burst ready. At most 16 bursts are outstanding in each
direction, counted from the grant to the last R beat or the B response.

Reads
-----

An accepted read request is decoded and split, and its first burst is
offered to the AR arbiter two cycles later. A burst is offered only when the
client's read buffer has room for all of its beats, counting the beats of
bursts that are already issued. Every R beat therefore has a place to go, so
``m_axi_rready`` is held high once the ports open after reset (section
Reset), and a client that stalls its stream only stops its own bursts. The next request of
a client is split as soon as the last burst of the previous one is granted.

R beats are registered and written into the buffer of the client named by
RID. The realigner takes the beats of each request in order, pairs each one
with the previous beat, shifts the pair by the buffer's byte offset (8-byte
steps in the first stage, single bytes in the second) and zeroes the bytes
beyond the byte count in the last beat. When the buffer has a nonzero offset
and spans as many memory beats as stream beats, the last stream beat comes
from one memory beat, and the realigner spends one extra cycle on it.

Writes
------

A write request is accepted into a two-entry queue. When the realigner
starts it, ``wr_ready`` is raised for each beat that the write buffer has
room for. Each client beat becomes one memory beat, shifted up by the byte
offset, with strobes set for exactly the bytes of the buffer. When the last
client beat spills into one more memory beat, the realigner adds that beat
itself. Bytes of the last client beat past the byte count are never written.
``wr_last`` is not used, because the DMA counts beats from the byte count,
and you must send exactly ceil(bytes/32) beats.

When the last beat of a burst is in the write buffer, the burst is offered to
the AW arbiter. A granted burst goes to the AW register and to a 16-entry
order queue, and the W reader sends its beats from the client's buffer in
that order. W data of a burst can therefore be on the W channel while its
address waits for ``m_axi_awready``, but never before the burst is granted.

B responses are routed by BID. The DMA counts the responses of each request
and pulses ``wr_done`` for the client after the last one. A client can have
up to eight requests waiting for their responses.

Buffering
---------

====================================  ==============  ==============
Per client                            Read            Write
====================================  ==============  ==============
request queue                         2 requests      2 requests
requests past the queue               8               8
data buffer (``bal_ram_1r1w``)        64 x 257 bits   32 x 288 bits
output FIFO or ready-burst queue      6 beats         4 bursts
====================================  ==============  ==============

A read request stays past the queue until its last beat leaves the
realigner, and a write request until its last response. The read buffer word
holds a beat and its response error bit, and the write buffer word holds a
beat and its strobes. The buffer depths are the
parameters ``RD_BUFFER_BEATS`` and ``WR_BUFFER_BEATS`` of ``bal_dma``. Each
must be a power of two of at least 16 beats, so that one full burst fits.

Ordering
--------

Each client sees its read beats in request order and its ``wr_done`` pulses
in request order. Overlapping writes from one client take effect in request
order, because AXI orders writes that share an ID. Between clients the order
is free. The DMA does not compare addresses, so a read by one client and a
write by another to the same bytes can happen in either order. A client that
reads data written by another must wait for the writer's ``wr_done``, which
comes only after every response of the write has arrived.

Errors
------

=====================================  ============================================
Event                                  What the client sees
=====================================  ============================================
R beat with RRESP other than OKAY      ``rd_error`` on the last beat of that request,
                                       whose data is undefined
B response with BRESP other than OKAY  ``wr_error`` with the ``wr_done`` pulse of
                                       that request
=====================================  ============================================

An error affects only the request that it belongs to. The DMA neither
retries nor stops, and the bytes of a failed write burst may or may not
have been written.

Halt and idle
-------------

While ``halt`` is high the arbiters grant no burst. A burst granted before
``halt`` rose completes normally: its address stays on the bus until it is
taken, its data is sent and its responses are collected. Requests are still
accepted and write data is still buffered up to the buffer size, and all of
it proceeds when ``halt`` falls.

``idle`` is high when no address is on the bus and no burst is outstanding.
Under ``halt`` it rises once the bursts issued before ``halt`` have
completed, even if accepted requests still have bursts to issue. Those
requests continue when ``halt`` falls, or are discarded by a reset.

Reset
-----

Reset clears every counter, queue pointer and state flag. Buffer contents
are not cleared, because no entry is read before it is written. During
reset and at the first two rising edges of ``clk`` at which ``rst_n`` is
high, no request, beat or response is accepted: ``rd_req_ready``,
``wr_req_ready``, ``wr_ready``, ``m_axi_rready`` and ``m_axi_bready`` are
low. ``m_axi_rready`` and ``m_axi_bready`` are high from the third such
edge on. In the subsystem the DMA's ``rst_n`` comes from the reset
synchronizer, which releases it two edges after the subsystem's ``rst_n``,
so the interface specification (Reset) counts these edges from the
subsystem's ``rst_n``. A response to a burst issued
before the reset would be taken as a response to a new one, so the reset
must be applied only when no burst is outstanding (see the interface
specification, Reset).

Verification
------------

The unit testbench is run with ``dv/unit/dma/run.sh BUILD_DIR SEED``. It
builds the bench with four and with three clients and runs each one. The
bench holds an AXI slave with a sparse byte memory, random latency, random
ready and valid on every channel, responses out of order across IDs, R beats
of different IDs interleaved and SLVERR on two address ranges per client and
direction. Every client issues random requests (single bytes, short buffers,
512-byte bursts, buffers across 4 KiB, buffers of up to 12,000 bytes and
buffers that touch an error range) at random byte offsets with random stream
backpressure, and directed corners (every offset of a single byte, sizes 31
to 4097 at several offsets, and 65,535 bytes). Every read beat is compared
with the memory model, every error flag with the error ranges, and after
each test the written image with the bench's expected image, which catches
any byte written outside a buffer. Further tests hold requests under
``halt``, pulse ``halt`` under traffic, stop one client's read stream and
write data while the others stream, and reset the DMA four times in the
middle of traffic with requests offered across the reset. The checker
``bal_dma_chk`` is bound in and checks the AXI and client handshakes, burst
shape, the outstanding limit, W data order and ``wlast``, ``halt``, the
first cycle after reset and the meaning of ``idle``. ``bal_dma_rd_chk`` is
bound to ``bal_dma_rd`` and checks that each client's plan stays valid with
a stable payload until the realigner takes it.

The plan assertion was shown to fail on a deliberate test bug. It was
applied to a copy of ``bal_dma_rd_split.sv`` outside ``rtl/``, and the
bench was built against the copy with three clients and seed 7.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Planted fault (new text)
     - Result
   * - ``assign fifo_pop_ready = !span_valid_q || plan_valid;``, so the
       splitter takes the next request while its plan waits for the realigner
     - fails in the directed corners test (log time 103000) on the assertion
       of ``bal_dma_rd_chk`` for client 1, before any other check of the bench
       had failed

The throughput tests stream 4,096-byte buffers at random byte offsets with a
memory latency of 20 to 40 cycles and no backpressure. A rate is the beats on
the AXI channel divided by the cycles from its first beat to its last, and
the test requires at least 0.9 beats per cycle when two or more clients
stream. One beat per cycle is 11.5 GB/s at 360 MHz. The rates below were
measured by ``make test TEST=dma`` (seed 1).

=======================================  ==========  ==========
Streams (4-client build, seed 1)         R channel   W channel
=======================================  ==========  ==========
reads, 4 clients                         1.000
writes, 4 clients                                    1.000
reads and writes together, 4 clients     1.000       1.000
reads, 2 clients                         1.000
writes, 2 clients                                    1.000
reads, 1 client                          1.000
writes, 1 client                                     1.000
=======================================  ==========  ==========

The three-client build gives the same rates. The rates are those of the
channel, so they show that the DMA never starves the bus under these
conditions. With a slower memory the slave sets the rate.
