Check node processor
====================

``bal_cnp`` computes the dc check-to-variable messages and the parity of one
check from its dc variable-to-check messages, exactly as the chapter "Check
node" of the algorithm specification defines them. It takes one couple of each
of its 24 inputs per cycle, accepts a new check every T = NM + 4 cycles and
returns the result after a fixed latency that does not depend on the data.
The P CNPs of a core therefore run in lock-step. The ports are those of
``bal_cnp`` in the section "Unit ports" of the microarchitecture chapter.

Structure
---------

A check flows through seven blocks, all in ``rtl/cnp``.

=======================  =======================  =====================================================
Block                    Module                   Function
=======================  =======================  =====================================================
Entry                    ``bal_cnp``              weighting by the edge coefficient, certain-zero
                                                  substitution, parity
Pre-sort                 ``bal_cnp_presort``      rank of every input by (second LLR, input index)
Input switch             ``bal_cnp``              input pi(p) to sorted position p, four invalid
                                                  positions appended
Network                  ``bal_cnp_network``      3 x 22 ``bal_ecn`` and the delay lines that align
                                                  their inputs
Compaction               ``bal_cnp_compact``      first NM valid positions of each V_p, padding
Output switch            ``bal_cnp``              V_p back to input pi(p), division by the coefficient
Context queue            ``bal_fifo``             ranks, inverse coefficients and parity of every
                                                  check in flight
=======================  =======================  =====================================================

``bal_cnp_network`` holds the bubble table and the constant functions that
place every ECN in time. It checks at elaboration that the network latency
assumed by ``bal_cnp`` (27 cycles) matches the table. ``bal_cnp_phase`` is the
position counter used by each block, and ``bal_cnp_delay`` is a plain shift
register.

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
4 + 27                 V_p position 0 enters compaction, all 24 streams aligned
4 + 27 + T - 1         couple 0 read, switched back and divided
LATENCY = 31 + T       ``out_start`` and couple 0 at the outputs
=====================  ==============================================================

The latency therefore depends on the build only through T.

=======  ====  ==  =======
Build    NM    T   LATENCY
=======  ====  ==  =======
large    16    20  51
small    12    16  47
=======  ====  ==  =======

Compaction has to wait for the whole stream. Couple 1 of a result can come
from position T-1 when every position between is invalid, so couple n is
read T-1 cycles after position n arrives. Couple 0 is always position 0 and
is read before the count of valid positions is known.

Elementary check node
---------------------

``bal_ecn`` has parameters ``T``, ``BUBBLE_ROWS`` (a) and ``BUBBLE_COLS``
(b), set from the bubble table of the algorithm chapter. Both input streams
arrive aligned, one position per cycle, and are written into two T-entry
buffers. Each line keeps only the index of its head. Every cycle the ECN reads
all line heads, from the buffer or straight from the input port for the
position arriving in that cycle, adds the two LLRs, picks the smallest sum
with the earlier line winning a tie, and registers the output position.
Selection 0 is always cell (0, 0) and needs no comparison.

Before selection s, a column head lies at most at A[a+s-1] and a row head at
most at B[s], so selection s can run in the cycle in which A[a+s-1] arrives.
An ECN therefore delays its stream by a cycles, 1 for a = 1 and 2 for a = 2.
The bound checker asserts that no line head ever points past the arrived
data.

Duplicates are removed with a 64-bit mask of the valid symbols output in the
current check. The mask is read with the selected symbol and updated with the
symbol of every valid cell. When one input is CZ the choice is forced (row 0
walks B, or rows then column 0 walk A), the zero couple stands in for
position 0 of the CZ stream, and the mask is bypassed, so the other stream
comes out bit for bit.

A line that runs out of cells presents the sum 127, larger than any real
sum, so it is never chosen. Only a column of an a = 2 node can run out, and
with streams whose position 0 has LLR 0 even that happens only after the last
selection, because cell (1, 0) always goes before the first cell of column 0.

The critical path of the node is a loop of one cycle. It runs from a line
index through the buffer read multiplexer and a 7-bit adder to the
comparison of up to four sums, the selection multiplexer and the 64-to-1
read of the mask. Mapped by Yosys and ABC to the ASAP7 RVT slow-corner cells
without wire load, this path takes 1.77 ns in a (2, 2) node and 1.35 ns in a
(1, 1) node, against the 2.78 ns period. It is the path to watch after
placement. In the same flow the worst stage of the pre-sort takes 0.91 ns and
the compaction read 0.46 ns.

Network timing
--------------

With stream times counted from the sorted inputs, F_p leaves the forward
chain at the sum of the bubble rows of the forward nodes 1 to p (F_22 at 25)
and B_p leaves the backward chain at the sum for nodes 22 down to p (B_1 at
27). Each merge node starts when the later of F_(p-1) and B_(p+1) arrives.
The latest output, V_0 = B_1, sets the network latency to 27 cycles in both
builds.

Delay lines
-----------

Because the node buffers hold one check only, both inputs of a node must
arrive in the same cycle. Three kinds of delay lines align them.

==========================================  =======  ============
Delay                                       Stages   Width (bits)
==========================================  =======  ============
U_p to the forward and backward nodes       397      14
F_(p-1) and B_(p+1) to the merge nodes      262      14
V_p to the common output time               171      13
==========================================  =======  ============

One line per U_p serves both of its nodes through a tap. The lines take
11,449 flip-flops per CNP in both builds. They shift on every cycle, so a gap
between checks never disturbs a check in flight. Each line is at most 27
stages deep, so groups of four lines could be packed into a 32 x 64
register-file macro behind a RAM wrapper if flip-flop area has to come down.

Area
----

The node buffers dominate. Each ECN stores 2 x T positions of 13 bits (520
flip-flops at T = 20, 416 at T = 16), plus the 64-bit mask, its line indices
and the output register, about 600 flip-flops in the large build. The 66
nodes take about 41,000 flip-flops per CNP, against 11,449 in delay lines,
about 5,800 in compaction (NM couples, counts and presence masks for 24
streams), about 2,100 at the entry and 1,080 in the context queue (four
entries of 270 bits). The same mapping gives cell areas of 414, 454 and
491 square micrometres for a (1, 1), (1, 2) and (2, 2) node at T = 20,
about 29,000 square micrometres for the 66 nodes of one CNP.

Reset
-----

``rst_n`` clears every start and phase register and the context queue. A
check that is in flight when reset is asserted is lost, and ``out_start``
stays low until a check started after the reset has passed through. It is
also forced low while ``rst_n`` is low, so it cannot pulse before a clock edge
has cleared its register. Data registers are not reset, because a check
always overwrites what it reads.

Assertions
----------

``bal_cnp_chk`` checks that checks start at least T cycles apart, that
``out_start`` follows ``in_start`` by exactly ``LATENCY`` cycles, that every
output with a nonzero coefficient starts at LLR 0, is sorted and has distinct
symbols, that the context queue neither overflows nor runs dry, and that the
ranks form a permutation. ``bal_ecn_chk`` checks every node output stream
(position 0 valid at LLR 0, sorted, valid symbols distinct), the start
spacing, and that no line head points past the arrived data or at an
exhausted line when it is chosen.
