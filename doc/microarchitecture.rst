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
up to seven source addresses). A core raises ready while it has a free load
buffer. It returns one ``job_result_t`` per job on a valid/ready channel,
after the job's last data write has had its response. An abort request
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
