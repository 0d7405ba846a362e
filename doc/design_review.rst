Design review
=============

The architecture plan was reviewed before design work by reviewers who had
no part in it. They worked concrete cases through it in ordinary operation,
at limits, errors and mode changes, and against the budgets. Each row gives
the failing case, its severity, the fix (or the reason for none) and the
tests or runs that cover it. Subsystem tests are listed in
``dv/tb/tests.txt``, the core bench tests and unit suites in
``dv/scripts/run_tests.sh``, and the host bench tests are the ``test_*``
tasks of ``dv/unit/host/bal_host_tb.sv``, named as the bench prints them.
Every run is a make target. Section Where the checks run says which of them
continuous integration runs.

Plan review
-----------

These are the eight findings of the review record Design review of the
architecture plan, in its order.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An unwritten check-to-variable message is read as the certain-zero
       message. In row 0 of iteration 1, for a frame that is already a
       nonzero codeword, I(0) + 0 beats I(hd) + 63, every decision flips to
       0, and the frame settles on the all-zero word and reports OK. A model
       built from the same rule agrees, so no comparison catches it.
     - critical
     - "No message" is a flag at the variable node, which then outputs the
       truncated intrinsic. The certain-zero message is only the check node's
       identity. With the layered schedule the flag applies to row 0 of
       iteration 1 only.
     - subsystem test ``codeword`` and core bench test ``codeword`` (random
       nonzero codewords converge in iteration 1 with zero corrections),
       ``make fer`` against the plain layered floating-point EMS decoder
   * - The degree-1 parity symbol left by the absent staircase edge can never
       be corrected. With one bit error in symbol (B, Z-1) its decision at the
       row-1 read stays the channel value, check (1, Z-1) is never satisfied
       and the frame ends UNCORRECTABLE. The absent lane also receives check
       (0, 0)'s output.
     - critical
     - Closed staircase. The wrap edge is kept, every symbol has two edges,
       and the encoder solves the closed chain with a correction term, which
       needs rho^Z different from 1. An ENCODE job on a singular slot
       completes ABORTED with INVALID.
     - subsystem test ``parity_errors`` (one bit error in every parity symbol,
       the last included), core bench test ``parity``, the GF(64) checker
       (``make test TEST=gf_check``) on the encoder of every code slot used,
       subsystem test ``encode`` (singular slot)
   * - A fixed update delay of 4 to 8 slots, against rows of 4 slots, makes
       the large build's schedule no better than flooding. With 71 to 160
       cycles from read to write-back and T = 20, row 0 of iteration i reads
       row-1 messages from iteration i-2, and no check message is used before
       iteration 3 or 4. A floating-point reference on the same schedule
       hides the loss.
     - major
     - Exactly layered schedule. Two frames per core alternate rows, a row
       issues only after its frame's previous row has written back, and idle
       slots fill the rest. The large build has no idle slot while the slot
       latency stays within (W + 1) T = 100 cycles. The floating-point
       reference is plain layered EMS.
     - core bench test ``throughput`` (cycles per iteration back to back with
       the idle slot count, and a lone frame), subsystem test
       ``iteration_time`` (target 1), ``make fer`` (target 3)
   * - Shortened symbols lose their known-zero status in the variable node
       merge. A certain-zero intrinsic merged with a confident message that
       lacks symbol 0 saturates every sum at 63, and after normalizing the
       check sees an erasure over n_m symbols.
     - major
     - Per-lane known-zero flag. The variable node skips the merge, sends the
       certain-zero message and decides 0. Merge sums are formed at full
       width, normalized and only then saturated.
     - subsystem test ``shortened_errors`` (DECODE_HARD with errors next to
       the shortened range, against the model), core bench test
       ``shortened`` with the known-zero lane count asserted in
       ``bal_core_chk``, variable node unit suite (``make test TEST=vnp``)
   * - A re-read response from before a reset, or for a reused generation, is
       taken as current. A RECOVER for page X is outstanding at a reset, a
       RECOVER for page Y gets the same id after it, X's late answer decodes
       to a valid codeword, and Y completes OK with X's data.
     - critical
     - The re-read id carries a firmware-set epoch and a generation, and no
       id is reissued while a request with it may still be answered.
       Firmware resets the subsystem only after HALT, once STATUS.IDLE shows
       no AXI transfer outstanding.
     - ``make model`` (with the epoch check or the generation check of a
       response removed, each on its own, the model finds a job decoding
       another page's buffer, ``make model-faults``), subsystem test
       ``recover_stale`` (late answers after a timeout, and after a reset
       with a new epoch), host bench test ``recover reserved generation``
       (the generation comes round again while its id waits for a late
       answer), subsystem test ``reset_traffic`` (the reset sequence)
   * - Aborting a loading or encoding job frees its DMA client while its
       bursts are still outstanding. ENCODE J1 is aborted after its input
       reads were issued, J2 takes the encoder, its reads on the same AXI ID
       return J1's beats first, and J2 completes OK with wrong data.
     - critical
     - An aborted job keeps draining and discarding the beats of transfers
       already issued and completes ABORTED only afterwards, the same rule as
       for AXI errors.
     - subsystem test ``abort_decode`` (aborts during load, decode and
       encode, under slow reads, with the next job on each unit checked
       against the model), core bench test ``abort``, encoder unit suite
       (``make test TEST=encoder``)
   * - An abort that reaches a job whose outcome is decided but whose record
       is not written gives a second or altered record. With the completion
       ring full, a RECOVER's re-read fails, its UNCORRECTABLE record is
       queued, and an abort then adds an ABORTED record.
     - major
     - An abort is ignored once the outcome is decided. A job's terminal
       status is set exactly once, and the first event wins.
     - ``make model`` (with the abort's guard on decided jobs removed, an
       abort sets a second terminal status), subsystem test
       ``abort_full_ring``, host bench test ``recover abort decided``, the
       job table proof of ``make formal`` (nothing lost or duplicated) and
       ``bal_job_table_chk``
   * - The encoder's staircase chain at four steps a cycle falls below 256
       bits a cycle for dc below 24. With dc = 12 and Z = 128 the chain needs
       256 steps against about 30 input beats, and the encoder delivers about
       144 bits a cycle.
     - minor
     - Look-ahead chain with constants composed per slot, so that 256 bits a
       cycle holds for every code shape.
     - encoder unit suite (``make test TEST=encoder``), 36 cycles per frame
       for dc 12, 16 and 24 (encoder chapter, Throughput)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - With decisions kept per intrinsic buffer, loading a fourth frame
       overwrites the decisions of a frame whose output is still being
       written under write backpressure.
     - critical
     - Four decision and channel-decision buffers, allocated apart from the
       three intrinsic buffers and freed only after the output writer has
       read them.
     - subsystem test ``backpressure``
   * - The re-read port has no release message, so the flash sequencer
       cannot tell when a read buffer may be reused.
     - critical
     - A release channel returns every buffer after its job's last read of
       it, and at once for a dropped response.
     - ``make model`` (every buffer handed over has exactly one holder until
       its release, and every buffer comes back once firmware stops
       aborting and resetting. With a stale answer's release, the terminal
       status's release or the sequencer's take-back at a reset removed, the
       invariant fails), the flash model of the host unit bench, which
       fails on a buffer handed out twice or released while not held, and
       whose tests ``recover``, ``recover abort`` and ``recover error pair``
       end with every buffer released, and the flash sequencer model of the
       subsystem testbench, which fails on a release of an unknown or
       released buffer and on a buffer still held at the end.
   * - New AXI bursts can start after firmware has read the idle bit and
       before reset arrives.
     - critical
     - A halt control stops new bursts and re-read requests. Idle is
       reported only when halted and drained, and the reset sequence
       requires it.
     - DMA unit bench (halt holds new bursts, idle once issued bursts
       complete), subsystem test ``reset_traffic``
   * - Columns that share a bank write to it in the same cycles on
       write-back, where nothing can stall.
     - major
     - Writes of columns sharing a bank are buffered and written in turn.
       A row counts as written back after its last delayed write.
     - core bench test ``dc16_z96``
   * - The ladder and LLR tables can change under a running job.
     - major
     - Writes to an LLR table, the ladder or RR_EPOCH are refused with
       SLVERR while an accepted, unfinished job can use them, as for code
       slots.
     - host bench tests ``ladder`` (commit checks) and ``recover`` (table
       refusals while RECOVER jobs are in the table), subsystem test
       ``table_busy``

Protocol model
--------------

These findings came from the Murphi model of the re-read protocol
(``make model``), and each counterexample has a directed test.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A response for an id whose request timed out arrives after the same
       entry has issued a new request, and is taken as current.
     - critical
     - A timed-out or aborted id stays reserved until a response with it
       arrives or the epoch changes, and its generation is not reissued
       meanwhile. An entry whose next generation is still reserved is not
       taken, and the job waits for another entry without a timeout.
     - ``make model-faults``: with the issue guard on a reserved
       generation, or the move of a ladder's outstanding ids to the
       reserved set when it ends, removed, the late answer is taken by the
       next job on the entry. Subsystem test
       ``recover_stale``: a read times out, 33 held ladders then take every
       entry, the timed-out one's under its next generation, and the late
       answer must be dropped as stale. Host bench test
       ``recover reserved generation``: with 31 entries held, the free
       entry's read times out, the entry serves 15 more jobs, and the 16th
       must wait until the late answer has been dropped as stale before it
       reissues the timed-out id
   * - Firmware reuses an epoch value while the flash sequencer still holds
       a request of that epoch.
     - major
     - The interface specification requires that an epoch value is not
       reused while the sequencer may hold a request carrying it.
     - ``make model`` (reset is only taken when no message of the next epoch
       is in flight). The model resets twice, and with that guard removed an
       answer of a reused epoch is taken as current (``make model-faults``).
       Its directed tests are the subsystem test ``recover_stale``, in
       which answers of the old epoch arrive after a reset and a new epoch
       and must be dropped as stale, and the host bench test ``registers``,
       in which a write of the current epoch is refused

Review of the check node cut, row release, streaming variable node and RECOVER
------------------------------------------------------------------------------

The changes that cut the slot latency and the recovery sequencer were reviewed
the same way before they were merged. The reviewer read the specification and
the RTL of the recovery sequencer and the core's release logic, and ran
nothing. The check node cut, the release rule for one to four phases, the
streaming variable node's spacing, the network latency of 49 cycles, the
ladder commit checks and the buffer release paths were found sound.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An abort reaching a RECOVER entry in the cycle its request is loaded
       leaves that request neither outstanding nor reserved, so after the
       entry's generation wraps, the late answer to the old request is taken
       as current and the job completes OK with another page's data.
     - critical
     - The ids a ladder stops waiting on (outstanding, loaded in that cycle,
       not answered in it) move to the reserved set at an error, a timeout
       or the end of the job.
     - host bench test ``recover abort while issuing`` (aborts timed into
       re-read issue, met in every seed run, unit verification chapter,
       Running the host testbench) and the ``bal_recovery_chk`` assertion
       that every accepted id of the epoch stays outstanding or reserved
       until answered
   * - An answer arriving after a ladder's error or timeout but before its
       record is queued is dropped while its id stays outstanding, and is then
       reserved for good, so entries leak until every RECOVER waits forever.
     - major
     - Ids move to the reserved set at the error or timeout itself, so a
       failed entry waits on nothing.
     - host bench test ``recover error pair`` (528 error and answer pairs
       cycling every entry and generation, then 40 RECOVER jobs) and
       ``recover late timeout`` (the late answer to a timed-out read while
       the failure waits for a record slot). The protocol model no longer
       fails without the check that a response's job has the request
       outstanding, because it frees the entry at the terminal status
       (verification chapter, Protocol model).
   * - An abort of a RECOVER that ended on a re-read error, while the
       completion ring is full, gives ABORTED instead of UNCORRECTABLE with
       RR_ERROR.
     - minor
     - Aborts ignore ladders that have failed or fail in the same cycle.
     - host bench test ``recover abort decided``
   * - With RR_TIMEOUT at 0 the specification let a never-answered request
       block the timeout queue.
     - minor
     - The specification states that a request accepted while RR_TIMEOUT is
       0 does not join the queue, as the RTL already did.
     - no test, because the rule only writes down what the RTL already
       did (the protocol model leaves RR_TIMEOUT = 0 out)
   * - RR_TIMEOUT of 2\ :sup:`31` or more timed out every request at once.
     - minor
     - Such a write is refused with SLVERR.
     - host bench test ``registers``
   * - Writing RR_EPOCH with its current value freed reserved ids whose
       answers still carry that epoch.
     - minor
     - A write of the current epoch is refused with SLVERR, and the rule on
       epoch values applies to every write.
     - host bench test ``registers``
   * - At a reset, buffers waiting in the release queue were not covered by
       the specification and were lost to the flash sequencer.
     - minor
     - The specification states that the sequencer takes back every buffer
       it handed out and has not seen released, and that a reset ends any
       release offer.
     - ``make model-faults`` (the sequencer's take-back at a reset removed),
       subsystem test ``recover_stale`` (the flash model takes back at its
       reset every buffer that it has not seen released)
   * - The core checker forbids a read and a write of one word in the same
       cycle, but not a read that comes before the pending write of its word,
       which an early release would cause.
     - minor
     - ``bal_core_chk`` marks every message word of an issued slot pending
       until its write and asserts that no read reaches a pending word.
     - core bench (all shapes, bit-exact against the model, with the
       assertion bound)

Where the checks run
--------------------

Continuous integration (``.ci/run``, which calls ``make ci``) runs these
checks at seed 7:

* on the small build, every unit suite, every core bench test and every
  subsystem test, in the short form (``FORM=short``), with the host bench at
  the small build's parameters only
* on the large build, the subsystem tests ``smoke_decode_hard``,
  ``dual_core``, ``decode_soft`` and ``recover_abort``
* ``make formal``, without the histogram proof ``bal_stats_hist``, so the job
  table proof named above runs in it.

So every test named in the tables runs in CI on the small build, and of the
make targets named, only ``make formal`` runs in CI. ``make model``,
``make model-faults`` and ``make fer`` run outside it. The large build's
runs of the unit suites, the core bench and the other subsystem tests, the
host bench at the large build's parameters, and the full form of the
subsystem tests run only under ``make test``. The short form runs fewer jobs
or rounds in several tests. In ``parity_errors`` it places the bit error in
every parity symbol of the shortened dc 12 code but only in every eighth
parity symbol of the nominal code and in its last two.
