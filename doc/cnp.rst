Check node processor
====================

``bal_cnp`` computes the dc check-to-variable messages and the parity of one
check from its dc variable-to-check messages, exactly as section Check node
of the algorithm chapter defines them. It takes one couple of each
of its 24 inputs per cycle, accepts a new check every T = NM + 4 cycles and
returns the result after a fixed latency that does not depend on the data.
The P CNPs of a core therefore run in lock-step. The ports are those of
``bal_cnp`` in the section "Unit ports" of the microarchitecture chapter.

Structure
---------

A check flows through these blocks, all in ``rtl/cnp``.

=======================  =======================  =====================================================
Block                    Module                   Function
=======================  =======================  =====================================================
Entry                    ``bal_cnp_entry``        weighting by the edge coefficient, certain-zero
                                                  substitution, parity, pre-sort keys
Pre-sort                 ``bal_cnp_presort``      rank of every input by (second LLR, input index)
Rank count               ``bal_cnp_count``        one per input in ``bal_cnp_presort``, the number
                                                  of inputs ordered ahead of it
Input switch             ``bal_cnp_switch``       input pi(p) to sorted position p
Append                   ``bal_cnp_append``       four invalid positions appended to every sorted
                                                  stream, registered into the network
Network                  ``bal_cnp_network``      3 x 22 ``bal_ecn`` and the delay lines that align
                                                  their inputs
Compaction               ``bal_cnp_compact``      valid positions of each V_p before its cut, padding
Output switch            ``bal_cnp_switch``       V_p back to input pi(p)
Division                 ``bal_cnp_divide``       division by the coefficient, output registers
Context queue            ``bal_cnp_context``      ranks, inverse coefficients and parity of every
                                                  check in flight, in a ``bal_fifo``
=======================  =======================  =====================================================

Both switches are instances of ``bal_cnp_switch``, which takes the rank
vector of the check. With ``TO_SORTED`` set it places input k at position
rank(k) through an AND-OR tree, which is correct only for a permutation.
Otherwise it gives input k the value at position rank(k) through a 24-to-1
multiplexer. The output switch reads the ranks from the context queue, so a
check in the network never sees the ranks of the next one. The inverse
coefficients pushed into the queue are read from a 64-entry constant table,
which ``bal_cnp_context`` computes with ``gf_inv`` at elaboration.

``bal_cnp_network`` holds the bubble table and the constant functions that
place every ECN in time. It checks at elaboration that the network latency
assumed by ``bal_cnp`` (49 cycles) matches the table. ``bal_cnp_phase`` is the
position counter used by each block, and ``bal_cnp_delay`` is a plain shift
register. ``bal_cnp_start_line`` delays ``in_start`` to every stage, once in
``bal_cnp`` (58 stages) and once in the network (49). ``bal_cnp`` and
``bal_cnp_network`` hold nothing but the wiring between these blocks.

A certain-zero (CZ) input is replaced on entry by the certain-zero message
itself, unweighted. Every ECN passes the other stream through unchanged when
one input is CZ, so a CZ stream always carries the certain-zero message and
the compaction produces it without a special case. The CZ flag travels
with each stream and is sampled with position 0.

Pipeline
--------

Cycles are counted from ``in_start`` (cycle 0), on which couple 0 of every
input arrives.

=====================  ==============================================================
Cycle                  Step
=====================  ==============================================================
0                      couple 0 weighted and registered, parity formed
1                      keys (couple 1 LLR, 64 for CZ) compared pairwise
2                      ranks counted by an adder tree, registered
3                      input switch, sorted position 0 registered, context pushed
4                      sorted streams enter the network
4 + 49                 V_p position 0 enters compaction, all 24 streams aligned
4 + 49 + 4             V_p position 4 arrives, couple 0 read, switched back and divided
LATENCY = 58           ``out_start`` and couple 0 at the outputs
=====================  ==============================================================

Couple n is read in the cycle in which position n + 4 arrives, and T - NM is 4
in both builds, so both builds have the same latency.

=======  ====  ==  =======
Build    NM    T   LATENCY
=======  ====  ==  =======
large    16    20  58
small    12    16  58
=======  ====  ==  =======

The figures are measured by ``make test TEST=cnp``, whose unit testbench
checks every result against ``LATENCY``.

Compaction
----------

The algorithm chapter cuts every V_p at its fifth invalid position and keeps
the valid positions before the cut. At most four invalid positions precede
couple n of the result, so couple n lies at position n + 4 or earlier and is
known once that position has arrived. ``bal_cnp_compact`` therefore works as a
four-entry queue per stream. Every valid position before the cut is appended,
and from position 4 on one couple is read per cycle, either the oldest queued
couple or, when the queue is empty, the position arriving in that cycle.
Counting the positions shows that the queue never holds more than four
couples after a read.

The queue can only be empty with no valid position arriving once the cut has
been reached, and from then on every read is padding. A padding couple takes
LLR 63 and the smallest symbol missing from an NM-bit presence mask, and
sets that symbol in the mask. Fewer than NM couples are kept when padding
occurs, so every padding symbol is below NM. The mask
holds every kept symbol by the first padding read, because the couples kept
before the cut were all registered in earlier cycles.

The read path is the queue head, the bypass and an NM-bit find-first-zero in
parallel, then the output switch and the GF(64) divider, registered in
``out_couple``. The mask update is a one-cycle loop through the
find-first-zero and a decoder.

Elementary check node
---------------------

``bal_ecn`` has parameters ``T``, ``BUBBLE_ROWS`` (a) and ``BUBBLE_COLS``
(b), set from the bubble table of the algorithm chapter. Both input streams
arrive aligned, one position per cycle, and are written into two T-entry
buffers. Cycle c of the chapter's selection schedule is the cycle in which
position c arrives, so a line head at position c is read straight from the
input port and older positions from the buffers. Each line keeps only the
index of its head.

Every cycle from a to T-1 the node reads the head cell of every line and the
cell after it, and makes up to two selections:

#. The head sums are compared, and the first smallest head is the first
   pick (earlier line on a tie). A line with no cells left has a key above
   every sum.
#. For every line that could be the first pick, the second pick is found
   among the heads with that line advanced by one. The first pick then
   chooses one of these results, so both comparisons run side by side.
#. The first selection is made only when every line with cells has an
   arrived head. The second also needs the advanced line's next cell to
   have arrived, when that line has one.
#. A selected cell is kept when it is valid and its symbol is not set in
   the 64-bit mask of symbols kept in the current check. The second cell is
   also compared with the first. The mask is then updated and the picked
   lines advance, by two when both picks hit the same line.

Kept cells go into a queue of T/2 entries (10 in the large build, 8 in the
small). Output position k is formed in cycle k + a from the oldest queued
cell, or from the first cell kept in that cycle when the queue is empty, and
is registered. If there is none, the position is invalid with the previous
LLR and symbol 0. No more than T/2 queued cells can still have a position
to go to, so a cell that finds the queue full is dropped.

Note that position k can take a cell selected in cycle k + a, which may use
input position k + a arriving in that same cycle. Because the output is
registered, an ECN delays its stream by a + 1 cycles, one more than a node
that makes one selection per cycle. Along the backward chain of 22 nodes
these extra cycles make up 22 of the 49 cycles of network latency.

When one input is CZ, the other stream enters an a-stage delay line and is
registered as the output, so it comes out bit for bit with the same delay.
The selection logic runs but its result is not used. The result flag, the
pass-through choice and the queue restart in cycle a, so the last positions
of one check can leave while the next check arrives.

The critical path is a loop of one cycle. It runs from a line index through
the buffer read (T to 1, with the port bypass) and a 7-bit adder, through
the comparison of up to four sums, the second-pick multiplexer, the symbol
multiplexer and the 64-to-1 mask read, to the keep decision of the second
cell and the queue and mask updates. In ``make synth`` (slow corner, before
placement) it leaves a worst setup slack of +286 ps in a (2, 2) node,
+307 ps in a (1, 2) node and +465 ps in a (1, 1) node at T = 20, against the
2.78 ns period (implementation chapter, Results). It is the path to watch
after placement.
If it fails there, you can move the mask reads ahead of the picks by reading
the mask with the symbol of every head and next cell, at the cost of more
64-to-1 multiplexers per node.

Network timing
--------------

With stream times counted from the sorted inputs, F_p leaves the forward
chain at the sum of the node delays (a + 1) of the forward nodes 1 to p
(F_22 at 47) and B_p leaves the backward chain at the sum for nodes 22 down
to p (B_1 at 49). Each merge node starts when the later of F_(p-1) and
B_(p+1) arrives.
The latest output, V_0 = B_1, sets the network latency to 49 cycles in both
builds.

Delay lines
-----------

Because the node buffers hold one check only, both inputs of a node must
arrive in the same cycle. Three kinds of delay lines align them.

==========================================  =======  ============
Delay                                       Stages   Width (bits)
==========================================  =======  ============
U_p to the forward and backward nodes       748      14
F_(p-1) and B_(p+1) to the merge nodes      502      14
V_p to the common output time               282      13
==========================================  =======  ============

One line per U_p serves both of its nodes through a tap. The lines take
21,166 flip-flops per CNP in both builds. They shift on every cycle, so a gap
between checks never disturbs a check in flight. Each line is at most 46
stages deep, so groups of four lines could be packed into a 64 x 64
register-file macro behind a RAM wrapper if flip-flop area has to come down.

Area
----

The node buffers dominate. Each ECN stores 2 x T positions of 13 bits (520
flip-flops at T = 20, 416 at T = 16), plus the 64-bit mask, the queue of
T/2 kept cells (130 flip-flops at T = 20), the line indices, the
pass-through delay and the output register, about 780 flip-flops in a
(2, 2) node of the large build. The 66 nodes take about 51,000 flip-flops
per CNP, against 21,166 in delay lines, 1,680 in compaction (1,584 in the
small build, a four-couple queue, two 3-bit counts and an NM-bit presence
mask for each of the 24 streams), about 2,100 at the entry and 1,080 in the
context queue (four entries of 270 bits, five in the small build). Because each
result is read while its stream still arrives, the compaction needs no
NM-couple buffer per stream, which would take about 3,900 more flip-flops per
CNP in the large build. ``make synth`` gives cell areas of 808.7, 931.4
and 1,109.7 square micrometres for a (1, 1), (1, 2) and (2, 2) node at
T = 20, about 60,300 square micrometres for the 66 nodes of one CNP (30, 22
and 14 nodes of each kind), against 15,237 for the CNP's own logic
(implementation chapter, Results).

Reset
-----

``rst_n`` clears every start and phase register, the compaction counts and
masks, and the context queue. A check that is in flight when reset is asserted is lost, and ``out_start``
stays low until a check started after the reset has passed through. Its
register is cleared as soon as ``rst_n`` is asserted, without waiting for a
clock edge. Data registers are not reset, because a check always overwrites
what it reads.

Assertions
----------

``bal_cnp_chk`` checks that checks start at least T cycles apart, that
``out_start`` follows ``in_start`` by exactly ``LATENCY`` cycles, that every
output with a nonzero coefficient starts at LLR 0, is sorted and has distinct
symbols, that the ranks form a permutation, and that the output switch reads
the ranks the input switch used. ``bal_cnp_context_chk`` checks that the
context queue neither overflows nor runs dry. ``bal_cnp_presort_chk`` checks that the order matrix equals the
(key, input index) order one cycle after a check enters and is a strict total
order, that an input whose row of the matrix is contained in another's counts
fewer inputs ahead (in that same cycle, the only one in which the matrix
changes), and that the ranks of every check are a permutation ordered by
(key, input index). The formal chapter proves the same properties.
``bal_cnp_switch_chk`` checks that every input lands at the sorted position
of its rank, and applies an output switch to the input switch result and
checks that every stream returns to its own input. ``bal_cnp_compact_chk``
checks that the compaction queue never overflows and that padding starts only at the cut with
a free symbol left. ``bal_ecn_chk`` checks every node output stream
(position 0 valid at LLR 0, sorted, valid symbols distinct) and the start
spacing. On the selection side it checks that selections happen only in
cycles a to T-1, that each pick is one-hot, that no selection is made while
a line with cells has a head that has not arrived, that no picked cell lies
past the arrived data or beyond the end of its line, and that the line
heads advance by at most two in total per cycle.

The checkers evaluate their check functions only in the cycles that their
properties read, and each property samples a one-bit result. Evaluated every
cycle, the pre-sort and switch checks took more simulation time than the
check node itself.
