Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. Each row gives the failing case, its
severity, the fix (or the reason for none) and the test or run that covers
it. A covering test marked "planned" is in the test plan but has not run on
the design yet.

Plan review
-----------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - An unwritten check-to-variable message read as the certain-zero
       message pulls every decision of a nonzero codeword to 0 in row 0 of
       iteration 1, and the frame reports OK on the all-zero word.
     - critical
     - "No message" is a flag at the variable node, which then passes the
       intrinsic. The certain-zero message is only the check node identity.
     - ``codeword`` top-level test and core test (iteration 1, zero
       corrections), model self-test
   * - The degree-1 parity symbol of an open staircase can never be
       corrected, so one error in symbol (B, Z-1) leaves the frame
       UNCORRECTABLE.
     - critical
     - Closed staircase with the wrap edge, solved with a correction term.
       A singular slot completes ABORTED INVALID.
     - core test with single errors at every parity position, galois
       checker, ``encode`` (singular slot)
   * - A fixed update delay of 4 to 8 slots against rows of 4 slots makes
       the large build's schedule no better than flooding.
     - major
     - Exactly layered schedule with two frames per core alternating rows.
       A row issues only after its frame's previous row has written back.
     - core test cycles-per-iteration measurement, FER run
   * - Shortened symbols lose their known-zero status in the variable node
       merge.
     - major
     - Per-lane known-zero flag. The variable node sends the certain-zero
       message and decides 0. Sums are kept at full width, normalized and
       only then saturated.
     - core test on a shortened slot with errors next to the shortened
       range, VNP unit bench
   * - A re-read response from before a reset, or for a reused generation,
       is taken as current, so a job completes OK with another page's data.
     - critical
     - The re-read id carries a firmware-set epoch and a generation. No id
       is reissued while a request with it may still be answered.
     - Murphi model of the re-read protocol (``make model``). With the
       epoch check or the generation check of a response removed, each on
       its own, the model finds a job decoding another page's buffer.
       Subsystem test ``recover_stale`` (late answers after a timeout and
       after a reset with a new epoch), host unit bench
       ``recover_reserved_gen`` (the generation comes round again while its
       id waits for a late answer).
   * - Aborting a loading or encoding job frees its DMA client while its
       bursts are outstanding, and the next job takes the old beats.
     - critical
     - An aborted job drains and discards the beats of transfers already
       issued before it completes ABORTED.
     - encoder unit bench (aborted jobs drain and the next job matches the
       model), ``abort_decode`` subsystem test
   * - An abort reaching a job whose outcome is decided but whose record is
       not written gives a second record.
     - major
     - Abort is ignored once the outcome is decided. The terminal status is
       set exactly once.
     - Murphi model (with the abort's guard on decided jobs removed, an
       abort sets a second terminal status), ``abort_full_ring`` top-level
       test, host unit bench ``recover_abort_decided``, job table checker
   * - The staircase chain at four steps a cycle falls below 256 bits a
       cycle for dc below 24.
     - minor
     - Look-ahead chain with constants composed per slot.
     - encoder unit bench throughput measurement (36 cycles per frame for
       dc 12, 16 and 24)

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
     - ``backpressure`` top-level test
   * - The re-read port has no release message, so the flash sequencer
       cannot tell when a read buffer may be reused.
     - critical
     - A release channel returns every buffer after its job's last read of
       it, and at once for a dropped response.
     - Murphi model (every buffer handed over has exactly one holder until
       its release, and every buffer comes back once firmware stops
       aborting and resetting. With a stale answer's release, the terminal
       status's release or the sequencer's take-back at a reset removed, the
       invariant fails), the flash model of the host unit bench, which
       fails on a buffer handed out twice or released while not held, and
       whose ``recover``, ``recover_abort`` and ``recover_error_pair`` tests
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
       complete), ``reset_traffic`` subsystem test
   * - Columns that share a bank write to it in the same cycles on
       write-back, where nothing can stall.
     - major
     - Writes of columns sharing a bank are buffered and written in turn.
       A row counts as written back after its last delayed write.
     - core test with dc 16 and Z 96
   * - The ladder and LLR tables can change under a running job.
     - major
     - Writes to an LLR table, the ladder or RR_EPOCH are refused with
       SLVERR while an accepted, unfinished job can use them, as for code
       slots.
     - host unit bench (ladder check and table refusal)

Protocol model
--------------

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
     - Murphi model (``make model``): with the issue guard on a reserved
       generation, or the move of a ladder's outstanding ids to the
       reserved set when it ends, removed, the late answer is taken by the
       next job on the entry. Subsystem test
       ``recover_stale``: a read times out, 33 held ladders then take every
       entry, the timed-out one's under its next generation, and the late
       answer must be dropped as stale. Host unit bench
       ``recover_reserved_gen``: with 31 entries held, the free entry's read
       times out, the entry serves 15 more jobs, and the 16th must wait
       until the late answer has been dropped as stale before it reissues
       the timed-out id
   * - Firmware reuses an epoch value while the flash sequencer still holds
       a request of that epoch.
     - major
     - The interface specification requires that an epoch value is not
       reused while the sequencer may hold a request carrying it.
     - Murphi model (reset is only taken when no message of the next epoch
       is in flight). The model resets twice, and with that guard removed an
       answer of a reused epoch is taken as current (``make model-faults``).
       Its directed tests are the subsystem test ``recover_stale``, in which answers of the old epoch arrive after a
       reset and a new epoch and must be dropped as stale, and the host unit
       bench register test, in which a write of the current epoch is refused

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
     - host unit bench ``recover_abort_issue`` (aborts timed into re-read
       issue, reached 18 to 25 times in 40 rounds with every seed run: 1 to 5
       and 7 small, 1 and 7 large) and the ``bal_recovery_chk`` assertion that every
       accepted id of the epoch stays outstanding or reserved until answered
   * - An answer arriving after a ladder's error or timeout but before its
       record is queued is dropped while its id stays outstanding, and is then
       reserved for good, so entries leak until every RECOVER waits forever.
     - major
     - Ids move to the reserved set at the error or timeout itself, so a
       failed entry waits on nothing.
     - host unit bench ``recover_error_pair`` (528 error and answer pairs
       cycling every entry and generation, then 40 RECOVER jobs) and
       ``recover_late_timeout`` (the late answer to a timed-out read while
       the failure waits for a record slot). The Murphi model, with the
       check that a response's job has the request outstanding removed,
       sets a second terminal status in that case.
   * - An abort of a RECOVER that ended on a re-read error, while the
       completion ring is full, gives ABORTED instead of UNCORRECTABLE with
       RR_ERROR.
     - minor
     - Aborts ignore ladders that have failed or fail in the same cycle.
     - host unit bench ``recover_abort_decided``
   * - With RR_TIMEOUT at 0 the specification let a never-answered request
       block the timeout queue.
     - minor
     - The specification states that a request accepted while RR_TIMEOUT is
       0 does not join the queue, as the RTL already did.
     - specification only
   * - RR_TIMEOUT of 2\ :sup:`31` or more timed out every request at once.
     - minor
     - Such a write is refused with SLVERR.
     - host unit bench register test
   * - Writing RR_EPOCH with its current value freed reserved ids whose
       answers still carry that epoch.
     - minor
     - A write of the current epoch is refused with SLVERR, and the rule on
       epoch values applies to every write.
     - host unit bench register test
   * - At a reset, buffers waiting in the release queue were not covered by
       the specification and were lost to the flash sequencer.
     - minor
     - The specification states that the sequencer takes back every buffer
       it handed out and has not seen released, and that a reset ends any
       release offer.
     - specification only
   * - The core checker forbids a read and a write of one word in the same
       cycle, but not a read that comes before the pending write of its word,
       which an early release would cause.
     - minor
     - ``bal_core_chk`` marks every message word of an issued slot pending
       until its write and asserts that no read reaches a pending word.
     - core bench (all shapes, bit-exact against the model, with the
       assertion bound)
