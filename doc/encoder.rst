Encoder
=======

``bal_encoder`` is the systematic encoder shared by both builds. It reads the
user data of an ENCODE job through DMA read client 1, forms the 2Z check sums,
solves the closed staircase and writes the N-S stored symbols through DMA
write client 1. It computes exactly the function given in the Encoder section
of the algorithm chapter, and its ports are the ``bal_encoder`` contract in
the microarchitecture chapter.

A job passes through four stages, and each stage holds one job:

#. Setup reads the code slot, computes the job's constants and issues the read
   request.
#. Input receives the user data, stores it for the copy and accumulates the
   check sums.
#. Wait holds a job whose input is complete until the output stage is free.
#. Output runs the staircase chain and writes the frame.

Input of one frame therefore overlaps the chain and the output of the frame
before it. The check sums and the stored user data are double-buffered, and
the setup stage issues its read while the previous frame is still arriving,
so the DMA latency is hidden as well.

Structure
---------

=====================  ============================================================
Module                 Contents
=====================  ============================================================
bal_encoder            wiring between the parts below
bal_encoder_control    job stages, abort handling, result queues, DMA requests
bal_encoder_setup      per-job constants from GF(64) log tables, five cycles
bal_encoder_unpack     beat-to-word realignment, column and block counters, lookups
bal_encoder_accum      group data and stage control shared by the two check rows
bal_encoder_accum_row  one check row: weighting, rotation, two check-sum buffers
bal_encoder_chain      look-ahead staircase chain and the parity register
bal_encoder_output     user-data store, frame assembly, output queue
bal_encoder_pkg        encoder types and the GF(64) log and antilog tables
=====================  ============================================================

The user data store is a ``bal_ram_1r1w`` of 128 words of 256 bits, which
holds two frames of up to 64 beats. The check sums (2 x 2Z symbols per buffer)
and the 2Z parity symbols are kept in flops, because every cycle updates or
reads up to a quarter of them at rotated positions. Together they come to
4,608 bits in three separate arrays, none of which is above 4,096 bits.

Setup
-----

When a job is accepted, the encoder registers it and requests its code slot
on the code table read port in the next cycle, so no port of the encoder
control drives the read from the scheduler's job combinationally. It keeps
its own copy of the information columns. From the four
staircase coefficients it computes, through log and antilog tables:

* a = h(0,B)/h(0,A) and b = h(1,A)/h(1,B), the gains of the even and odd chain
  steps
* rho = ab and its powers rho^1 to rho^16
* 1/h(0,A) and 1/h(1,B), which scale the check sums of rows 0 and 1
* rho^Z and the closing gain 1/(1 + rho^Z)
* the frame geometry (user symbols, words, bytes and beats of the input and
  output)

Exponents are kept modulo 63 in one's complement. A negation is then an
inversion and a multiplication by a power of two is a rotation, so every
power of rho, including rho^Z with Z = 16 x (Z/16), takes one addition and
one table lookup.

A slot is treated as singular when rho^Z = 1, when one of the four staircase
coefficients is zero or when the slot is empty. A singular job issues no read
and no write, and it returns ABORTED with ``invalid`` set.

Input and check sums
--------------------

The input stage accepts one beat a cycle. The unpacker joins each beat with
up to 64 bits left over from the previous one and cuts words of 16 symbols
(96 bits), two or three per beat, so that 128 symbols arrive every three
beats. Because Z is a multiple of 16, a word never spans two block columns.
Symbols beyond the K-S user symbols, including the unused bits of the last
byte, are cleared. When the last beat leaves a partial word behind, the
unpacker takes one extra cycle to emit it.

Every word carries its block column b and block j, and for each row the
coefficient h(r,b)/f(r) and the shift s(r,b). Symbol (b, 16j+i) contributes
to check (16j+i-s) mod Z. The accumulator multiplies the 16 symbols by the
scaled coefficient, rotates them by (16j-s) mod 16 and adds the two pieces to
blocks t and t+1 (mod Z/16) of the row, where t is the block of (16j-s)
mod Z. With row scaling applied here, the sums are the sig(m) = sigma(m)/f(m)
that the chain needs.

A frame clears its buffer when it enters the input stage. It may only enter
when that buffer has been released by the closed chain of the frame that used
it before. The user-data store is guarded beat by beat instead, because the
output stage may still be copying the older frame from the same half. A beat
is accepted only after the output has read the beat with the same index.

Look-ahead chain
----------------

The chain is written over pairs of steps. With q(k) = p(2k+1), the closed
staircase reads

.. code-block:: text

   y(k)   = sig(2k+1) + b sig(2k)
   q(k)   = y(k) + rho q(k-1)
   p(2k)  = sig(2k) + a q(k-1)

so every pair is a first-order recurrence with the single constant rho. The
chain handles 16 pairs, 32 chain steps, per cycle in six pipeline stages:

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      read 16 pairs of check sums from the buffer
2      form y(k)
3      prefix sums over spans of 2 and 4 pairs (constants rho, rho^2)
4      prefix sums over spans of 8 and 16 pairs (rho^4, rho^8)
5      add rho^(i+1) times the carry from the previous block, keep q(k0+15)
6      form p(2k) and store the block in the parity register
=====  ==================================================================

Only stage 5 closes a loop, and that loop is one multiplication and one
addition, so several chain steps per cycle cost no more than one in clock
period.

The closing correction is applied by running the chain twice. The first pass
starts from p(-1) = 0 and ends with the open value p'(2Z-1). Because
p(2Z-1) = p'(2Z-1) + lambda rho^Z = lambda, the second pass starts from
p(-1) = lambda = p'(2Z-1)/(1 + rho^Z) and produces the final parity directly.
This equals adding lambda u(m) to every open value, by linearity. The second
pass follows the first without a gap, and the first closed block computes
lambda in stage 5. Both passes together take 2 x Z/16 cycles plus the six
pipeline stages, at most 22 cycles for Z = 128. The check-sum buffer is
released when the second pass has read it.

Output
------

The output stage issues the write request as it starts, so an abort is ignored
from then on. Frame beat w is assembled from the stored user data when
w < I/256, where I = 6(K-S) is the length of the user data in bits. Beat
floor(I/256) joins the user-data tail with the first parity bits, and later
beats carry parity only. The parity bits come from the parity register, which
holds A and then B in stored order, shifted by I mod 256 across a pair of
adjacent 256-bit words. Bits beyond the frame are written as zero. Beats that
need parity wait for the closed chain to finish. For every shape that is long
before the user data has been copied, so the write stream has no gap.

A four-entry queue sits in front of the DMA write channel, and a beat is
issued only when the queue has room for it.

Results
-------

Every job returns exactly one result, which carries its job number. Results
return in job order, except that a job dropped before its output stage can
return ahead of an earlier job that still waits for the DMA's ``done`` pulse.
The job table takes each result by its job number, so the order is free.

=======================================  ==========  =========  =============================
Case                                     Status      invalid    Data moved
=======================================  ==========  =========  =============================
normal                                   OK          0          read, frame written
singular or empty slot                   ABORTED     1          none
abort before the output stage            ABORTED     0          issued reads drained, no write
DMA read error, aborted or not           AXI_ERROR   0          reads drained, no write
DMA write error                          AXI_ERROR   0          frame written
=======================================  ==========  =========  =============================

A job with a write returns its result only after the DMA's ``done`` pulse for
that write. An abort is honoured in the setup, input and wait stages. A job
aborted in setup before its read request issues no read. A job aborted after
it raised its read request keeps accepting and discarding beats until the
request's last beat. The DMA flags a read error with that last beat, and the
job then returns AXI_ERROR whether it was aborted or not, because an abort
must never hide an error response from firmware. An abort that arrives after
a read error or a singular verdict is ignored.

Throughput
----------

The encoder is limited by whichever DMA stream is longer, so the frame period
is the number of output beats when every beat moves in one cycle. The table
gives the unit testbench figures with a DMA that never stalls, over ten
back-to-back frames of each shape (``make test TEST=encoder``).

=====  =====  =====  ===========  ============  ================  =====================
dc     Z      S      input beats  output beats  cycles per frame  input beats per cycle
=====  =====  =====  ===========  ============  ================  =====================
12     128    0      30           36            36.0              0.83
16     96     0      32           36            36.0              0.89
24     64     0      33           36            36.0              0.92
12     128    1,100  5            11            28.0              0.18
=====  =====  =====  ===========  ============  ================  =====================

For the unshortened shapes the write stream moves one beat every cycle, and
the input is accepted as fast as that stream allows. In a heavily shortened
code the two chain passes set the pace instead, because the parity beats wait
for the closed chain and the next frame's chain waits for the parity register
to be read out.

Verification
------------

The unit testbench drives the encoder with a code table, a scheduler, and
DMA client models with random backpressure, latency, read and write errors
and aborts. It compares every written frame, and the guard bytes behind it,
with ``bal_encode()`` of the C reference model, and checks the status of
every result against the rules above. It also resets the encoder in
mid-traffic and checks that no port accepts a transfer in reset or in the
first cycle after it. Run it with

.. code-block:: text

   dv/unit/encoder/run.sh large 1 build/enc_unit

where the arguments are the build, the seed and the build directory. The
bound checkers ``bal_encoder_chk`` (ports and check-sum buffers) and
``bal_encoder_control_chk`` (job stages and result queues) assert the channel
rules, the buffer ownership and the queue credits.
