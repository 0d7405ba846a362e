Formal proofs
=============

SymbiYosys proves four blocks at small sizes: the job table with its
recovery ports free and the job table with the recovery sequencer (nothing
lost or duplicated), the statistics counters (exact counts, saturation and
the HI-word latch), and
the check node pre-sort with its two switches (the ranks are a permutation
in (key, index) order, and the output switch inverts the pre-sort). You run
every proof with ``make formal``, which calls ``dv/formal/run.sh``. It runs
the proofs one at a time, prints a line per proof and a final count, and
exits non-zero if any proof fails, errors, times out (``FORMAL_TIMEOUT``,
default 1800 s) or is undecided. Results go to ``build/formal/<proof>/``.

Each proof is a harness module (``bal_<name>_formal``) that instantiates the
RTL and holds the environment assumptions, with one ``.sby`` file per proof.
The harnesses use immediate assertions only, because Yosys takes no
implications or sequences. The bound checker of the job table
(``bal_job_table_chk``) carries every property of the job table proof as
concurrent SVA over all 64 entries (record delivered as a model of the
record queue that each record leaving it must match), together with the
proof's helper invariants, checked against its own models of the job queues,
the dispatch stage and the units' holds, and the recovery port rules that
the proof assumes. It runs with them in Verilator. The job table's share of
the ladder bound, which no proof covers, is asserted in simulation by
``bal_job_table_chk`` (verification chapter, section Ladder bound). The
statistics checker (``bal_stats_chk``) repeats the counter proof as
concurrent SVA over the unit's ports. Every check node property below is
repeated as concurrent SVA in ``bal_cnp_presort_chk`` and
``bal_cnp_switch_chk``, which the check node unit testbench binds in both
builds.

Job table
---------

The table is built with ``ENTRIES = 4`` and the large build's units (two
cores and the encoder). Descriptors, aborts, dispatch readiness, unit
results and completion writer acceptance are free inputs, constrained as
follows:

* a descriptor or abort request holds until it is taken
* a descriptor that validation passes has a known opcode (interface
  specification, section Validation)
* a unit returns a result only for a job it has taken and not yet answered,
  and the result holds until it is taken
* reset is applied in the first cycle only.

The recovery ports are free as well. The harness keeps the recovery
sequencer's view of every job (no waiting entry, waiting on the re-reads of
a rung, attempt handed over, or ladder ended by a failure) and constrains
the ports only by what the interface specification requires of the
sequencer (sections Running a ladder, Re-read port and Abort):

* the entry offered on ``recovery_job_table_entry`` is held by no job, and
  ``recovery_job_table_entry_available`` is free in every cycle
* a job waits on re-reads from its take (``job_table_recovery_take_valid``), or
  from ``job_table_recovery_next_valid`` for its entry, and holds its entry
  until ``job_table_recovery_end`` names it or the table takes its failure
* an attempt (``recovery_job_table_ready_valid``) is offered only for a job
  that waits on re-reads, from the cycle after the take on, and the offer need
  not hold
* a re-read error or timeout can end a waiting job's ladder in any cycle in
  which its attempt is not offered. From then on ``recovery_job_table_failed``
  marks its entry, and the failure (``recovery_job_table_fail_valid`` with the
  job, its entry and a free timeout flag) can be offered
* the buffer addresses (``recovery_job_table_src``) and the ladder table are
  free.

The rules look at no state of ``bal_recovery``, so a pass holds for any
sequencer that keeps them, whatever its re-read latency, and attempts and
failures of several jobs can be offered in any order. ``bal_job_table_chk``
checks the same rules against ``bal_recovery`` in the host and subsystem
benches.

One accepted job is chosen freely and followed through the table and the
record queue (the watched job). Its position in the queue is counted from the
records ahead of it, so no tag needs to be unique.

==========================================  =======================================
Property                                    Expressed as
==========================================  =======================================
Not lost                                    the watched entry is never free, and is
                                            never allocated again, until its record
                                            is queued
One terminal status                         the watched job's status is set once,
                                            by a result, a re-read failure or an
                                            abort, never by two events in one
                                            cycle or in two
One record                                  the record is queued only after the
                                            terminal status, and no second record
                                            is queued for the watched entry before
                                            it is reused
Record delivered                            the record handed to the completion
                                            writer at its turn equals, field for
                                            field, the record queued
Record fields                               the record carries the tag and ring,
                                            RUNG equals the rungs the job went
                                            through (0 for other opcodes), and a
                                            RECOVER never passes LADDER.
                                            RR_ERROR or RR_TIMEOUT is set only when
                                            a re-read failure ended the ladder,
                                            as the failure says, with status
                                            UNCORRECTABLE. An abort gives ABORTED,
                                            INVALID comes only from a unit's
                                            result, and the counts are 0 in
                                            ABORTED, AXI_ERROR, ENCODE and re-read
                                            failure records
Entry take                                  a take names an offered entry and a
                                            queued RECOVER job that holds none, and
                                            ``job_table_recovery_start_*`` follows
                                            one cycle later with the same entry
Attempt queued                              an attempt the sequencer hands over is
                                            queued for dispatch unless its job ends
                                            in the same cycle
Failure recorded                            a failure the table takes is recorded,
                                            and an abort never ends a ladder that a
                                            failure has ended
Next rung                                   ``job_table_recovery_next_entry`` names the entry of
                                            the job whose attempt failed
Abort before the result                     a job on a unit that the abort has
                                            reached (matched by the scan's
                                            snapshot and still on the unit in the
                                            scan) never goes on to its next rung.
                                            Its UNCORRECTABLE result below LADDER
                                            ends it in that cycle, with an ABORTED
                                            record at the attempt's rung, counts 0
                                            and the entry given back
Entry given back                            ``job_table_recovery_end`` names exactly the entries
                                            of the jobs whose status a result or an
                                            abort sets in that cycle, and no free
                                            table entry holds a waiting entry
==========================================  =======================================

The proof closes by k-induction with smtbmc and yices at depth 1, so every
property holds in every cycle from reset, for any number of jobs in turn.
The induction step needs helper invariants, which the harness states as
assertions and which are proved with the properties (together they are
inductive over a single cycle):

* the job count equals the live entries, and the record queue's count and
  pointers agree with the harness's record count
* each queued entry has exactly one place in the live part of one job queue,
  the queue of its kind (ENCODE, decode or RECOVER attempt, or RECOVER
  waiting for an entry), and an entry's state agrees with its queue, record
  and waiting-entry flags
* a job running on a unit is either in the dispatch stage for that unit or
  held by it, never both, and units hold only jobs of their kind
* the sequencer model agrees with the entry's state, unit and waiting entry,
  and no two jobs hold one waiting entry
* the abort scan's matches are clear outside the scan, and a pending record
  emission names an entry whose record is owed
* the table's abort mark (``abort_seen_q``) is set for every job on a unit
  that the abort has reached, and only for a job on a unit, and a reached job
  is on its unit or free
* the watched job's fields, rung and state agree with its entry, and its
  queued record sits at its place in the record queue.

The known opcode rule is needed because an accepted descriptor with another
opcode joins no queue and would stay in the table for good. Validation makes
such a descriptor invalid, so it never reaches the table as valid.

``bal_job_table_cover`` runs the same harness in cover mode and reaches, for
a RECOVER job, the record handed to the completion writer after each of
these flows, which shows that the properties are not vacuous along them:

.. list-table::
   :header-rows: 1
   :widths: 85 15

   * - Flow
     - Step
   * - rung 0 ended by a re-read failure, and an abort that reaches the job
       ignored (record UNCORRECTABLE)
     - 6
   * - rung 0 UNCORRECTABLE, rung 1 ended by a re-read error
     - 11
   * - rung 0 UNCORRECTABLE, the next rung, then an abort
     - 13
   * - rung 0 UNCORRECTABLE, rung 1 OK
     - 15

It also reaches, at step 10, a RECOVER job's UNCORRECTABLE result below
LADDER that a core returns after the abort has reached the job, so the abort
before the result property is not vacuous.

Every property was checked against a planted fault. These are deliberate
test bugs, each applied to a copy of ``bal_job_table.sv`` outside ``rtl/``.
Each copy was run twice with ``ENTRIES = 2``: as a bounded check of the
properties alone, without the helper invariants (``abc bmc3``, 14 cycles),
which gives the first failing step below, and as the k-induction proof at
depth 3, which failed for every fault (in its base case for the two faults
that fail at step 2, in its induction step for the others). The first four
rows are the faults of the earlier proof, which tied the recovery ports
off, run again against this harness.

===================  ========================================================================  ==========================  ====
Property             Planted fault (old text, new text)                                        Assertion that failed       Step
===================  ========================================================================  ==========================  ====
Not lost             ``first_set(free_entries)`` to                                            watched entry allocated     2
                     ``first_set(~free_entries)`` in ``free_entry``                            again
One terminal status  ``(state_q[abort_pick] == JOB_QUEUED)`` to                                an abort and a re-read      5
                     ``(state_q[abort_pick] inside {JOB_QUEUED,                                failure end one job in
                     JOB_RUNNING})`` in ``abort_hit_queued``                                   one cycle
One record           ``record_due_q[emit_job_q] <= 1'b0`` to ``<= 1'b1``                       record queued without a     8
                                                                                               terminal status
Record delivered     the record queue's ``.pop_ready (cpl_job_table_ready)`` to                watched record behind       5
                     ``.pop_ready (1'b0)``                                                     the queue's count
Record fields        ``record.rung = rung_q[recovery_job_table_fail_job]`` to                  RUNG                        4
                     ``last_q[recovery_job_table_fail_job]``
Record fields        ``record.rr_error = !recovery_job_table_fail_timeout`` to                 RR_ERROR                    4
                     ``1'b1``
Entry take           ``recovery_job_table_entry_available &&`` removed from ``recovery_take``  take without an offer       2
Entry take           ``job_table_recovery_start_entry = entry_q[recovery_start_job_q]`` to     start entry                 3
                     ``recovery_job_table_entry``
Attempt queued       ``!(abort_hit_waiting && abort_pick ==                                    attempt not queued          6
                     recovery_job_table_ready_job)`` to ``!abort_hit_waiting``
Failure recorded     ``abort_on_recovery && !(entry_valid_q[abort_pick] &&                     abort of a failed ladder    5
                     recovery_job_table_failed[entry_q[abort_pick]])`` to
                     ``abort_on_recovery``
Next rung            ``job_table_recovery_next_entry = core_entry[0];`` to                     next rung entry             8
                     ``job_table_recovery_next_entry = entry_q[recovery_head];``
Entry given back     ``if (abort_hit_queued || abort_hit_waiting)`` to                         ``job_table_recovery_end``  5
                     ``if (abort_hit_waiting)`` before ``abort_end``
===================  ========================================================================  ==========================  ====

The next rung fault is planted on the line that drives
``job_table_recovery_next_entry``, which takes each core's waiting entry
from its own result and selects it by the core's grant. A fault that
inverts that select (``if (core_source_grant[c])`` to
``if (!core_source_grant[c])``) fails the same assertion at step 8 in the
bounded check.

The abort before the result property was added after these runs and has
not yet been run against a planted fault.

The one terminal status and failure recorded faults both let an abort end a
ladder that a re-read failure ends, and each fails the one terminal status,
failure recorded and entry given back assertions in the same step.

Job table and recovery sequencer
--------------------------------

``bal_job_recovery`` builds the job table with ``ENTRIES = 4`` and the large
build's units, and connects it to ``bal_recovery`` as ``bal_top`` does. The
recovery sequencer has no size parameter, so it runs with all 32 waiting
entries, 16 generations and 7 reads. The job table's inputs are free and
constrained as in the job table proof. The re-read port is free with the one
rule that the interface specification sets for the sequencer's side: a
response holds its id, error and address until it is taken. Its ids are
otherwise any value, so current, stale, duplicate and error answers can
all occur, and ``rr_req_ready`` and ``rr_rel_ready`` are free. The registers are
held at one setting, which lets synthesis fold the ladder and deadline
logic: a three-rung ladder of 1, 2 and 4 reads, RR_TIMEOUT = 3, RR_EPOCH = 5,
HALT clear and no epoch write. A descriptor that validation passes has a
known opcode, a RECOVER LADDER below the ladder length and a DECODE_SOFT
read count from 1 to 7.

The script cuts the first item and the valid flag of the FIFO behind the
timeout queue's head register (``cutpoint``), so they are free signals. Any
item can then enter the head whenever the head moves on, so a timeout can
fire on any waiting read. Every behavior of the real queue is among these,
so a pass holds for it, and the FIFO's 3,213 storage flip-flops leave the
problem. The head register and the queue's count are kept.

The watched job is the one accepted descriptor that carries a freely chosen
tag, which no other accepted descriptor carries. Its record is found by that
tag in the queue and at the completion writer.

==========================================  =======================================
Property                                    Expressed as
==========================================  =======================================
Not lost                                    the watched entry is never free, and is
                                            never allocated again, until its record
                                            is queued
One terminal status                         the entry's release by a result, a
                                            re-read failure or an abort happens
                                            once, and the record is queued only
                                            after it
One record                                  no second record with the tag is queued,
                                            and the one record leaves the queue at
                                            its turn
Record fields                               the record carries the descriptor's
                                            ring. A RECOVER record names a rung no
                                            later than LADDER, any other record rung
                                            0 without RR_ERROR or RR_TIMEOUT, and a
                                            record with either flag is
                                            UNCORRECTABLE with every count 0
Re-read requests                            ``rr_req_valid`` holds with the same id
                                            and threshold set until it is taken
==========================================  =======================================

The proof is bounded, 8 cycles deep, with ``abc bmc3``. Each further cycle
costs about three times the one before (a run aimed at 24 cycles spent 132 s
of solver time on the first eight and was stopped after more than two
minutes in the ninth), so the depth is kept to what CI can afford. It does
not hold a whole RECOVER flow. The shortest flow with a failed rung, a
second rung and an abort was not measured. It takes the descriptor's
acceptance, an entry, a request issued and answered, the attempt's way
through the dispatch queue's three-stage offer to a core and its
UNCORRECTABLE result, the next rung's request, the abort's match and scan,
and the record queued and handed on, more than a dozen steps in sequence,
so 8 cycles cannot hold it. With the real sequencer such flows are checked
in simulation only, by the bound checkers in the host and subsystem benches.
``bal_job_table`` proves the job table's part of them, for every cycle,
against a free sequencer that keeps the interface specification's rules
(section Job table). The planted faults of the job table proof were not run
against this harness.

Statistics
----------

``bal_stats`` is built for the large build (two cores) and runs without a
reset, so every counter, the HI-word latch and the update pipeline start at
any value. The harness watches one freely chosen counter and reads it twice
through the read port, the 48-bit counters LO and then HI, and reads no
other counter, which keeps the read multiplexer small. Each read starts
at least six cycles into the trace, with no event of the watched counter in
the five cycles before its address handshake or in the cycle after it, so
the interface specification's four-cycle update rule decides what the read
sees. Between the two samples the harness allows events in up to two cycles
and sums the increments that the interface specification gives for the
counter. An earlier harness that allowed events in every cycle was much
slower per step and was stopped. A core result with status OK reports at
least one iteration, as ``bal_stats_chk`` asserts of the core's results.
STAT_CLEAR is not written.

=====================  ===========================================================
Property               Expressed as
=====================  ===========================================================
Read timing            every read is answered two cycles after its request
Exact count            the second sample equals the first plus the increments
                       between them, held at 2\ :sup:`32` - 1 (32-bit counters) or
                       2\ :sup:`48` - 1 (48-bit counters)
HI-word latch          the HI word read after a LO word of the same counter gives
                       bits 47:32 of the value the LO read sampled, also when
                       events change the counter in between
=====================  ===========================================================

Because the first value is free, the comparison covers a counter that
saturates, one that is already at its largest value, and a carry into the
HI word between the LO and HI reads. ``bal_stats_cover`` reaches all three
(a 32-bit counter saturating in step 16, a 48-bit counter saturating and a
carry into bits 47:32 in step 19). ``bal_stats`` proves every counter but the
iteration histograms to a depth of 20 cycles, the first at which a 48-bit
pair of samples with events between them fits, and ``bal_stats_hist`` proves
the 128 histogram counters to a depth of 17 cycles, the first at which two
samples of a 32-bit counter with an event between them fit. The histogram
proof has no cover run.

``bal_stats_chk`` states the same rules as concurrent SVA over the ports: a
port model sums every counter's increments, saturated, and each read must
return a value between the sum four cycles before its request and the sum
at its request, a HI read the bits latched by the last LO read of the same
counter. It also asserts that a counter at its largest value stays there
until a clear. In simulation no counter reaches saturation, so the SVA
checks the exact counts and the latch only.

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

Planted fault for the timeout queue
-----------------------------------

The host unit bench test ``recover alias`` holds 31 waiting entries with
answers 8,000 cycles late, the first of them at the head of the timeout
queue, and takes the one free entry 17 times, one job at a time, with
RR_TIMEOUT = 9,000. The 17th take gets the first take's entry, read and
generation, and its answer comes 8,000 cycles after its request, past the
first take's deadline but inside its own. The test checks that the two ids
are equal, that the head is still unanswered when the 17th request is
accepted and that the 17th answer comes after the first take's deadline, so
the old item is still queued when it could alias. It then expects every job
to complete OK.

The fault below is a deliberate test bug. It removes the item number from
the test of whether the head of the timeout queue still stands for a waiting
read, in the ``timeout_match`` expression of ``bal_recovery_entry.sv``. It
was applied to a copy outside ``rtl/``, and the host bench was built against
that copy for the small build with seed 7. The test does not depend on the
build, because the sequencer, its 32 entries, 16 generations and 64-item
timeout queue are the same in both, and the bench's unit models only change
the number of cores.

The old text is
``outstanding_q[timeout_read_q] && (timeout_last_q[timeout_read_q] == timeout_number_q)``
and the new text ``outstanding_q[timeout_read_q]``. With it, ``recover
alias`` fails with a record UNCORRECTABLE with RR_TIMEOUT, first at cycle
225,162 (7 errors), and the stuck record then fails ``drain_all`` in the
next four ``recover`` tests.

The same fault was planted before the recovery sequencer was split into its
waiting entries, timeout queue and buffer release, in ``bal_recovery.sv``.
There the old text was
``outstanding_q[tq_head.entry][tq_head.read] && (tq_last_q[tq_head.entry][tq_head.read] == tq_head.seq);``
and the new text ``outstanding_q[tq_head.entry][tq_head.read];``, and
``recover alias`` failed with the 17th take UNCORRECTABLE with RR_TIMEOUT
(3 errors, no other test failed) in the runs below.

=======  ===============  ======================================================
Build    Seeds            Result on the earlier faulty copy
=======  ===============  ======================================================
small    1, 2, 3 and 7    ``recover alias`` fails in every run as described above
large    1 and 7          ``recover alias`` fails in both runs as described above
=======  ===============  ======================================================

The small build's runs used the sources of the revision before the
``recover reserved generation`` test was added, with the fault and with diagnostic
prints added to the copy's testbench. The large build's runs used the copy
of an earlier revision whose host files differ in ``bal_ring_fetch``,
``bal_code_table`` and two checkers, with the same test. An earlier note that
only the large build showed the hazard came from a run of the large build
alone. The test passes on the design in both builds. The older ``recover slow
head`` test passes on the faulty copy too. It does not force its 17 jobs
onto one entry, so nothing in it makes an id alias.

Symbol LLR generator recoding
-----------------------------

``bal_llr_gen`` was recoded from functions that copied the whole 16-entry
list for every compare-exchange into generated networks of single
elements, to cut the C++ that Verilator writes for it. The recoded module
was checked against the module of commit 469b05c with eqy, at ``NM = 12``
and ``NM = 16`` with ``SYMS = 1``. The check is not part of ``make formal``,
because it needs the earlier module, which is not kept in the repository.
To repeat it, you take ``rtl/core/bal_llr_gen.sv`` from that commit, rename
its module, and give eqy the two modules as gold and gate, each read with
``read_slang`` and followed by ``prep`` and ``memory_map``.

eqy matches the stage registers by name (``list_s2`` to ``list_s9``,
``magnitude_s1`` to ``magnitude_s7``, ``hard_s1``, ``hard_s2``,
``saturated_s3``, ``picks_s9`` and ``message_q``), and each register bus is
collected into one partition. The valid pipeline is left unmatched
(``gold-nomatch`` and ``gate-nomatch``), so every partition holds both copies
of it and sees that a stage loads only after the stage before it. With the
pipeline as a cut point, the ``picks_s9`` partition could not be proved,
because its intermediate pick registers are named differently in the two
versions and stay inside it. Each partition is proved with the ``sat``
strategy, which runs temporal induction up to 12 steps. At both ``NM = 12`` and
``NM = 16``, eqy proved 21 of the 24 partitions: every list, magnitude and
hard-bit stage, ``message_q`` and ``picks_s9`` (induction length 9). Its
``sat`` run on the ``saturated_s3`` partition (the subset sums and the
saturation marks) had not finished after more than 20 minutes on a loaded host,
so that partition and the two output partitions, queued behind it, were proved
with the SymbiYosys file that eqy writes for each partition, with
``async2sync`` added after ``proc`` because the valid pipeline has an
asynchronous reset. Its ``abc pdr`` engine returned PASS for ``out_valid`` and
``out_message`` at both sizes and for ``saturated_s3`` at ``NM = 12`` (371 s)
and ``NM = 16`` (140 s). So all 24 partitions are proved at both sizes. Nothing
was found not equivalent.

The merge networks were then moved into one parameterized module,
``bal_llr_merge``, instantiated once per stage, with every register, enable
and output left in ``bal_llr_gen``. That version was checked with eqy
against the recoded module above, in the same way, except that the gate is
flattened with ``prep -flatten`` before ``memory_map`` and each partition is
tried with ``sat`` (depth 2, 60 s limit) and then with ``sby`` and ``abc
pdr``. eqy proved all 2,072 partitions at ``NM = 12`` (864 s) and all 1,912
at ``NM = 16`` (468 s). ``saturated_s3`` again needed ``abc pdr`` after
``sat`` ran out of time, and every other partition was proved by ``sat``.

Results
-------

The times are the wall-clock times that ``make formal`` printed for each
proof and the process time that SymbiYosys reported for it, on a host shared
with other jobs (load average about 27 on 8 cores). ``bal_job_recovery_cover``
was added after that run started and was run on its own with ``sby``. The
whole ``make formal`` run took 3,199 s and 934 s of CPU time (user and
system, measured with ``/usr/bin/time``), against 261 s before the
recovery and statistics proofs were added, most of it in
``bal_stats_hist``. ``make ci`` runs ``make formal`` without
``bal_stats_hist``, before the large build's tests. ``bal_job_table`` and
``bal_job_table_cover`` were run again after the job table harness was
rewritten, with ``run.sh`` and ``FORMAL_SKIP`` set to every other proof, on
a host with a load average of about 14 on 6 cores whose core they shared
with a testbench build. Together they took 154 s of CPU time. The times
in the table come from these runs, before the recovery sequencer was split.
On this revision the proofs other than ``bal_stats_hist`` passed in CI's
formal step (README, known issue 7), and their own times were not taken
again.

============================  =============== ==========================  ======  =======
Proof                         Engine          Mode                        Wall    Process
============================  =============== ==========================  ======  =======
``bal_cnp_count``             smtbmc yices    k-induction, depth 1        5 s     0 s
``bal_cnp_order``             smtbmc yices    k-induction, depth 3        57 s    13 s
``bal_cnp_presort``           smtbmc yices    k-induction, depth 4        129 s   28 s
``bal_cnp_switch``            smtbmc yices    k-induction, depth 1        305 s   89 s
``bal_job_recovery``          abc bmc3        bounded, 8 cycles           389 s   94 s
``bal_job_recovery_cover``    smtbmc yices    cover, 8 cycles             93 s    22 s
``bal_job_table``             smtbmc yices    k-induction, depth 1        118 s   93 s
``bal_job_table_cover``       smtbmc yices    cover, 16 cycles            61 s    60 s
``bal_stats``                 smtbmc bitwuzla bounded, 20 cycles          465 s   136 s
``bal_stats_cover``           smtbmc yices    cover, 20 cycles            69 s    23 s
``bal_stats_hist``            smtbmc bitwuzla bounded, 17 cycles          1539 s  478 s
============================  =============== ==========================  ======  =======

The four job table proofs were run again after the abort mark was added to
the job table, with ``run.sh`` and ``FORMAL_SKIP`` set to every other proof,
on a host with a load average of about 50 on 8 cores, and all passed:
``bal_job_table`` in 719 s (319 s process), ``bal_job_table_cover`` in
182 s (63 s), ``bal_job_recovery`` in 105 s (58 s) and
``bal_job_recovery_cover`` in 47 s (22 s). The table above keeps the times
of the earlier runs.

``bal_job_recovery_cover`` reaches, within its 8 cycles, a terminal status of
the watched job (step 4), its record queued (step 5), a queued RECOVER
record (step 5) and the record handed to the completion writer (step 6), so
the record properties of ``bal_job_recovery`` are not vacuous at that depth.

The check node proofs and the job table proof close by k-induction, so they
hold for every cycle. Each check node depth is the number of steps the base
case needs to reach every assertion after the reset cycle, and the job table
depth is the induction length given to sby. The job table and recovery
proof and the statistics proofs are bounded, as described above.

Not covered
-----------

* Progress within a bound is not proved. It needs fairness assumptions on the
  units and the completion writer that the harness does not yet state. The
  job table's share of the ladder bound is asserted in simulation only.
* The context queue that carries the ranks from the input switch to the
  output switch is not part of the switch proofs. ``bal_cnp_chk`` checks in
  simulation that the output switch reads the ranks the input switch used.
* The job table proof runs at four entries. The rules that it assumes of
  the recovery sequencer are checked against ``bal_recovery`` in simulation
  only (``bal_job_table_chk``), not proved of it, and a valid descriptor
  with an unknown opcode is assumed away.
* The job table and recovery proof is 8 cycles deep, so no RECOVER job gets
  past its first requests in it. It holds the registers at one setting and
  cuts the FIFO behind the timeout queue's head, so the queue's own order
  is not proved.
* The statistics proofs never write STAT_CLEAR and read only the watched
  counter, so the clear timing and the rule that a HI read after a LO read of
  another counter returns the current bits are checked in simulation only
  (``bal_stats_chk``). They allow events in two cycles between the samples.
* Reset in mid-traffic and tables larger than four entries are not proved.
