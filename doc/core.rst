Decoder core
============

A decoder core decodes two frames at once on one set of check node
processors (CNPs) and variable node lanes (VNPs), and loads a third frame and
writes out a fourth while it does. ``bal_core`` holds the load and output
side (loader, intrinsic and channel decision memories, output writer, VNP
lanes) and the decode engine described here: iteration control
(``bal_iter_ctrl``), the address generator (``bal_addr_gen``), the slot
pipeline (``bal_slot_*``), the check-to-variable memory (``bal_c2v_mem``),
the decision memory (``bal_dec_mem``) and the lane rotators
(``bal_rotate``).

Schedule
--------

The engine works in slots. Slot j of block row r holds the P checks
k = j + iW (CNP i, W = Z/P), and an iteration is row 0's W slots followed by
row 1's. Every slot reads, for each column, group (j + s) mod W and rotates
its P lanes by (j + s) div W into CNP order, where s is the column's shift in
row r. The rotation is undone on the way back.

The two decoding frames alternate rows: frame A row 0, frame B row 0,
frame A row 1, and so on. A row is issued only when every slot of its
frame's previous row has released, so every read sees every message of the
previous row and the result is that of the layered schedule of the algorithm
chapter. When the frame whose turn it is cannot issue, the other frame's row
goes first. When neither can, the engine waits. The slots of one row are
issued back to back.

A slot releases when the write-back of its last phase begins, which is
n_m - 1 cycles before its last write. Reads and writes both walk the n_m
words of a message in order, one word a cycle, and the read of a slot issued
in the release cycle reaches word n two cycles after word n was written. The
next row can therefore overlap the tail of the previous row's write-back
without reading a stale word. The checker ``bal_core_chk`` asserts that no
read meets a write of the same word and that no read reaches a word whose
write by an issued slot is still pending.

Each slot carries its frame's buffers and code context (coefficients, dc,
known-zero lanes, offset) down the pipeline in a ring of eight slot
contexts, so frames of different codes decode side by side without a drain.
Nothing is cleared between frames. Row 0 of a frame's first iteration sends
"no message" to the VNPs, so stale check-to-variable words are never used.

Convergence
~~~~~~~~~~~

Every VNP result carries the symbol's decision. The engine reads the stored
decision in the frame's decision buffer as the result starts, compares the
two and writes the new decision back. Row 0 of the first iteration decides
the channel hard symbol, so it writes without a compare. Every CNP returns
its check's parity with its first output couple.

When row 1 of iteration i has released, the iteration converged if no
parity was nonzero and no decision changed. Every parity has arrived by then,
because a CNP returns it with its first output couple. The frame then
finishes with OK and iteration count i. Otherwise it finishes with UNCORRECTABLE and the
iteration limit when i has reached the limit (a limit of 0 counts as 1), or
starts iteration i + 1. The verdict is taken before the frame's next row
could issue, so no work is ever started speculatively.

Slot timing
-----------

Iteration control sends a slot request to the address generator, which
returns the slot's bank, row, phase and rotation for every column five
cycles later. The slot then runs through these stages:

==================  ============================================================
Stage               Work
==================  ============================================================
Read                n_m words of every active column from the intrinsic and
                    check-to-variable banks, one word per column per cycle
VNP                 ``bal_vnp``, fixed latency n_m + 3
Decide              stored decision read, compare and write, per column
Align               columns read in earlier phases are delayed to the last
Rotate in           lanes into CNP order, certain-zero flags and coefficients
CNP                 ``bal_cnp``, fixed latency
Rotate back         lanes back into memory order
Write-back          n_m words per column, delayed columns after the others
==================  ============================================================

The read stage forms each bank's address in the cycle after the slot
starts, registers it in a flop of that bank's own, reads the bank in the
next cycle and steers the returned word to its column, which registers it
for the VNP. A word therefore reaches its VNP four cycles after the slot
starts. The per-bank address flops keep the fanout of every address net to
the five RAM wrappers of one bank (three intrinsic buffers, two
check-to-variable rows).

Slots start at least T = n_m + 4 cycles apart, which is the CNP and VNP
spacing. A slot releases its frame's next row 6 + L_VNP + L_CNP cycles after
it starts reading, where L_VNP and L_CNP are the ``LATENCY`` values of
``bal_vnp`` and ``bal_cnp``. With the address generator's five cycles, a
slot request is followed by its release R = 11 + L_VNP + L_CNP cycles later.
The other frame's row fills W T cycles, so the nominal code needs no idle
slot when R is at most (W + 1) T. Otherwise a frame's rows start
(W - 1) T + R cycles apart, and that is also the iteration time of two
frames. A lone frame's rows take 2 ((W - 1) T + R) cycles per iteration,
and its iterations measured 2 cycles more (650 small and 298 large for the
nominal code, section Results).

Latency budget
~~~~~~~~~~~~~~

The design figures below are in cycles, for a slot read in one phase. The
engine takes L_VNP and L_CNP from the units' start strobes, so a change of
either ``LATENCY`` needs no change here. A slot read in h phases adds
2 (h - 1) n_m cycles to both totals. The core testbench checks every slot
against these totals (see Results).

======================================  ==============  ==============
Step                                    Large           Small
======================================  ==============  ==============
Address generator                       5               5
Slot start to VNP start                 4               4
VNP (``LATENCY``)                       19              15
Align and rotate                        1               1
CNP (``LATENCY``)                       58              58
CNP output to last write                n_m = 16        n_m = 12
Request to last write                   103             95
CNP output to release                   1               1
Request to release, R                   88              84
No-idle limit (W + 1) T, nominal code   100             272
Cycles per iteration, nominal code      160             512
======================================  ==============  ==============

Bank conflicts
--------------

Groups are packed into banks in column order, so for some shapes (Z = 96
with dc = 16, and every Z that is not a multiple of 64 / P x P) two
neighbouring columns can read the same bank in one slot. The address
generator gives each active column a phase, the number of lower columns that
read the same bank in that slot, which is at most 3. A slot with phases
0 to h-1 reads phase p in cycles p n_m to p n_m + n_m - 1, so each bank
serves one column per cycle and every VNP still sees n_m consecutive words.
The align stage holds the early phases in a 64-word delay RAM per column
until the last phase arrives, so the CNPs see all inputs together. On the way
back the write stage writes phase 0 at once and holds phase p for p n_m
cycles in a second delay RAM per column. A slot counts as written back only
after its last delayed write.

A slot with h phases occupies the slot period given below, so neither the
VNPs, the CNPs nor the write port of a bank can see two slots overlap.

========  ==========================  =======  =======
Phases    Slot period                 Large    Small
========  ==========================  =======  =======
1         T                           20       16
2         max(T + n_m, 3 n_m)         48       36
3         max(T + 2 n_m, 5 n_m)       80       60
4         7 n_m                       112      84
========  ==========================  =======  =======

Only shapes with Z = 16 reach four phases. The nominal code and every shape
whose Z is a multiple of 64 never conflict.

Buffer allocation
-----------------

A core holds at most four jobs. Each job owns one of the four decision
buffers from acceptance until its result is taken, and the buffer index is
the job's entry in iteration control. A decision buffer is therefore never
loaded again while the output writer may still read it.

=======================  ======  ===============================================
Resource                 Count   Held
=======================  ======  ===============================================
Decision buffer          4       from job acceptance to result handshake
Intrinsic buffer         3       from job acceptance to the end of decoding
Decoding frame area      2       from the start of decoding to its end
Slot context             8       from slot request to last write-back
=======================  ======  ===============================================

A job is accepted (``scheduler_core_job_ready``) when a decision buffer and an
intrinsic buffer are free and no other job is loading. The engine then reads
the code slot, sends the load command and waits for the loader's answer. A
loaded job takes a decoding frame area as soon as one is free, and gives its
intrinsic buffer and frame area back when it finishes. It then waits for the
output writer, which decodes one job at a time, and returns its result after
the writer's answer.

Abort
~~~~~

An abort names a job index. A job that is loading gets a
``ctrl_load_abort`` pulse, and its result follows the loader's answer, which
comes once the load's issued reads have drained. It is AXI_ERROR when any of
those reads had an error response, also one after the abort, and ABORTED
otherwise. A loaded job that has not started decoding returns ABORTED at once.
A decoding job issues no further slot, and returns ABORTED once its issued
slots have written back. An abort for a job whose verdict has been taken, or
whose output has begun, is ignored.

Verification
------------

The core testbench (``dv/unit/core``) drives ``bal_core`` through its ports.
It serves the code slot and LLR table ports, models the DMA client with
random latency and backpressure, and compares every result (status,
iteration count, correction counts) and every output byte with
``bal_decode`` of the reference model. Frames are made with ``bal_encode``
and corrupted by the testbench.

.. code-block:: text

   dv/unit/core/run.sh BUILD SEED TEST BUILD_DIR

BUILD is ``large`` or ``small`` and TEST is ``all`` or one of the names
below. The run prints each test as it goes and ends with a line
``N passed, N failed``.

==============  ===============================================================
Test            Frames
==============  ===============================================================
nominal         dc 24, Z 64, random errors
codeword        frames that are already codewords (iteration 1, no corrections)
dc12_z128       dc 12, Z 128, every column over two banks
dc16_z96        dc 16, Z 96, neighbouring columns sharing banks
shortened       S = 150, errors next to the shortened range
parity          one symbol error at every parity position of dc 12, Z 32
mixed           one core alternating dc 12 and dc 24 frames
limit           too many errors for an iteration limit of 3
abort           one job aborted while decoding and one while loading, beside
                jobs checked against the model
abort_waiting   a job aborted while it waits for a frame area behind two
                decoding frames, and two decoding frames aborted while they
                wait for their row turn, beside jobs checked against the model
soft            two to seven reads with a soft LLR table, dc 24, Z 64 and
                dc 12, Z 128
throughput      back-to-back and lone nominal frames, with the figures below
==============  ===============================================================

Every slot's request-to-last-write and start-to-release times are checked
against the latency budget above, using the VNP and CNP latencies measured
from their start strobes, which their own checkers hold to ``LATENCY``. The
throughput test prints its figures as lines beginning ``FIGURE``, each with
the command that measured it. JOBS sets the compile jobs (2 unless given),
and CORE_NO_BUILD=1 reuses a built simulator.

The checkers ``bal_core_chk``, ``bal_iter_ctrl_chk``, ``bal_loader_chk`` and
``bal_output_chk`` are bound into the design. They check that a core keeps
ready high until it takes a job, that a row issues only after its frame's
previous row has released, that one row issues at a
time with its slots in order, that no two jobs share a buffer and none is
freed twice, that every accepted job produces exactly one result, that each
bank serves one column per cycle, that no read meets a write of the same
message word or comes before its pending write, that the address generator
answers every request after the same number of cycles, that the slots of a
row flag exactly S lanes as known zero (every symbol is read once per row),
that the address generator marks every column below dc as used and parks
every column beyond it on bank number 24, which no bank decoder matches,
that the output writer never reads a buffer the engine writes, and the load
and output handshakes.

Results
~~~~~~~

With seed 7, all 12 tests passed 134 of 134 checks on both builds, in one
simulation per build (``dv/unit/core/run.sh BUILD 7 all``). ``make test
TEST=core`` runs the same tests one simulation each, and on this revision
``make test BUILD=large SEED=7`` and ``BUILD=small`` passed all 12 (README,
Runs of this revision). Before
``abort_waiting`` was added, the other 11 tests passed with seeds 1 and 7 on
both builds, with the counts below.

==============  ============  ============  ==================================
Test            Seed 1        Seed 7        Notes
==============  ============  ============  ==================================
nominal         6 of 6        6 of 6
codeword        3 of 3        3 of 3
dc12_z128       4 of 4        4 of 4        every column over two banks
dc16_z96        4 of 4        4 of 4        slots read in two phases
shortened       3 of 3        3 of 3
parity          64 of 64      64 of 64
mixed           8 of 8        8 of 8
limit           3 of 3        3 of 3
abort           4 of 4        4 of 4        both aborted jobs ABORTED, partner
                                            jobs match the model
abort_waiting   not run       12 of 12
soft            8 of 8        8 of 8        two to seven reads
throughput      15 of 15      15 of 15
==============  ============  ============  ==================================

The throughput test measured the figures below with seed 1 (``make test
BUILD=small TEST=core`` and ``BUILD=large``), every slot matching the latency
budget. They were taken after the read stage registered its bank addresses
and before the write and align stages took their own time counts and the
core's abort changes for ``abort_waiting``. The implementation chapter
states that no cycle of the slot timing changed with the first, and the
figures were not taken again.

=====================================  ============  ============  =========
Figure                                 Small         Large         Target
=====================================  ============  ============  =========
Request to last write (budget)         95 (95)       103 (103)
Slot start to release of the next row  79 (79)       83 (83)
Back to back, cycles per iteration     519.8         168.6         560 / 180
Idle slots, back to back               30.8          26.6
Lone frame, cycles per iteration       650.0         298.0
=====================================  ============  ============  =========

The back-to-back window runs from the first slot request to the last
verdict, so it includes the start, when one frame decodes while the second
loads, and the end, when the last frame decodes alone. These account for
most of the idle slots.
