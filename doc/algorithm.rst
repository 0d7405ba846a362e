Decoding and encoding algorithm
===============================

This chapter defines what the codec computes. The RTL and the C reference
model must agree with it bit for bit on encoder output, channel LLRs,
decoded data, iteration count and correction counts. Timing never changes a
result, so the model has no notion of cycles.

Build constants
---------------

=====================  ==========  ==========
Constant               Large       Small
=====================  ==========  ==========
Cores                  2           1
CNPs per core (P)      16          4
Message length (n_m)   16          12
Slot length T          20          16
=====================  ==========  ==========

T is always n_m + 4.

Codes
-----

Symbols are elements of GF(64) with primitive polynomial x^6 + x + 1. A
symbol is 6 bits, bit i being the coefficient of alpha^i. Addition is XOR.

Every code has a base matrix of two block rows (r = 0, 1) and dc block
columns (b = 0 to dc-1), lifted by Z. The code has N = dc x Z symbols,
M = 2Z checks and K = (dc-2) x Z information symbols. Z is a multiple of 16
from 16 to 128, dc is from 12 to 24, and N is at most 1,536.

Entry (r, b) has a shift s(r, b) and a nonzero coefficient h(r, b). Check
(r, k) connects to symbol (b, (k + s(r, b)) mod Z) with coefficient h(r, b).
The symbol index is n = b x Z + k. Check (r, k) is satisfied when the
weighted sum of its dc symbols is zero.

Columns 0 to dc-3 carry information, with shifts and coefficients from the
code slot. Columns dc-2 (A) and dc-1 (B) form a closed staircase with fixed
shifts: s(0, A) = s(1, A) = 0, s(1, B) = 0 and s(0, B) = Z-1. Their
coefficients come from the code slot. Numbering checks m = 2k + r and
parity symbols p(2k) = (A, k), p(2k+1) = (B, k), check m involves p(m-1) and
p(m), with p(-1) meaning p(2Z-1). Every symbol has exactly two edges, one in
each row.

Shortening
~~~~~~~~~~

A slot with shortening S treats information symbols K-S to K-1 as known zero.
They are never stored, read or written. The stored symbols are the N-S
symbols n = 0 to K-S-1 followed by n = K to N-1. The stored index m maps to
n = m for m < K-S and n = m + S otherwise.

Packing
~~~~~~~

A frame in memory is the N-S stored symbols in stored order, packed LSB
first. Stored symbol m occupies frame bits 6m to 6m+5, and frame bit j is bit
(j mod 8) of byte (j div 8). A frame takes ceil(6(N-S)/8) bytes. User data is
the first K-S symbols packed the same way, in ceil(6(K-S)/8) bytes. Unused
bits of a last byte are written as zero and ignored on read.

Channel LLRs
------------

A decode job has R reads of the frame (R = 1 for a hard decode). For every
frame bit, the region index is the number of reads in which that bit is 1
(0 to R). An LLR table of eight signed 6-bit entries maps the region index to
the bit LLR. A hard decode uses the table named by the code slot, a soft
decode the one named by the descriptor. A positive LLR favours 0. The
channel hard bit is 1 exactly when the LLR is negative.

For a stored symbol with bit LLRs L0 to L5 and channel hard symbol h, the LLR
of symbol x is the sum of abs(Li) over the bits where x differs from h. The
sum is formed at full width (up to 192) and then saturated at 63. The
intrinsic message is the n_m couples of smallest (LLR, symbol) in ascending
order, so ties go to the smaller symbol. Its first couple is (0, h).

A shortened symbol has the certain-zero message as its intrinsic.

Messages
--------

A message is exactly n_m couples (LLR, symbol), each LLR an unsigned 6-bit
value saturating at 63. The couples are sorted by ascending LLR, the first
LLR is 0 and the symbols are distinct.

The certain-zero message is (0, 0) followed by (63, 1), (63, 2) up to
(63, n_m-1). It is the identity of the check node. It is the intrinsic and
the variable-to-check message of a shortened symbol, and the check node feeds
it to its inputs beyond dc.

"No message" is a flag, never a value. It marks the check-to-variable input
of every read in row 0 of a frame's first iteration.

Variable node
-------------

A variable node update takes the intrinsic I, the check-to-variable message C
from the symbol's other check (or "no message"), the slot's offset and the
symbol's known-zero flag. It produces the variable-to-check message V and the
symbol's hard decision at that read.

* A known-zero symbol sends the certain-zero message and decides 0.
* With "no message", V is I and the decision is the symbol of I's first
  couple.
* Otherwise, every symbol x that appears in I or in C gets the sum
  S(x) = LI(x) + LC(x). LI(x) is x's LLR in I, or, when x is absent from I,
  the LLR of I's last couple plus the offset. LC(x) is formed the same way
  from C. Sums are kept at full width. The symbols are ordered by ascending
  (S(x), x), the first n_m are kept, S of the first is subtracted from all,
  and only then is each LLR saturated at 63. The decision is the symbol of
  V's first couple.

The union always holds at least n_m symbols, so V never needs padding.

Check node
----------

A check node processor (CNP) takes the dc variable-to-check messages of one
check and returns its dc check-to-variable messages and its parity. The
network is built for 24 inputs. Inputs dc to 23 and the inputs of known-zero
symbols are flagged certain-zero (CZ). A CZ input carries the certain-zero
message.

Weighting and parity
~~~~~~~~~~~~~~~~~~~~

Every input symbol is multiplied by its edge coefficient h on entry. LLRs are
unchanged, so the weighted message stays sorted with distinct symbols. The
parity of the check is the XOR of the first symbols of the weighted inputs.
CZ inputs contribute 0. The check is satisfied when the parity is 0.

Pre-sort
~~~~~~~~

The key of input k is the LLR of its second couple, or 64 for a CZ input.
The inputs are ordered by ascending (key, k), so ties between second LLRs go
to the lower input index and CZ inputs come last. The permutation pi maps a
sorted position p to the input index pi(p). The input switch presents input
pi(p) at position p, and the output switch returns the result of position p
to input pi(p).

Streams
~~~~~~~

Inside the check node a message travels as a stream of T positions. Every
position holds a valid flag, an LLR and a symbol, and a stream carries a CZ
flag of its own. LLRs never decrease along the stream, valid positions have
distinct symbols, and position 0 is valid with LLR 0.

A weighted input message becomes a stream whose first n_m positions are its
couples (all valid) and whose last four positions are invalid with LLR 63
and symbol 0. Its CZ flag is the input's.

Elementary check node
~~~~~~~~~~~~~~~~~~~~~

The elementary check node ECN(A, B) with bubble parameters (a, b) combines
two streams into one.

* If A is CZ, the result is B, flag included. Otherwise, if B is CZ, the
  result is A.
* Otherwise the cells (i, j), for i and j from 0 to T-1, have the sum
  A[i].llr + B[j].llr (7 bits, unsaturated), the symbol A[i].sym XOR
  B[j].sym, and are valid when both positions are valid.
* The cells are arranged in a + b lines, each in ascending order of its own
  index: row r (r < a) holds cells (r, j) for j = 0 to T-1, and column c
  (c < b) holds cells (i, c) for i = a to T-1. The line order is row 0 to
  row a-1, then column 0 to column b-1. Cells outside the lines are never
  examined.

The selections follow a cycle schedule counted from the first position of
the inputs. Position m of A and of B is available from cycle m, and a cell
is available when both of its positions are.

* In each cycle c from 0 to T-1, up to two selections are made, one after
  the other. A selection is made only when every line that still has cells
  has an available head cell. It takes the head cell of smallest sum, the
  earlier line winning on equal sums, and removes it from its line. No
  selection is made after cycle T-1.
* A selected cell is kept when it is valid and its symbol differs from the
  symbols of all cells kept before it.
* The output positions take the kept cells in the order they were kept.
  Position k takes the next kept cell not yet placed if that cell was kept
  by the end of cycle k+a, and is then valid, with the cell's sum saturated
  at 63 and its symbol. Otherwise position k is invalid, with the LLR of
  position k-1 and symbol 0, and the cell waits for a later position. Kept
  cells left over after position T-1 are dropped.
* The result is not CZ.

The kept cells come out in selection order, so the output is sorted, and
every cell taken is the smallest one left in the lines. Selections start at
cycle a at the latest, because every line's first cell is then available,
and the first selection is cell (0, 0), so position 0 is valid with LLR 0.
Two selections a cycle let a node pass over duplicates without leaving a
gap, and the invalid positions that remain are rare.

Forward-backward network
~~~~~~~~~~~~~~~~~~~~~~~~

With U_p the stream at sorted position p (p = 0 to 23):

* forward: F_0 = U_0 and F_p = ECN_fwd,p(F_(p-1), U_p) for p = 1 to 22;
* backward: B_23 = U_23 and B_p = ECN_bwd,p(B_(p+1), U_p) for p = 22 down
  to 1;
* merge: V_0 = B_1, V_23 = F_22 and V_p = ECN_mrg,p(F_(p-1), B_(p+1)) for
  p = 1 to 22.

That is 3 x 22 ECNs. Their bubble parameters (a, b) are the same in both
builds:

=======  ===============  ===============  ===============
ECN      (2, 2)           (1, 2)           (1, 1)
=======  ===============  ===============  ===============
fwd, p   p = 1 to 3       p = 4 to 10      p = 11 to 22
bwd, p   p = 1 to 5       p = 6 to 12      p = 13 to 22
mrg, p   p = 1 to 6       p = 7 to 14      p = 15 to 22
=======  ===============  ===============  ===============

Output
~~~~~~

The output message for input pi(p) is formed from V_p. A CZ stream gives the
certain-zero message. Otherwise the stream is cut at its fifth invalid
position (the (T - n_m + 1)-th), and only the positions before the cut
count. Their valid positions are taken in order, the first n_m are kept, and
if fewer than n_m are kept the message is padded with LLR 63 and the
smallest symbols not already present, in ascending order. The cut places
couple k of the result at stream position k + T - n_m or earlier, so the
check node can emit couple k as soon as that position has arrived. Every
symbol is then divided by the input's edge coefficient, also when the
message is the certain-zero message, and a coefficient of 0 (on inputs
beyond dc) divides to symbol 0. Outputs for inputs dc to 23 are discarded.

Decoding schedule
-----------------

The decoder runs an exactly layered schedule. An iteration processes row 0,
then row 1. Processing row r means, for every check of row r:

#. Every symbol v of the check is read. Its variable node update uses the
   intrinsic and the message last written to v by its row 1-r check, or "no
   message" in row 0 of iteration 1.
#. The check node processes the variable-to-check messages and writes its
   check-to-variable messages to its symbols as their row-r messages.

Checks of one row share no symbol, so their order within a row does not
matter. Every read of row r sees every message written by row 1-r before it.

Convergence and iteration count
-------------------------------

Every symbol has a stored decision. The loader stores the channel hard symbol
as the first stored decision (0 for a known-zero symbol). Each read compares
its decision with the stored one and then stores it.

An iteration converges when the parity of every check was zero and no read
changed a stored decision. The decoder stops after the first converged
iteration and reports its number (the first iteration is 1) with status OK.
If iteration L, the slot's iteration limit, does not converge, it stops with
status UNCORRECTABLE and reports L. A frame that is already a codeword
converges in iteration 1.

The decoded frame is the stored decisions. A decode job writes the user data
part to its destination in both cases, except a RECOVER attempt below its
last rung that ends UNCORRECTABLE (interface chapter, section Running a
ladder).

Correction counts
-----------------

The counts compare the final stored decisions with the channel hard symbols
over the N-S stored symbols:

* corrected symbols: the symbols that differ;
* 0-to-1 corrections: bits that are 0 in the channel hard symbol and 1 in
  the decision;
* 1-to-0 corrections: bits that are 1 in the channel hard symbol and 0 in
  the decision.

Encoder
-------

The encoder takes the K-S user symbols u (known-zero symbols are 0) and
returns the N-S stored symbols of the codeword. The information symbols are
copied, and the parity symbols are solved as follows.

#. Check sums: sigma(m) for m = 2k + r is the weighted sum of the check's
   information symbols, the sum over b < dc-2 of h(r, b) u(b, (k + s(r, b))
   mod Z).
#. Chain: with f(2k) = h(0, A), g(2k) = h(0, B), f(2k+1) = h(1, B) and
   g(2k+1) = h(1, A), check m reads f(m) p(m) + g(m) p(m-1) = sigma(m). The
   chain p'(m) = (sigma(m) + g(m) p'(m-1)) / f(m) runs for m = 0 to 2Z-1 from
   p'(-1) = 0.
#. Closure: u(m) is the chain's response to p(-1) = 1 with all sigma zero,
   the product of g(t)/f(t) for t = 0 to m. With rho = h(1, A) h(0, B) /
   (h(0, A) h(1, B)), u(2Z-1) = rho^Z. The closed staircase is solvable
   exactly when rho^Z is not 1. Then lambda = p'(2Z-1) / (1 + rho^Z) and
   p(m) = p'(m) + lambda u(m).

An ENCODE job on a slot whose staircase is singular (rho^Z = 1) writes
nothing and completes ABORTED with the INVALID reason.

Floating-point reference decoder
--------------------------------

The frame error rate target is set against a floating-point EMS decoder in
the C reference library. It runs the same layered schedule, n_m and
iteration limit, and the same stopping rule, on real-valued bit LLRs
(the log-likelihood ratio of each read region under the channel model). Its
LLRs are never quantized or saturated. Its variable node follows the rule
above with a real offset. Its check node is plain forward-backward EMS: each
elementary node keeps the n_m smallest distinct symbols of the full
n_m x n_m sum matrix, with no pre-sort, bubble limit or window.
