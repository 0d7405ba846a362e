Formal Proofs
=============

SymbiYosys proves two blocks at small sizes: the job table (nothing lost or
duplicated) and the check node pre-sort (the rank vector is a permutation in
key order). You run every proof with ``dv/formal/run.sh``. It runs the proofs
one at a time, prints a line per proof and a final count, and exits non-zero
if any proof fails, errors, times out (``FORMAL_TIMEOUT``, default 1800 s) or
is undecided. Results go to ``build/formal/<proof>/``.

Each proof is a harness module (``bal_<name>_formal``) that instantiates the
RTL and holds the environment assumptions, with one ``.sby`` file per proof.
The harnesses use immediate assertions only, because Yosys takes no
implications or sequences. The bound checker of the job table
(``bal_job_table_chk``) carries the not lost, one terminal status and one
record properties as concurrent SVA over every entry, and runs with them in
Verilator. The record delivered property and the pre-sort properties have no
concurrent SVA counterpart yet.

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

The proof is bounded, 10 cycles deep, with smtbmc and yices (31 s). Ten
cycles hold a whole job life (acceptance, dispatch through the three-stage
offer, result, record push and pop) and a queued abort through match, scan and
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

Pre-sort
--------

``bal_cnp_presort`` is proved with DC_MAX = 24 and 2-bit LLRs, the keys formed
as the check node forms them (a certain-zero input takes the key one above the
largest LLR). For both the count stage and the output register, with the keys
of the check that produced the ranks:

* every rank is below DC_MAX and no two ranks are equal (a bijection)
* input j ranks ahead of input k exactly when its key is lower, or equal with
  j < k
* every certain-zero input ranks behind every other input.

The proof uses k-induction with smtbmc and bitwuzla, depth 3. It did not
complete within 300 s (nor with yices and 6-bit LLRs within 10 minutes), so
``run.sh`` reports it as failed, and it has not yet been checked against a
planted fault. The planned fault is a tie broken the wrong way (``<=`` made
``<`` for a lower index).

Not covered
-----------

* Progress within a bound is not proved. It needs fairness assumptions on the
  units and the completion writer that the harness does not yet state.
* The output switch of the check node is not proved to invert the input switch.
  Both switches are written inline in ``bal_cnp``, so no wrapper smaller than
  the whole check node contains them. Moving the two switches into their own
  module would allow that proof.
* Reset in mid-traffic and tables larger than four entries are not proved.
