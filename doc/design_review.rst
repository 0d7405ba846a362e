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
     - Murphi model of the re-read protocol (``make model``), planned
       top-level tests once the recovery sequencer exists
   * - Aborting a loading or encoding job frees its DMA client while its
       bursts are outstanding, and the next job takes the old beats.
     - critical
     - An aborted job drains and discards the beats of transfers already
       issued before it completes ABORTED.
     - ``abort_decode`` top-level test, encoder unit bench (planned)
   * - An abort reaching a job whose outcome is decided but whose record is
       not written gives a second record.
     - major
     - Abort is ignored once the outcome is decided. The terminal status is
       set exactly once.
     - Murphi model, ``abort_full_ring`` top-level test, job table checker
   * - The staircase chain at four steps a cycle falls below 256 bits a
       cycle for dc below 24.
     - minor
     - Look-ahead chain with constants composed per slot.
     - encoder unit bench throughput measurement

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
     - ``backpressure`` top-level test (planned)
   * - The re-read port has no release message, so the flash sequencer
       cannot tell when a read buffer may be reused.
     - critical
     - A release channel returns every buffer after its job's last read of
       it, and at once for a dropped response.
     - Murphi model (buffer ownership), flash model checks (planned)
   * - New AXI bursts can start after firmware has read the idle bit and
       before reset arrives.
     - critical
     - A halt control stops new bursts and re-read requests. Idle is
       reported only when halted and drained, and the reset sequence
       requires it.
     - ``reset_traffic`` top-level test (planned), DMA unit bench
   * - Columns that share a bank write to it in the same cycles on
       write-back, where nothing can stall.
     - major
     - Writes of columns sharing a bank are buffered and written in turn.
       A row counts as written back after its last delayed write.
     - core test with dc 16 and Z 96
   * - The ladder and LLR tables can change under a running job.
     - major
     - Not built yet. The rule is to refuse writes to tables that an
       accepted, unfinished job can use, as for code slots.
     - planned
