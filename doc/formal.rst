Formal Proofs
=============

SymbiYosys proves two blocks at small sizes: the job table (nothing lost or
duplicated) and the check node pre-sort with its two switches (the ranks are
a permutation in (key, index) order, and the output switch inverts the
pre-sort). You run every proof with ``make formal``, which calls
``dv/formal/run.sh``. It runs the proofs one at a time, prints a line per
proof and a final count, and exits non-zero if any proof fails, errors, times
out (``FORMAL_TIMEOUT``, default 1800 s) or is undecided. Results go to
``build/formal/<proof>/``.

Each proof is a harness module (``bal_<name>_formal``) that instantiates the
RTL and holds the environment assumptions, with one ``.sby`` file per proof.
The harnesses use immediate assertions only, because Yosys takes no
implications or sequences. The bound checker of the job table
(``bal_job_table_chk``) carries the not lost, one terminal status and one
record properties as concurrent SVA over every entry, and runs with them in
Verilator. The record delivered property has no concurrent SVA counterpart
yet. Every check node property below is repeated as concurrent SVA in
``bal_cnp_presort_chk`` and ``bal_cnp_switch_chk``, which the check node unit
testbench binds in both builds.

Job table
---------

The table is built with ``ENTRIES = 4`` and the large build's units (two cores
and the encoder). Descriptors, aborts, dispatch readiness, unit results and
completion writer acceptance are free inputs, constrained as follows:

* a descriptor or abort request holds until it is taken
* a unit returns a result only for a job it has taken and not yet answered,
  and the result holds until it is taken
* reset is applied in the first cycle only.

One accepted job is chosen freely and followed through the table and the
record queue (the watched job). Its position in the queue is counted from the
records ahead of it, so no tag needs to be unique.

==========================================  =======================================
Property                                    Expressed as
==========================================  =======================================
Not lost                                    the watched entry is never free, and is
                                            never allocated again, until its record
                                            is pushed
One terminal status                         the watched job receives one result or
                                            one queued abort, never two
One record                                  no second record is pushed for the
                                            watched entry before it is reused
Record delivered                            the record carries the job's tag into
                                            the queue and is the one handed to the
                                            completion writer at its turn
==========================================  =======================================

The proof is bounded, 10 cycles deep, with smtbmc and yices (31 s on a
lighter load). Ten cycles hold a whole job life (acceptance, dispatch
through the three-stage offer, result, record push and pop) and a queued abort through match, scan and
record emission, so every single-job path and their collisions at low
occupancy are covered. Note that 10 cycles do not fill the table or the record
queue. An unbounded attempt with ``abc pdr`` did not converge within 10
minutes.

Every property was checked against a planted fault, each applied to a copy of
the RTL outside ``rtl/``:

======================  ==========================================================
Property                Planted fault that makes it fail
======================  ==========================================================
Not lost                ``alloc`` picks the lowest live entry instead of the
                        lowest free one (fails at step 2)
One terminal status     a queued-abort hit also takes running entries (step 9)
One record              ``record_due_q`` is set again, not cleared, when the abort
                        record leaves (step 8)
Record delivered        the record queue read pointer never advances (step 7)
======================  ==========================================================

Pre-sort and switches
---------------------

``bal_cnp_presort`` registers the comparison of every pair of keys
(``first_q``, a 24 x 24 matrix in which row k flags the inputs placed ahead
of input k) and then counts each row in ``bal_cnp_count``, a tree of pair,
quad and octet adders. Runs that kept the keys or the adder trees in the
rank proof did not finish within 25 minutes, because the solver had to
rediscover the counting argument and the key comparisons together, so the
proof is split into three jobs. Two of them prove a lemma for every
input of the logic they cover, and the third takes both lemmas as
assumptions.

===================  ==============================================================
Proof                Property
===================  ==============================================================
``bal_cnp_count``    Count lemma. For any two rows a and b of 24 flags with a a
                     proper subset of b, the count of a is below the count of b,
                     and a row with a clear flag counts below 24.
``bal_cnp_order``    Order lemma. One cycle after ``in_valid``, ``first_q`` holds
                     exactly the (key, index) order of the keys: input j is ahead
                     of input k when its key is lower, or equal with j < k. Three
                     freely chosen inputs show that this order is a strict total
                     order (no input ahead of itself, exactly one of two inputs
                     ahead, transitive).
``bal_cnp_presort``  Ranks and round trip. Two cycles after ``in_valid``, the
                     rank of a freely chosen input differs from every other rank,
                     is below 24 and is lower exactly for the inputs that
                     ``first_q`` placed ahead of it. An input switch and an
                     output switch fed by the pre-sort's output place that
                     input's lane at position rank(k) and return it to input k.
===================  ==============================================================

The order lemma is proved at the full key width (6-bit LLRs, the certain-zero
key 64) with the keys formed as the check node forms them, so ties between
second LLRs and certain-zero inputs are part of the proof. Every dc from 12
to 24 is covered, because the pre-sort always ranks all 24 inputs and the
inputs beyond dc are certain-zero inputs.

In ``bal_cnp_presort`` the script cuts ``first_q`` and the count outputs
(``cutpoint``), so both are free signals. The harness assumes the two lemmas
for every pair of inputs that holds the chosen input. This is sound because
the count proof covers every input of the count tree and the order proof
covers every loaded comparison. The data is 2 bits wide per lane, and the
chosen input is held for the whole trace, so the proof covers all 24 inputs.
With ranks that are distinct and below 24, the 24 ranks form a permutation,
and with the order lemma that permutation sorts by (key, index).

``bal_cnp_presort_chk`` repeats each lemma and result as concurrent SVA over
all 24 inputs: the comparison order and its strict total order one cycle
after ``in_valid``, the count lemma on every row pair in every cycle, and the
permutation in (key, index) order two cycles after ``in_valid``.
``bal_cnp_switch_chk`` checks in ``bal_cnp`` that every lane lands at
position rank(k) of the input switch, and applies an output switch to the
input switch result and checks that every lane returns to its own input.

``bal_cnp_switch`` alone is also proved combinationally with 2-bit data per
input and free ranks, assumed distinct and below DC_MAX. The harness asserts
that input k lands at position rank(k) and that every input comes back at its
own index.

The three pre-sort proofs were checked against planted faults, each applied
to a copy of the RTL outside ``rtl/``. The standalone switch proof was not.

===================  ==================================================  =========
Proof                Planted fault                                       Fails at
===================  ==================================================  =========
``bal_cnp_count``    the pair adders OR their two flags                  step 0
``bal_cnp_order``    equal keys at a lower index no longer rank ahead    step 2
``bal_cnp_presort``  the output switch reads position rank(k) XOR 1      step 3
``bal_cnp_presort``  the output register is bypassed (``out_rank``        step 3
                     driven by the count of the current cycle)
===================  ==================================================  =========

Results
-------

The times are the wall-clock times that ``make formal`` printed for each
proof on a host shared with other jobs (load average about 30 on 8 cores).
The whole run took 432 s and 261 s of CPU time (user and system, measured
with ``/usr/bin/time``), and ``make ci`` runs it after the large build's
tests.

===================  ==================  ===============================  ========
Proof                Engine              Mode                             Time
===================  ==================  ===============================  ========
``bal_cnp_count``    smtbmc yices        k-induction, depth 1             2 s
``bal_cnp_order``    smtbmc yices        k-induction, depth 3             28 s
``bal_cnp_presort``  smtbmc yices        k-induction, depth 4             60 s
``bal_cnp_switch``   smtbmc yices        k-induction, depth 1             180 s
``bal_job_table``    smtbmc yices        bounded, 10 cycles               161 s
===================  ==================  ===============================  ========

The check node proofs close by k-induction, so they hold for every cycle.
Each depth is the number of steps the base case needs to reach every
assertion after the reset cycle. The job table proof is bounded, as
described above.

Not covered
-----------

* Progress within a bound is not proved. It needs fairness assumptions on the
  units and the completion writer that the harness does not yet state.
* The context queue that carries the ranks from the input switch to the
  output switch is not part of the switch proofs. ``bal_cnp_chk`` checks in
  simulation that the output switch reads the ranks the input switch used.
* Reset in mid-traffic and tables larger than four entries are not proved.
