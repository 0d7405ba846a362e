Unit verification
=================

The check node processor, the variable node lane and the symbol LLR
generator each have a testbench of their own, because their results are
hard to trace from the subsystem ports. Every testbench drives the unit by
its port contract in the microarchitecture chapter and compares each output
with the C reference model over DPI. The model is written from the algorithm
chapter alone, and the testbenches never read the RTL.

Reference model
---------------

The model is a plain C library in ``dv/model``. You can build it with any
C11 compiler and without Verilator.

======================  ==============================================================
File                    Contents
======================  ==============================================================
bal_model.h             API shared with the subsystem testbench
bal_model_gf.c          GF(64) multiply, inverse, divide and power
bal_model_cnp.c         streams, ECN, pre-sort, forward-backward network, output
bal_model_vnp.c         symbol LLRs and the variable node merge
bal_model_code.c        code geometry, packing, staircase condition, syndrome weight
bal_model_encode.c      closed-staircase encoder
bal_model_decode.c      read combining and the fixed-point layered decoder
bal_model_float.c       floating-point layered EMS reference decoder
bal_model_dpi.c         DPI-C wrappers on flat ``int`` arrays
bal_model_dpi_pkg.sv    SystemVerilog import declarations for the wrappers
bal_model_test.c        self-test
======================  ==============================================================

A message crosses DPI as two flat ``int`` arrays, with couple n of input k
at index 16k + n in both builds. A code slot crosses as 99 words, in the
order of ``bal_code_t``. Frames and user data cross as one byte per ``int``.

The self-test checks properties that the model could get wrong, not values
copied from the model itself:

=============================  ==================================================================
Area                           Checks
=============================  ==================================================================
GF(64)                         exhaustive field axioms, inverses, alpha^6 = alpha + 1, order 63
Symbol LLRs                    every hard pattern, zero magnitudes, -32, against an enumeration
Variable node                  two worked examples (ties, normalize before saturate), known zero,
                               no message, validity of 20,000 random outputs
ECN                            a worked example, CZ pass-through, and 20,000 random cases whose
                               valid positions must be a prefix of the kept cells of a second
                               implementation that sorts every examined cell, with every gap
                               repeating the LLR before it at symbol 0
Check node                     output invariants, parity, first symbol of every output, pre-sort
                               order, CZ input couples ignored, two live inputs exchange their
                               messages, padding with the smallest unused symbols
Encoder                        zero syndrome on six code shapes, systematic copy, zero tail bits,
                               one symbol error gives two failed checks, singular slots refused
Decoder                        codewords converge in iteration 1 with no corrections, single
                               errors at every parity position and the last information symbol,
                               fixed and floating point agree on frames with a few bit errors,
                               random frames end UNCORRECTABLE at the limit, read combining
=============================  ==================================================================

The GF checker ``dv/scripts/bal_gf_check.py`` builds the model as a shared
library and compares it with the galois package. It checks the multiply,
inverse and divide tables, and for every slot in ``dv/tests/cases/codes.txt``
it builds H from the code definition, compares the rank of the staircase
columns with ``bal_code_singular``, checks that encoded frames have zero
syndrome under H, and checks ``bal_syndrome_weight`` against H on random and
corrupted words. The list holds the nominal code, dc 12 with Z = 128, dc 16
with Z = 96, two shortened codes and two singular slots (rho = 1, and rho of
order 3 with Z = 48).

Unit testbenches
----------------

Every testbench drives random data on every input that the contract marks
as unused, so a unit that reads a value outside its valid cycle fails. Each
one measures its latency from the first result, fails if any later result
arrives with a different latency or if the measured value differs from the
unit's ``LATENCY``, and fails on any output while reset is asserted. Reset is
asserted asynchronously in mid-traffic at random points, and the next input
is presented in the first cycle after reset ends. The invariants of every
output message (first LLR 0, sorted, distinct symbols) are checked directly
as well as by comparison with the model.

==================  ====================================================================
Testbench           Stimulus
==================  ====================================================================
bal_cnp_tb          dc 12, 16, 20 and 24 with the other inputs CZ, CZ inputs inside dc
                    carrying arbitrary couples, ties between second LLRs, many LLRs at 63,
                    all LLRs 0, steep and flat messages, identical inputs, two live inputs,
                    identical weighted inputs in the multiples of 4 (forcing padding),
                    checks every T cycles and with random gaps
bal_vnp_tb          channel-like intrinsics, no message with junk C2V, known zero with junk
                    on both inputs, offsets 0 to 63, sums far above 63, ties by symbol,
                    equal and disjoint symbol sets, C2V tails at 63
bal_llr_gen_tb      all 64 hard patterns in each of seven kinds (equal magnitudes, ties,
                    saturation, zeros, -32, small values, random), one beat a cycle and
                    with idle cycles
==================  ====================================================================

The check node testbench compares all NM couples of all 24 outputs and the
parity. It also prints the throughput over 200 back-to-back checks and fails
unless the results come exactly one every T cycles. The padding style must
produce at least one padded couple, or the test fails.

Running
-------

Each testbench has a ``run.sh`` that takes the build (NM 16 or 12), the seed
and an optional build directory. It compiles the model with gcc, builds the
testbench with Verilator (``--binary --timing --assert``, random initial
state), prints progress, ends with a line of the form ``N passed, N failed``
and exits non-zero on any failure. A missing RTL file counts as a failure.
When the testbench does not build, the script prints a line that begins with
``BUILD FAILED`` and exits with status 3, so that the mutant runner can tell
a fault that does not compile from one that the testbench catches. The run
scripts of the DMA, host and encoder testbenches do the same.

.. code-block:: text

   dv/unit/cnp/run.sh BUILD=large SEED=7
   dv/unit/vnp/run.sh BUILD=small SEED=3 build/unit/vnp_small
   dv/unit/llr_gen/run.sh BUILD=large SEED=4

   gcc -std=c11 -O2 -o build/bal_model_test dv/model/bal_model_*.c -lm
   build/bal_model_test 1

   python3 dv/scripts/bal_gf_check.py --seed 1

Results
-------

=================  ======  =========================  ==========================
Testbench          Build   Measured latency (cycles)  Result
=================  ======  =========================  ==========================
bal_cnp_tb         large   58                         2,000 checks, all pass
bal_cnp_tb         small   58                         2,003 checks, all pass
bal_vnp_tb         large   19                         4,464 checks, all pass
bal_vnp_tb         small   15                         4,467 checks, all pass
bal_llr_gen_tb     large   10                         6,150 beats, all pass
bal_llr_gen_tb     small   10                         6,148 beats, all pass
bal_gf_check.py    both    not applicable             141 checks, all pass
=================  ======  =========================  ==========================

These figures come from the ``run.sh`` of each testbench with seeds 7, 5
and 4 in the large build and 2, 3 and 3 in the small build. ``make test
TEST=cnp``, ``vnp``, ``llr_gen`` and ``gf_check`` run the same scripts with
the seed of ``SEED``. Each testbench counts only the results it compared, so
inputs lost to a reset in mid-traffic are not in the totals.

The check node sustains one check every T cycles in both builds.

The model self-test passes with seeds 1 and 2 (868,213 and 868,024
checks). Every single symbol error in a parity position is corrected, and
the fixed-point and floating-point decoders agree on all 30 frames with a
few bit errors.

Host testbench
--------------

The host units are verified together in ``dv/unit/host``, because their
work is a protocol between them: ``bal_regs`` (with the code staging, LLR
and ladder tables), ``bal_ring_fetch``, ``bal_job_table``, ``bal_recovery``,
``bal_cpl_writer``, ``bal_stats`` and ``bal_code_table``, with the bound
checkers of these units built in. Tasks play firmware. They write registers
over AXI4-Lite, place descriptors in the submission rings, ring doorbells and
read the completion ring. Models stand in for everything else.

=====================  ================================================================
Model                  Behaviour
=====================  ================================================================
descriptor fetch       DMA read client 0, random ready and latency, error responses in
                       an armed address range
completion write       DMA write client 0, random ready and latency, error responses in
                       an armed address range
decode cores, encoder  up to four jobs each, random ready, each result 10 to 120 cycles
                       after the job, an abort ignored within three cycles of the result
flash sequencer        answers in any order 1 to 60 cycles after the request, planned
                       error and late reads, stale answers of another epoch, random
                       ready on the request and release channels, a check that every
                       buffer is released once and only while held
=====================  ================================================================

The bench plans each job's result when it places the descriptor, so every
dispatch is checked against its descriptor and every record against the
plan and the ladder, never against the design. The statistics registers are
checked against counts that the bench keeps from the records and results it
has seen.

============================  ================================================================
Test                          What it checks
============================  ================================================================
registers                     reset values, address decoding, refusals, partial strobes, the
                              RR_EPOCH and RR_TIMEOUT refusals, LLR table sign extension, an
                              access in the first cycle after reset
slots                         code slot staging, commit checks and clear
traffic                       mixed opcodes over four rings, invalid descriptors among them
weights                       weighted round-robin visits and burst sizes
slot busy                     SLOT_COMMIT refused while a job names the slot
abort                         aborts by tag of queued and running jobs
fetch error                   a descriptor fetch error stops its ring until restarted
completion error              a completion write error holds the record until retried
coalescing                    the interrupt by count and by time
statistics                    every counter, and a clear in mid-traffic
resize                        ring sizes rewritten while fetching is enabled
ladder                        ladder staging, commit checks and read-back
recover                       150 random ladders with errors, timeouts and stale answers, and
                              table refusals while RECOVER jobs are in the table
recover abort                 aborts of ladders waiting on re-reads or queued behind them
recover abort while issuing   aborts that end a ladder as its next request is loaded
recover error pair            an answer in the cycle after a re-read error, through every id
recover abort decided         an abort of a failed ladder whose record waits on a full ring
recover offer held            ladders that become ready while core 0 keeps a job offered
recover slow head             one entry taken 17 times behind a slow answer
recover alias                 an old timeout-queue item must not time out a later take
recover reserved generation   a timed-out id holds back its generation until its late answer
recover late timeout          the late answer to a timed-out read, arriving while the ladder's
                              failure waits for a record slot on a full completion ring, is
                              dropped as stale, counted in RR_STALE and released, and the one
                              record reports RR_TIMEOUT
recover halt                  HALT set while a request is offered and nine more wait: IDLE stays
                              clear, the offered request goes, no other is offered, IDLE is
                              then set, and the nine follow once HALT is cleared
recover reserved at reset     an id reserved at a reset is taken again after it under its
                              generation, and the held answer of the old epoch is dropped
completion ring set late      two to four ENCODE and invalid descriptors run to their end while
                              CQ_SIZE is 0, and CQ_BASE_LO, CQ_BASE_HI and CQ_SIZE are then
                              written once each, for rings of 2 to 16 entries: no completion
                              write before the ring is configured, OKAY to every write, exactly
                              one record per job in the new ring with its tag and status, and
                              an empty job table
completion ring resize irq    CQ_SIZE written with 1 to 4 once every record of a ring of 2 to 16
                              entries has been acknowledged, with CQ_TAIL from 0 to 4: ``irq``
                              stays low in every cycle from the write to 40 cycles after its
                              effect cycle, IRQ_STATUS.CPL reads 0 in back-to-back reads over
                              the same span, CQ_HEAD and CQ_TAIL read 0, and a record in the new
                              ring raises ``irq``
recover timeout shortened     RR_TIMEOUT shortened (400 to 100, 300 to 50, 600 to 200, 500 to
                              20) between the acceptance of two reads that are never answered,
                              the second job taken into the job table after the effect cycle
                              and its read accepted 15 to 60 cycles after it: both
                              jobs complete UNCORRECTABLE with RR_TIMEOUT at rung 0, no record
                              comes before the first read can time out and both come within
                              its timeout, S and a record margin, no bound checker fails, and
                              the late answers are counted in RR_STALE and released
order error clear             an ERR_STATUS clear of CPL with a completion write error moved
                              from three cycles before to two after the write's handshake, as
                              seen on ``cpl_regs_error``: the bit reads 1 when the error is in
                              the effect cycle or later and 0 when it is earlier, and both
                              cases must occur
order idle restart            SQ_ERROR and CQ_ERROR written with 1 while nothing is stopped,
                              idle and then among 24 jobs: OKAY, nothing changes, and every
                              job is fetched and recorded once
order timeout write           RR_TIMEOUT written from 0 to 50 and from 50 to 0 with the only
                              request accepted in the effect cycle or the cycle after it: the
                              request times out exactly when its value is 50
order head past tail          CQ_HEAD written three past CQ_TAIL on an eight-entry ring: it
                              reads back as written, IRQ_STATUS.CPL is set with no new record,
                              two records are written and the third waits for the next
                              CQ_HEAD write
order abort accept            an ABORT write for the tag of one descriptor, whose acceptance is
                              moved from two cycles before the write's handshake to the
                              effect cycle: a descriptor accepted up to the handshake completes
                              ABORTED and is never dispatched, and one offered in the effect
                              cycle is accepted no earlier than the response and runs normally
order recover accept          LADDER_COMMIT and RR_EPOCH writes with a RECOVER descriptor
                              accepted two or one cycles before the handshake, in it, or
                              offered in the effect cycle: the write is refused with cause 4
                              and the job runs the old ladder and epoch when the job was
                              accepted up to the handshake, and otherwise the write is taken
                              and the job runs rung 1 with the new ladder's three reads or
                              requests with the new epoch
order timeout answer          read 1 of a rung times out while read 2 of the same job is
                              answered, one trial for each cycle from four before RR_TIMEOUT to
                              eleven after it: an answer below RR_TIMEOUT is taken and one past
                              RR_TIMEOUT + 8 is stale, taken and stale answers are split by one
                              cut, the last answer taken delays the timeout's failure offer
                              against the other trials, a taken answer's buffer is released
                              after the failure, and every record has RR_TIMEOUT
order enable burst            ENABLE cleared with the first of three bursts of ring 0 ending
                              from eleven cycles before the handshake to two after it: a burst
                              in flight in the effect cycle is the last one, otherwise at most
                              one more is offered, every burst offered runs to its end, HEAD
                              moves past its descriptors and they run once ENABLE is set
order error cycles            ERR_STATUS.FETCH cleared, SQ_ERROR written to a running ring and
                              CQ_ERROR written to a running writer with a new error of the cause
                              reported from the handshake cycle to the cycle after the effect
                              cycle: FETCH reads 1 and IRQ_STATUS.ERR is set when the error is in
                              the effect cycle or later, the ring is restarted and the record
                              retried at its entry when the error is in the effect cycle or
                              earlier, a later error leaves the ring stopped or the writer
                              stalled, and ERR_STATUS keeps the cause
order error timeout           read 2 of a rung answered with an error from two cycles before to
                              two after the last cycle in which ``order timeout answer`` saw a
                              good answer taken, while read 1 times out: the failure offer and
                              the record carry RR_ERROR up to that cycle and RR_TIMEOUT after
                              it, and an error answer that loses is counted in RR_STALE
order release full            24 stale answers with buffers while ``rr_rel_ready`` is low:
                              ``rr_rsp_ready`` stays high until 16 are taken and then low,
                              nothing is released meanwhile, and every buffer is released once
                              after ``rr_rel_ready`` returns
order head landing            CQ_HEAD written up to the records read while the next record's
                              CQ_TAIL move is made from the cycle before the handshake to two
                              after the effect cycle: IRQ_STATUS.CPL and ``irq`` are set after
                              every trial, and ``irq`` never falls when the move is made
                              before the effect cycle
order statistics clear        STAT_CLEAR written with a record's CQ_TAIL move made from the
                              handshake cycle to two after the effect cycle: STAT_OK and the
                              ZERO_TO_ONE sum count the record when the move is in the effect
                              cycle or later, and read 0 when it is earlier
order statistics read         STAT_OK read with a record's CQ_TAIL move made from six cycles
                              before the address handshake to the cycle after it: a move four
                              or more cycles before is seen, one in the cycle after is not,
                              and every seen move comes before every unseen one
order doorbell fetch          SQ_TAIL written as ring 0's second burst is offered, from the
                              handshake cycle to six cycles after the effect cycle: a burst
                              offered by the effect cycle carries only the old tail's two
                              descriptors, and all 13 are fetched, accepted and recorded once
order entries held            a RECOVER job placed while 32 ladders hold every waiting entry,
                              with RR_TIMEOUT at 200: no request and no record for 1,000
                              cycles, then a request on the entry that the first answered
                              holder frees, and an OK record
order read write              a write and a read of COAL_TIME offered together, the read from
                              four cycles before the write to six after it, with either
                              response held for six cycles: one response each, OKAY, the old
                              value for a read answered before the write is taken, the new
                              value for a read taken after the write's response and one of the
                              two otherwise. A read of another register, or of one whose write
                              is refused (RR_TIMEOUT of 2\ :sup:`31` or more, a partial
                              strobe), in or next to the write's cycle returns that register's
                              own value
order write pair              writes offered back to back with their responses held: two writes
                              of COAL_TIME, one of them refused, four LLR table words, and
                              STG_GEOMETRY and SLOT_COMMIT in both orders. Responses come in the
                              order of the writes, the later write of a register wins, and a
                              commit is checked against the staging written before it only
order full table              64 jobs held in the job table and a doorbell for twelve more on a
                              ring of weight 8: no fetch request for 500 cycles, STATUS.JOBS 64,
                              and after aborts of queued jobs that free one, three and eight
                              entries, the descriptors fetched never exceed the entries freed,
                              JOBS never exceeds 64 and every job is recorded once
order doorbell stopped        SQ_TAIL written on a ring stopped by a fetch error: OKAY, read back,
                              nothing fetched from the ring for 400 cycles, HEAD and STOPPED kept,
                              and after SQ_ERROR every descriptor from HEAD runs once
order slot accept             SLOT_COMMIT with CLEAR for the slot of a descriptor accepted from two
                              cycles before the write's handshake to two after it: refused with
                              the slot kept and the job run when accepted up to the handshake,
                              no acceptance in the effect cycle, and otherwise the slot cleared
                              and the job ABORTED with INVALID and never dispatched
order table accept            the same with a write to the LLR table of a DECODE_SOFT descriptor:
                              refused and the old word kept, or taken and the new word read back
order halt request            HALT set as a RECOVER job's first request comes up, with the offer
                              aimed from one cycle before the write's handshake to four after
                              it: no request rises after the cycle after the effect cycle while
                              HALT is set, an offered request is accepted while HALT is set, an
                              offer aimed later is held back in some trial, and it follows once
                              HALT is cleared
order weight visit            SQ_WEIGHT of ring 0 written while the first fetch of a visit of 12
                              is held at its last beat: with 2 the visit still fetches 12, ring
                              2's visit follows and the later visits of ring 0 fetch at most 2
                              at a time, with 0 the visit ends with the held fetch, ring 2 is
                              fetched and ring 0's HEAD stays at 8 until its weight is set again
order weight zero             SQ_WEIGHT of ring 0 written to 0 and back to 1 while a fetch of
                              a visit of 16 or 24 waits for its data, while its descriptors
                              wait for the job table behind held completion writes, and with
                              the effect cycle moved from the last beat of the visit's first
                              fetch to the cycle after the next request is offered: the visit
                              ends with the fetches started by the effect cycle, ring 1 has
                              the next visit, ring 0's later visits fetch one descriptor each,
                              and every descriptor is accepted and recorded once
order ladder offer            a ladder ended by an error answer to read 1 of rung 1 while read 2
                              is offered and not taken: the request stays offered with its fields
                              for 1,500 cycles, the record has RR_ERROR at rung 1, and read 2's
                              answer, once the request is taken, is counted in RR_STALE and its
                              buffer released
order two ladders             two RECOVER jobs in 13 placed trials. B's acceptance is placed against
                              the result of A's rung 0 so that B's read 0 and A's read 1 fall due
                              from six cycles apart to one cycle, and A's last result, B's error
                              answer to read 2 of rung 1 and a stale answer are placed from six
                              cycles apart to one cycle. A measuring trial and the swept trials
                              after the placed ones hold ``rr_rel_ready`` high. The measuring trial
                              gives the cycles from A's last result and B's error answer to each of
                              the job's releases and from the stale answer's handshake to its
                              release, and the swept trials move the stale release across each
                              job's release pass, one cycle a trial, from the cycle before the
                              pass to the cycle after it. In every trial each read is requested
                              once and in read order, every buffer is released once and after its
                              job's end, the error answer's never, each job has one record and
                              RR_STALE counts the stale answer. Either job's read must have gone
                              first in some trial, A's last result must have met B's error answer
                              and the stale answer in one cycle, and the stale release must have
                              fallen due in the cycle of each of the five held buffers' releases
order ring resize             SQ_BASE_LO, SQ_BASE_HI and SQ_SIZE written while ring 0's fetch is
                              held at its last beat are refused and change nothing. SQ_SIZE is
                              then written from three cycles before the last beat to two after
                              the later of the acceptance and the HEAD move: refused when the
                              effect cycle is at or before the last beat, taken when it follows
                              both, either in between, HEAD and TAIL 0 after a taken write, and
                              the descriptor runs once
order answer reverse          reads 1 to 3 of rung 1 answered in reverse and two other orders, in
                              consecutive cycles and spread out, and two jobs with the later job's
                              answers first: each attempt is dispatched after its last answer with
                              every read's buffer in its place, ends OK, and releases each buffer
                              once after its result, with no stale answer
order abort answer            ABORT written for a ladder waiting on reads 1 and 2 of rung 1, with
                              read 1 answered from four cycles before the abort handshake to eight
                              after it: the record is ABORTED at rung 1, an answer after the abort
                              response is stale, one before it is taken or stale, and every buffer
                              is released once. Answers before the handshake and after the
                              response must both occur
order head timer              CQ_HEAD written to leave one of two records unacknowledged, with the
                              effect cycle from seven cycles before to one after the cycle in
                              which ``irq`` rose without the write (COAL_TIME 200, COAL_COUNT 100):
                              ``irq`` is low from four cycles after the effect cycle to COAL_TIME
                              cycles after it and high within five cycles more, and trials with
                              ``irq`` risen before the write took effect and trials without must
                              both occur
order coalescing write        COAL_TIME raised from 200 to 300 with one record unacknowledged, the
                              effect cycle placed as in ``order head timer``: ``irq`` is low from
                              four cycles after the effect cycle until 300 cycles after the
                              record's CQ_TAIL move and high within five cycles more, so the timer
                              keeps counting. COAL_COUNT lowered from 100 to 1 raises ``irq``
                              within four cycles after the effect cycle and not before it
order reset access            a reset in mid-traffic after HALT and IDLE, with a write and a read
                              taken and their responses held: neither is answered, no port takes
                              or offers a transfer in reset and in the first cycle after it, and a
                              write and a read offered from that first cycle and held until taken
                              are answered, the read with the reset value of COAL_COUNT and the
                              write taking effect
register readback             ring, interrupt enable and staging registers, HI counter words
reset                         the reset sequence in mid-traffic, reset values, then traffic
                              and a full completion ring
============================  ================================================================

Aborts during re-read issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The case that this test must reach is an abort that ends a ladder in the cycle
in which ``bal_recovery`` loads that ladder's next request. An abort written
after a random wait rarely meets it. With waits of 10 to 400 cycles, seeds 2
and 3 met it in none of 40 rounds. Each round therefore places 24 RECOVER jobs
with two tags, and the flash model holds back one offered request of a ladder
with the tag to be aborted whose rung still has a read to request, drawn at
random among the first four such requests. The test then writes ABORT. The
flash model keeps ``rr_req_ready`` low until the job table ends that ladder on
``job_table_recovery_end``, and takes the request in that cycle in half of the
rounds and one or two cycles later in the others, so the sequencer loads the
next request in the cycle of the end or just after it. A held request is let go
after 400 cycles in any case.

The bench counts the cycles in which the sequencer loads a request for an entry
that ``job_table_recovery_end`` ends in the same cycle, and the test fails when
no round met one. The count reads two signals inside ``bal_recovery``
(``req_load`` and ``issue_pick``). They are the bench's only look inside a
unit, and only this count uses them.

Ready attempts behind a held offer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job offered to a core stays offered until the core takes it, and a core
raises ready only while it has a free load buffer, so an offer can wait as
long as the core is full. The ladder bound of the interface specification
gives the sequencer S = 32 cycles from a rung's last answer to its attempt
joining the dispatch queue, and no environment term for the cores in that
span. The test arms the model of core 0 to keep the next job offered to it
without taking it, and then runs six one-read ladders for 600 cycles. The
bench times each attempt from the acceptance of its last answer on
``rr_rsp`` to its transfer on the ready channel from ``bal_recovery`` to
``bal_job_table``. The test fails unless all six attempts join within
32 cycles and core 0's offer is still waiting at the end. The bench also
prints the longest such time over the whole run, and how many jobs core 1
took during the 600 cycles. That count is not checked, because the
specification does not say whether the job table may offer core 1 a job
while core 0's offer waits. In the large build it was 0 with seeds 1 and 7.
A fault that holds ready attempts back while core 0 is offered a job fails
this test (section Deliberate test bugs in the job table below).

Ordering tests at exact cycles
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The ``order`` tests drive two requests into one cycle through the bench's
own drivers and the unit ports, without ``force``. A test offers its
register write from a chosen cycle, takes the response in the cycle it is
offered and logs the unit ports at every falling edge. The handshake cycle
is the cycle in which the write's address and data are both taken, and the
effect cycle is the one after it. The models have exact modes: the fetch
model takes a burst request only in the cycles a test gives and holds a
burst's last beat until a given cycle, the completion model answers a record
write in a given cycle, and the flash model answers a read in its due cycle.
Each test first measures the cycles from the model's event to the port it
aims at (the last beat to the acceptance on ``job_table_fetch_desc_ready``, the
failing last beat to ``fetch_regs_error``, the failing write response to
``cpl_regs_error``, the last beat to the next burst offer, a record's write
response to the move on ``cpl_regs_tail``, a job's end or a stale answer to its
releases on ``rr_rel_*``), and then places the event so that
it lands in the aimed cycle. Every trial is judged by the cycles that were
seen, and a test fails when a meeting that it aims at was never reached. The
first five tests lengthened the small build's run with seed 7 from 251,098 to
271,066 cycles and its simulation from 10.7 CPU-seconds to 11.4 and 13.1 in
two runs on a loaded machine. The seven
tests added after them (``order error timeout`` to ``order entries held``)
lengthen the run with seed 7 from 271,066 to 284,695 cycles in the small build
and from 249,520 to 261,772 in the large build. In runs of the two binaries
side by side on a loaded machine, the simulation took 12.6 and 12.3
CPU-seconds before them and 13.5 and 13.3 after them in the small build, and
12.2 and 11.9 before and 13.2 and 13.0 after in the large build.
The five tests from ``order halt request`` to ``order ring resize`` were
added later. With them the whole run with seed 7 in the small build took
304,012 cycles and 13.3 CPU-seconds of simulation. They have not run in the
large build.

The tests from ``order answer reverse`` to ``order reset access`` and the
placed trials of ``order two ladders`` were added later. With them and the
three completion ring and timeout tests, the whole run with seed 7 passed
in both builds, 121,828 checks in 347,657 cycles and 24.2 CPU-seconds of
simulation in the small build and 122,775 checks in 326,059 cycles in the
large build. Their planted faults were run in the small build (section
Deliberate test bugs of the ordering tests). One fault survived the placed
trials of ``order two ladders``, and two others stopped the run before the
test they aim at. The swept trials of ``order two ladders`` were added
after those runs to reach the meeting that the surviving fault needs, and
they catch it. With
them the host bench alone passed with seed 7, 122,698 checks in 354,357
cycles and 25.4 CPU-seconds of simulation in the small build and 123,652
checks in 332,308 cycles and 20.3 CPU-seconds in the large build. With
``order visit empty`` added as well, it passed with 123,498 checks in
358,030 cycles and 21.0 CPU-seconds (small) and 124,522 checks in 336,511
cycles and 22.6 CPU-seconds (large). ``order weight zero`` fails on the
fetcher of that revision, which did not end a visit on a weight 0 written
during a fetch. With a fetcher that does, the bench passed with 127,719 checks
in 369,957 cycles (small) and 128,670 checks in 347,926 cycles (large). In two
runs of each binary on a loaded machine, the simulation took 26.5 to 27.3
CPU-seconds before the test and 27.2 to 27.8 after it in the small build, and
26.2 to 26.5 before and 26.8 to 27.7 after in the large build. The
tests fail when a case that they aim at is never reached: both request
orders, the two meetings at the jobs' ends and a stale release due in the
cycle of each held buffer's release in ``order two ladders``, an answer
before the abort handshake and one after its response in ``order abort
answer``, both ends of each sweep of ``order abort timeout``, and trials
with the coalescing timer first and with the write first in ``order head
timer`` and ``order coalescing write``. Besides the models' exact modes
above, the unit model can hold a descriptor's result until a given cycle,
and the flash model can hold every answer until the test gives its cycle
and can hold ``rr_rel_ready`` high. ``order reset access``
drives the units' reset without the subsystem's reset synchronizer, so it
checks the first cycle after the reset only, and the three cycles of the
interface specification are checked at the subsystem ports by every
subsystem test.

The table below gives, for each row of the Ordering table of the interface
specification that these tests share with the host units, the tests that
check it and how. A row is named only where the checking code of the test
was read. Besides the one-at-a-time calls, the bench's AXI4-Lite master can
offer a write and a read from chosen cycles on their own channels, each
with its response held for a given number of cycles, and can offer writes
back to back while it holds their responses. In the design the slave took a
second write only after the first write's response had been taken, so no
test had two writes taken at once. A read was taken in the cycle of a
write's handshake and in every cycle around it, and it returned the old
value up to that cycle and the new one from the cycle after it.

====================================  ==========================  ==================================================
Requests that meet                    Tests                       What is checked
====================================  ==========================  ==================================================
register read and write               ``order read write``        one response each, old or new value, old before
                                                                  the write is taken, new after its response, and
                                                                  the own value of another or a refused register
two register writes                   ``order write pair``        responses in the order of the writes, the later
                                                                  write wins, a commit sees the staging before it
                                                                  only. The slave took one write at a time
HALT set and a new re-read request    ``order halt request``,     no offer after the cycle after the effect cycle,
                                      ``recover halt``,           an offered request accepted, one aimed later held
                                      ``halt_bursts``             back. ``recover halt``: no other request for 1,000
                                      (subsystem)                 cycles. ``halt_bursts`` checks the AXI addresses
ERR_STATUS clear and a new error      ``order error clear``,      CPL and FETCH read 1 after a clear whose effect
                                      ``order error cycles``      cycle or a later one holds the error and 0 after an
                                                                  earlier error, IRQ_STATUS.ERR follows FETCH
ENABLE cleared and a fetch burst      ``order enable burst``      at most one burst offered after the effect cycle,
                                                                  none behind a burst in flight in it, and every
                                                                  burst runs to its end with its descriptors accepted
doorbell and a fetch decision on one  ``order doorbell fetch``    a burst offered by the effect cycle carries the old
ring                                                              tail, and nothing is skipped or fetched twice
doorbell on a stopped ring            ``order doorbell stopped``  a doorbell after the stop is answered OKAY and
                                      ``slverr_desc``             fetched only after the restart, from HEAD, once.
                                      (subsystem)                 ``slverr_desc`` also restarts a failing ring
SQ_ERROR write while the ring is not  ``order idle restart``,     OKAY and no change, an error in the effect cycle or
stopped                               ``order error cycles``      before is restarted and a later one stops the ring
SQ_BASE or SQ_SIZE and a fetch        ``order ring resize``,      refused with a fetch held at its last beat or an
                                      ``registers``, ``resize``   effect cycle up to that beat, taken after the
                                                                  acceptance and HEAD move. ``registers``: refused
                                                                  with three descriptors not fetched
SQ_WEIGHT write and a visit of that   ``order weight visit``,     the visit keeps its count of 12 after a write of 2,
ring                                  ``order visit empty``,      later visits fetch 2, and weight 0 ends the visit.
                                      ``order weight zero``       ``order visit empty``: a visit that ran its ring
                                                                  empty or met weight 0 ends, so the next one has
                                                                  the weight written since (16 with ENABLE clear, 1
                                                                  while empty, 3 after 0) and keeps 16 through a
                                                                  write of 1 after its first descriptor. Every fetch
                                                                  is judged at its request for ring order, entry and
                                                                  size against the rest of its visit's count, and it
                                                                  starts no earlier than the acceptance of the
                                                                  previous fetch's last descriptor.
                                                                  ``order weight zero``: weight 0 and then 1 written
                                                                  while a fetch waits for its data, while its
                                                                  descriptors wait for the job table and around the
                                                                  next request. The visit ends with the fetches
                                                                  started by the effect cycle, and ring 1 has the
                                                                  next visit
descriptors and a full job table      ``order full table``        no fetch request while 64 jobs are held, and the
                                                                  descriptors fetched never exceed the entries freed
slot write and a job naming the slot  ``order slot accept``,      refused for a job accepted up to the handshake,
                                      ``slot busy``,              no acceptance in the effect cycle, a later job
                                      ``slot_busy`` (subsystem)   validated against the cleared slot
LLR table write and a job naming it   ``order table accept``,     refused for a job accepted up to the handshake, no
                                      ``recover``                 acceptance in the effect cycle, taken otherwise
ladder commit and a RECOVER job       ``order recover accept``    cause 4 for a RECOVER accepted up to the handshake,
                                                                  the new ladder for one offered in the effect cycle
RR_EPOCH write and a RECOVER job      ``order recover accept``    as for the ladder commit, with the epoch of the
                                                                  requests
abort and a descriptor acceptance     ``order abort accept``      accepted up to the handshake is aborted, offered in
                                                                  the effect cycle is accepted after the response
abort and a re-read response          ``order abort answer``      an answer after the abort response stale, one
                                                                  before it taken or stale, ABORTED, every buffer
                                                                  released once, answers before the handshake and
                                                                  after the response both seen
re-read response and its timeout      ``order timeout answer``    an answer below RR_TIMEOUT is taken and one past
                                                                  RR_TIMEOUT + 8 is stale, one record each
re-read error and timeout of one job  ``order error timeout``     RR_ERROR when the error meets the timeout
in one cycle
good answer to one read and a         ``order timeout answer``    the answer that meets the timeout is taken and
timeout of another read of one job                                delays the failure, its buffer released after it
RR_TIMEOUT write and a re-read        ``order timeout write``     a request accepted in the effect cycle uses the old
request                                                           value and one in the cycle after it the new value.
                                                                  Earlier cycles are not tried
RECOVER job and 32 held entries       ``order entries held``      no request and no timeout while every entry is
                                                                  held, then the freed entry is taken
ladder end and a request offered on   ``order ladder offer``      the request stays offered with its fields, the
``rr_req_*``                                                      record has the error, and the answer is stale and
                                                                  released
re-read requests of two jobs          ``order two ladders``       each job's reads requested once and in read order,
                                                                  the two falling due from six cycles apart to one
                                                                  cycle, and either job's read first in some trial
re-read responses in another order    ``order answer reverse``    each answer matched by its id, the attempt after
than their requests                                               its last answer with every buffer in its place, in
                                                                  reverse and two other orders and across two jobs
two buffer releases, or a release     ``order two ladders``       every buffer released once after its job's end,
and a record                                                      with one job's last result, another's error answer
                                                                  and a stale answer from six cycles apart to one
                                                                  cycle, which must meet, and with the stale release
                                                                  swept across each job's release pass with
                                                                  ``rr_rel_ready`` high. It must fall due in the cycle
                                                                  of each held buffer's release, judged from the
                                                                  measured release latencies. One record each, and
                                                                  the orders against the records counted
release and ``rr_rel_ready`` low      ``order release full``      releases queue, ``rr_rsp_ready`` low only with 16
                                                                  taken, every buffer released once. The flash model
                                                                  also drops ``rr_rel_ready`` at random in every test
CQ_ERROR write while the writer is    ``order idle restart``,     OKAY and no change, an error in the effect cycle or
not stalled                           ``order error cycles``      before is retried at its entry, a later one stalls
CQ_HEAD write past CQ_TAIL            ``order head past tail``    read back as written, CPL set with no new record,
                                                                  two records written and the third held
CQ_HEAD write and a record landing    ``order head landing``,     CPL set after every trial, ``irq`` never falls
                                      ``order head timer``        while P stays above 0. ``order head timer``: the
                                                                  write restarts the coalescing timer also when it
                                                                  meets the timer reaching COAL_TIME
COAL_COUNT or COAL_TIME write and     ``order coalescing write``  a raised COAL_TIME applies from the effect cycle
unacknowledged records                                            and the timer keeps counting, also when the write
                                                                  meets the timer reaching the old value, and a
                                                                  lowered COAL_COUNT raises ``irq`` within four
                                                                  cycles
STAT_CLEAR and a counter update       ``order statistics clear``  a move in the effect cycle or later counted after
                                                                  the clear, an earlier one cleared. ``statistics``
                                                                  also clears during busy cycles within four cycles
counter read and a counter update     ``order statistics read``   seen from four cycles before the handshake, not
                                                                  seen in the cycle after it
reset and a register access in        ``order reset access``      no response to the accesses in progress, no port
progress                                                          transfer in reset and the first cycle after it,
                                                                  and an access offered then is answered
====================================  ==========================  ==================================================

Some rules name a cycle that is not seen at the unit ports, and the tests
read them as follows:

* An error is in the cycle of its report to the registers, as in ``order
  error clear``.
* The fetcher's own start of a burst is not seen, so ``order enable burst``
  allows one burst to be offered after the effect cycle when none was in
  flight in it. In the design the next burst was offered up to four cycles
  after the handshake, after a previous burst had ended before the effect
  cycle.
* A descriptor that waits through an abort may be accepted in the cycle in
  which the write response is offered. In the design it was accepted in
  exactly that cycle, four cycles after the handshake.
* ``order timeout answer`` cannot see the cycle in which a timeout is
  applied. It takes the failure offer on ``recovery_job_table_fail_valid`` as that
  cycle's mark and requires the failure of the trial whose answer met the
  timeout to come later than in the other trials, which must all agree.
* ``order error timeout`` takes the last cycle in which ``order timeout
  answer`` saw a good answer taken as the cycle in which the timeout applies.
  It reads a good answer and an error answer handed over on ``rr_rsp`` in one
  cycle as seen by the job in one cycle. In the design that cycle was 99
  cycles after the timed-out read's acceptance with RR_TIMEOUT at 100.
* A move of CQ_TAIL is made in the cycle before ``cpl_regs_tail`` shows it,
  as a register write takes effect in the cycle before the register holds the
  new value. The statistics tests and ``order head landing`` place the move
  there.
* The Statistics section lets a clear take effect in any cycle up to its write
  response. ``order statistics clear`` reads the clear cycle as the effect
  cycle of the write (section Register access), so a design that clears in
  the response cycle would fail it with the move in the effect cycle. In the
  design a move in the handshake cycle was cleared and one in the effect cycle
  was counted.
* ``order halt request`` counts a request as rising in the first cycle in
  which ``rr_req_valid`` is high after a cycle in which it was low or its
  request was taken. In the design the request came 5 cycles after the
  descriptor's last beat, and an offer aimed at the cycle after the effect
  cycle still rose there, while offers aimed later were held until HALT was
  cleared.
* ``order ring resize`` takes a fetch as ended in the later of the cycle in
  which its descriptor is accepted and the cycle in which
  ``fetch_regs_sq_head`` shows HEAD at TAIL. The interface specification
  gives no cycle in which a fetch stops being in flight, so a write whose
  effect cycle comes after the last beat and up to that cycle may be taken or
  refused. In the design both came one cycle after the last beat, and a
  write whose effect cycle was that cycle was taken.
* The counter update of an event is not seen. ``order statistics read``
  checks only the two ends that the rule fixes. In the design a move one cycle
  before the handshake was seen and one in the handshake cycle was not.
* The fetcher's decision is not seen, so ``order doorbell fetch`` checks the
  tail only for bursts offered by the effect cycle. In the design the new tail
  was first used by a burst offered five cycles after the handshake.
* The fetcher's start of a fetch is not seen either. ``order weight zero``
  takes a fetch of ring 0 whose request is offered by the effect cycle of the
  weight 0 write as started, so it must complete the visit. A fetch that can
  only start after the effect cycle, because the last beat or the last
  acceptance of the previous fetch comes in that cycle or later, must not be
  requested. Either outcome is allowed in between, and both must occur in the
  sweep. With the corrected fetcher the next request was offered 12 cycles
  after the last beat, a weight 0 write whose effect cycle came up to 8 cycles
  after the last beat ended the visit, and one 9 or more cycles after it let
  the next fetch of 8 complete the visit.

Three rows of the Ordering table are driven to their meeting cycles by
subsystem tests at the subsystem ports (Verification chapter, section
Ordering rows and their tests). ``abort_finish_sweep`` moves the abort one
cycle a trial over a DECODE_HARD or ENCODE job's last source beat and its
first output write, and requires ABORTED before the last source beat and the
model's record after the first output write. ``abort_error_meet`` moves it
over an error response on the job's first source beat and first output
write response, and requires AXI_ERROR whenever an error response was given.
``units_finish_together`` brings the records of the core and the encoder,
and of two cores in the large build, to the completion writer in one cycle
or adjacent cycles in both orders, with one record per job that matches the
model. The host ``abort`` test places its aborts at random.

The interface specification (Recovery ladder, section Re-read port) lowers
``rr_rsp_ready`` while 14 or more addresses wait in the release queue of 16.
The ports do not show the queue, so ``order release full`` counts the answers
taken while ``rr_rel_ready`` is held low and requires from 14 to 16 of them,
none refused before 14 had been taken, no release offered and accepted and
every buffer released once afterwards. In the design ``rr_rsp_ready`` fell
once 15 answers had been taken.

Deliberate test bugs of the ordering tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each fault below is a deliberate test bug, applied to a copy of the named
file outside ``rtl/``, never to the design. The small build's bench was
built against the copy and run with seed 7. A cycle is the bench's clock
cycle. The faults of the first five tests were planted before the RTL's
signals were renamed to whole words, and they name the signals as they were
then (``regs_jt_hold`` is now ``regs_job_table_hold``, ``tq_suppress`` is
``timeout_suppress`` and ``regs_jt_abort_valid`` is
``regs_job_table_abort_valid``).

========================  ==============================================  ==================================================
Test                      Planted fault                                   Result
========================  ==============================================  ==================================================
order abort accept        ``bal_job_table.sv``: ``assign accept_open``    fails at cycle 244,441 with the descriptor
                          set to ``1'b1``, so descriptors are accepted    accepted one cycle after the handshake, before
                          during an ABORT write and the other holds       the response five cycles after it, and then on
                                                                          its ABORTED record. ``order recover accept``
                                                                          fails too, and the tests before them pass
order recover accept      ``bal_job_table.sv``: ``!regs_jt_hold &&``      fails at cycle 246,536 with the RECOVER accepted
                          removed from ``assign accept_open``             in the effect cycle of LADDER_COMMIT and at
                                                                          248,323 in that of RR_EPOCH. No other test fails
order timeout answer      ``bal_recovery.sv``: ``assign tq_suppress``     fails at cycle 256,863. The answer 99 cycles after
                          set to ``1'b0``, so a timeout is applied in     read 1 is taken and the failure is offered 101
                          the cycle in which the job takes another        cycles after read 1, as in the trials without a
                          read's answer                                   meeting. No other test fails
order enable burst        ``bal_ring_fetch.sv``: ``regs_ctrl_enable &&``  fails in every trial from cycle 258,096, with
                          removed from the start of a burst               bursts offered after the effect cycle behind a
                                                                          burst in flight. ``weights``, which clears
                                                                          ENABLE while it places descriptors, fails too
order error cycles        ``bal_regs.sv``: ERR_STATUS takes the new       fails at cycle 262,552 with FETCH and
(ERR_STATUS clear)        errors before the clear, so a clear also        IRQ_STATUS.ERR reading 0 after an error in the
                          removes an error of its effect cycle            effect cycle. ``order error clear`` fails the same
                                                                          way for CPL
order error cycles        ``bal_ring_fetch.sv``: a restart takes          fails at cycle 263,357. An error one cycle after
(SQ_ERROR write)          priority over a failing burst in the same       the effect cycle leaves the ring running, and
                          cycle                                           the descriptor is fetched again. No other test
                                                                          fails
order error cycles        ``bal_cpl_writer.sv``: a retry in the first     fails at cycle 264,274 with the writer still
(CQ_ERROR write)          cycle of the stall is ignored, so an error in   stalled after an error in the effect cycle, and
                          the effect cycle is not retried                 the record is never written. No test before it
                                                                          fails
order error timeout       ``bal_recovery.sv``: ``!rsp_error_q &&`` added  fails at cycle 265,640. The error answered 99
                          to ``assign timeout_suppress``, so an error     cycles after read 1, at the cut, gives a failure
                          answer no longer holds back a timeout of its    with RR_TIMEOUT and a record that matches no plan.
                          cycle and the timeout wins                      No test before it fails, and ``order release
                                                                          full`` after it fails as on the design
order doorbell fetch      ``bal_ring_fetch.sv``: the fetcher keeps its    fails at cycle 336,527. The burst offered four
                          own copy of each tail and drops a change that   cycles after the handshake takes the old tail, and
                          arrives while it sizes a burst of that ring     the three new descriptors are never fetched (HEAD
                                                                          reads 10, not 13). ``resize`` fails too, at cycle
                                                                          76,880, and the run ends at the global timeout
order head landing        ``bal_regs.sv``: P kept as a count that a       fails at cycle 267,965 with the move made in the
                          CQ_HEAD write sets from the tail of the cycle   handshake cycle. IRQ_STATUS.CPL and ``irq`` read 0
                          before and that a CQ_TAIL move increments       with one record unacknowledged, and ``irq`` fell.
                          only when there is no CQ_HEAD write             No other test fails apart from ``order release
                                                                          full``, as on the design
order statistics clear    ``bal_stats.sv``: a clear sets the record       the ``bal_stats_chk`` assertion at line 189 stops
                          counts to 0 also when a record is counted in    the run at cycle 269,272 with the move in the
                          its cycle                                       effect cycle. With the run continued past
                                                                          assertion failures, the test fails at cycle
                                                                          269,274 with STAT_OK at 0, and no other test
                                                                          fails apart from ``order release full``
order statistics read     ``bal_stats.sv``: the record events reach the   the ``bal_stats_chk`` assertion at line 189 stops
                          record counts four cycles later, through a      the run at cycle 269,117 in ``order statistics
                          shift register                                  clear``. With the run continued past assertion
                                                                          failures, ``order statistics clear`` fails at
                                                                          cycle 269,119 with a move in the handshake cycle
                                                                          counted, and this test at cycle 270,110 with a
                                                                          move four cycles before the handshake not seen
order entries held        ``bal_recovery.sv``: ``assign                   the ``bal_job_table_chk`` assertion at line 559
                          recovery_job_table_entry_available`` also set   stops the run at cycle 229,779 in ``recover
                          while every entry is held and RR_TIMEOUT is     reserved generation``, which holds every entry
                          from 1 to 999                                   with RR_TIMEOUT at 50. With the run continued past
                                                                          assertion failures, the test fails at cycle
                                                                          276,778 with the waiting job requested and
                                                                          recorded before an entry was freed, and no other
                                                                          check fails apart from ``order release full``
order release full        ``bal_recovery.sv``: ``assign rr_rsp_ready``    the ``bal_recovery_chk`` assertion at line 117
                          set to ``awake_q`` alone, so answers are taken  stops the run at cycle 78,711 in ``recover abort
                          with the release queue full                     while issuing``. With the run continued past
                                                                          assertion failures, the test fails at cycle
                                                                          267,295 with all 24 answers taken and
                                                                          ``rr_rsp_ready`` high, and at 269,315 with 16
                                                                          buffers released and 8 lost
order read write          ``bal_regs.sv`` line 481: ``rd_addr_q`` takes   fails at cycles 278,324 and 278,368. A read of
                          ``s_axil_awaddr`` when a write is taken in the  COAL_COUNT taken in the handshake cycle of a
                          same cycle, so a read taken in the cycle of a   COAL_TIME write returns COAL_TIME, and the
                          write decodes the write's address               reverse. No other test fails
order read write          ``bal_regs.sv`` line 483: ``rd_data_q`` takes   fails at cycles 278,418 and 278,477. A read taken
                          ``wr_data_q`` when the write in its effect      in the handshake cycle of a refused write returns
                          cycle has the read's address, so a read taken   the refused data, for RR_TIMEOUT with bit 31 set
                          in the handshake cycle of a write to its        and for COAL_TIME with partial strobes. No other
                          register returns the write data, refused or     test fails
                          not
order write pair          ``bal_regs.sv`` lines 240 to 246:               fails at cycle 278,580 with the refused first
                          ``wr_resp_q`` loaded when the next write is     write of two answered OKAY and the second SLVERR,
                          taken instead of in the effect cycle, so a      and then in each queue that holds a refused write.
                          response carries the refusal of the write       Every test with a refused write fails too, from
                          before it                                       ``registers`` at cycle 85
order write pair          ``bal_code_stage.sv`` line 95: ``staged_ok_q``  not shown. Every slot load ends in a refused
                          loaded only by a staging write, so SLOT_COMMIT  commit, ``registers`` and ``slots`` fail from
                          checks the staging as it was before the write   cycle 448, and the run ends at the global timeout
                          taken just ahead of it                          in ``order abort accept``, before this test runs.
                                                                          The fault above stands for the test
order full table          ``bal_ring_fetch.sv`` line 153:                 the ``bal_job_table_chk`` assertion at line 226
                          ``free_clip_q`` removed from ``assign           stops the run at cycle 280,752 with a valid
                          burst_size``, so a fetch starts with one entry  descriptor offered to a full table. With the run
                          free and reads every descriptor the ring        continued past assertion failures, the test fails
                          offers                                          at cycle 281,073 with 8 descriptors fetched after
                                                                          the abort that freed one entry, and no other test
                                                                          fails
order doorbell stopped    ``bal_regs.sv`` lines 325 to 328: a SQ_TAIL     fails at cycle 283,596 with three bursts fetched
                          write also sets ``sq_restart_q`` of its ring,   from the stopped ring 2, HEAD moved past the
                          so a doorbell clears STOPPED                    doorbell's descriptors and SQ_ERROR and
                                                                          STATUS.SQ_STOPPED reading 0. No other test fails
order slot accept         ``bal_regs.sv`` line 255: ``REG_SLOT_COMMIT``   the ``bal_regs_chk`` assertion at line 85 stops
                          removed from ``assign regs_job_table_hold``,    the run at cycle 446 in ``slots``. With the run
                          so a descriptor is accepted in the effect       continued past assertion failures, the test fails
                          cycle of SLOT_COMMIT                            at cycles 284,634 and 345,378 with a descriptor
                                                                          accepted in the effect cycle of CLEAR and
                                                                          dispatched although its slot was cleared. No test
                                                                          before it fails, and its drain and that of ``order
                                                                          table accept`` end with two records outstanding
order table accept        ``bal_regs.sv`` line 255: ``REG_LLR_TABLE``     fails at cycles 286,337 and 287,012 with a
                          removed from ``assign regs_job_table_hold``,    descriptor accepted in the effect cycle, and at
                          so a descriptor is accepted in the effect       287,192 with no trial left that offered one in the
                          cycle of an LLR table write                     effect cycle. No other test fails
order halt request        ``bal_recovery_request.sv`` lines 46 to 48: a   fails at cycle 288,673 with the offer aimed at
                          flop ``halt_late_q`` takes                      three cycles after the handshake offered there. No
                          ``regs_recovery_halt`` every cycle, and         other test fails, ``recover halt`` included
                          ``assign req_load`` reads it in place of
                          ``regs_recovery_halt``, so the request stage
                          sees HALT one cycle late
order weight visit        ``bal_ring_fetch.sv`` lines 73 and 216 to 220:  fails at cycle 289,741. After the write of 2 the
                          ``visit_weight_q`` keeps the weight that        visit takes 10 descriptors (a burst of 8 and one
                          started the visit, and a fetch that stays on    of 2) in place of 12, and the later visits take 10
                          the ring reloads ``quota_q`` with the ring's    in place of 8. The trial with weight 0 passes, and
                          weight when the two differ, so an SQ_WEIGHT     no other test fails, ``weights`` included
                          write reloads the count of the visit in
                          progress
order ladder offer        ``bal_recovery_request.sv`` line 55: ``||       the ``bal_recovery_chk`` assertion at line 103
                          failing_entries[req_id_q.entry]`` added to the  (held payload) stops the run in this test at cycle
                          condition that clears ``req_valid_q``, with     291,349. With the run continued past assertion
                          ``failing_entries`` as a new input (line 16,    failures, the assertion at line 135 (reserved ids)
                          connected at line 215 of ``bal_recovery.sv``),  fails in the cycles after it, and the test fails
                          so the offered request is withdrawn when its    at cycle 292,845 with the request dropped or
                          ladder ends                                     changed in 1,482 of the 1,500 cycles watched, read
                                                                          2 never taken and no stale answer. No other test
                                                                          fails
order two ladders         ``bal_recovery_release.sv`` line 102: ``&&      fails at cycle 317,912 in the first swept trial
                          !response_stale`` removed from ``assign         whose stale release meets a held one, with A's
                          release_engine_push``, so a held buffer's       read 0 buffer never released, and again in the
                          release in the cycle of a stale buffer's        four other meeting trials (A's reads 1 and 2, B's
                          release is dropped                              reads 0 and 1). The ``bal_recovery_chk``
                                                                          assertion at line 102 (buffers held or released)
                                                                          stops the run first, at cycle 18,394 in
                                                                          ``recover``, and with the run continued past
                                                                          assertion failures the held buffer checks at the
                                                                          end of ``recover`` and later tests fail too. The
                                                                          placed trials alone did not catch it
order two ladders         ``bal_recovery_select.sv`` line 108:            fails at cycles 309,498, 310,053 and 310,599, in
                          ``entry_release[e]`` set to ``release_load &&   the trials with B's error answer three, three and
                          end_entries[e]``, so a ladder that has ended    one cycles before A's last result. The three
                          while another ladder's buffers are released is  buffers of A are never released in the first two
                          freed with it and its own release is dropped    and the two of B in the third. The
                                                                          ``bal_recovery_chk`` assertion at line 102 stops
                                                                          the run first, at cycle 22,224 in ``recover``, and
                                                                          with the run continued past assertion failures
                                                                          only the held buffer checks at the end of other
                                                                          tests fail
order ring resize         ``bal_regs.sv`` line 195: ``REG_SQ_BASE_LO``    fails at cycle 296,464 with the SQ_BASE_LO write
                          removed from the case item ``REG_SQ_BASE_LO,    during the held fetch answered OKAY and the base
                          REG_SQ_BASE_HI``, so an SQ_BASE_LO write is     read back as 0x1E00 in place of 0xE00. Ring 0 is
                          never refused                                   then fetched from the new base, and none of the
                                                                          seven trials' descriptors is recorded.
                                                                          ``registers`` fails too, at cycle 220, on the
                                                                          SQ_BASE_LO write with three descriptors not
                                                                          fetched
order answer reverse      ``bal_recovery_entry.sv`` line 139:             not shown. The ``bal_recovery_chk`` assertion at
                          ``(outstanding_q == '0)`` replaced by           line 124 stops the run at cycle 18,024 in
                          ``!outstanding_q[next_read_q-1'b1]``, so an     ``recover``. With the run continued past assertion
                          entry is ready once its last requested read is  failures, it hangs in ``recover abort while
                          answered                                        issuing`` and ends at the global timeout before
                                                                          this test runs
order answer reverse      ``bal_recovery_release.sv`` line 57:            fails in all six trials from cycle 314,215. The
                          ``response_read == RR_READ_BITS'(r)`` replaced  attempt of trial 0 gets read 1's buffer as the
                          by ``response_read <= RR_READ_BITS'(r)``, so    source of read 2, and read 1's buffer is released
                          an answer is also written to the address banks  three times and those of reads 2 and 3 never.
                          of the later reads, and only answers in read    ``recover`` fails first, at cycle 18,040, and so
                          order leave each address in place               do four other RECOVER tests and ``order two
                                                                          ladders``. No assertion fails
order abort answer        ``bal_job_table.sv`` lines 213, 661 and 663: a  the ``bal_job_sequencer_chk`` assertion at line
                          shift register ``abort_end_late_q`` delays the  150 stops the run at cycle 34,515 in ``recover
                          ``job_table_recovery_end`` bit of an abort by   abort``. With the run continued past assertion
                          five cycles, so the waiting entry still takes   failures, the test fails at cycles 320,323 and
                          answers after the abort response                320,507. Read 1's answers one and two cycles after
                                                                          the abort response are taken, with one stale
                                                                          answer where two are expected. No other check
                                                                          fails
order abort timeout       ``bal_job_table.sv`` line 494:                  fails at cycle 324,448. The abort handshake 97
                          ``job_table_regs_abort_ready`` set to           cycles after read 0's acceptance, answered after
                          ``(abort_q == ABORT_IDLE) &&                    99, ends the job with RR_TIMEOUT. No other check
                          regs_job_table_abort_valid && dispatch_idle``,  fails, ``order abort accept`` and ``order abort
                          so ABORT is answered as the scan starts,        answer`` included
                          before it reaches the job
order head timer          ``bal_regs.sv`` line 408: ``&&                  fails at cycle 333,535 in the trial with the
                          coalesce_timer_q != coalesce_time_q`` added to  effect cycle three cycles before the rise, with
                          the CQ_HEAD write term, so a write in the       ``irq`` high in all 196 cycles in which it must be
                          cycle in which the timer reaches COAL_TIME      low. No other check fails
                          does not restart it
order coalescing write    ``bal_regs.sv`` line 408: ``wr_sel.id ==        fails in all nine COAL_TIME trials from cycle
                          REG_CQ_HEAD`` replaced by ``wr_sel.id inside    336,634, with ``irq`` not high again within 330
                          {REG_CQ_HEAD, REG_COAL_TIME}``, so a COAL_TIME  cycles of the record's move. The COAL_COUNT trial
                          write restarts the timer                        passes, and no other check fails
order reset access        ``bal_regs.sv`` line 492: ``rd_state_q <=       fails at cycle 340,627 with ``s_axil_rvalid`` high
                          RD_IDLE`` replaced by ``rd_state_q <=           in four cycles from the reset on, for the read
                          rd_state_q``, so the read channel keeps its     taken before it. No other check fails
                          state through a reset
order two ladders         ``bal_recovery_select.sv`` line 100:            not shown. The ``bal_recovery_chk`` assertion at
                          ``(issue_pick == RR_ENTRY_BITS'(e))`` replaced  line 275 (re-read phase bound) stops the run at
                          by ``issue_entries[e]``, so every entry due in  cycle 24,016 in ``recover``. With the run
                          the cycle of a request counts a read as         continued past assertion failures, ``recover``
                          requested                                       ends with 30 records outstanding at cycle 79,948,
                                                                          and the run ends at the global timeout before this
                                                                          test runs
========================  ==============================================  ==================================================

The first fault tried for ``order entries held`` set
``recovery_job_table_entry_available`` to ``awake_q`` alone. The job table
checker stopped that run in ``recover`` at cycle 19,321, and a run continued
past assertion failures reached its error limit in the same test, so the fault
was narrowed to the one in the table.

Removing only ``!regs_jt_abort_valid && (abort_q == ABORT_IDLE)`` from
``assign accept_open`` was tried first and did not fail ``order abort
accept``: the descriptor offered in the effect cycle was still accepted in
the cycle of the write response, as in the design.

The rows from ``order read write`` on were planted each in its own copy of
the whole tree, and ``make test BUILD=small SEED=7 TEST=host`` ran the bench
on the copy. Their line numbers are those of the copy. Where a bound checker
stopped such a run, the copy's bench was run again with
``+verilator+error+limit+100000`` to continue past assertion failures.
The rows of ``order two ladders`` and those from ``order answer reverse`` on
ran the small build's host bench alone (``BUILDS=0 JOBS=2 bash
dv/unit/host/run.sh out_host 7``), which passed on the unchanged tree with
121,794 checks in 347,924 cycles. The continued runs of the recovery rows
used a limit of 1,000,000,000, because in the two that first used 100,000 a
checker failing in every cycle reached the limit before the aimed test.

The two rows of ``order two ladders`` were first run against an earlier
form of the test, whose two jobs' last releases came 48 to 126 cycles
apart, and neither fault was caught. The next form placed the stale answer
from six cycles before to six cycles after A's last result. It catches the
fault of ``bal_recovery_select.sv`` but not that of
``bal_recovery_release.sv``, because in all 14 of its trials the stale
answer's release was queued before both jobs' releases or between them,
never while a job's held buffers were being released.

The test now adds a measuring trial and nine swept trials with
``rr_rel_ready`` held high. In both builds with seed 7, A's releases came 4
to 6 cycles after its last result, B's 6 to 7 cycles after its error
answer, and the stale answer's release 2 cycles after its handshake. The
swept trials move the stale release from 3 to 7 cycles after A's last
result and from 5 to 8 cycles after B's error answer. It fell due in the
cycle of each of A's three and B's two held releases, and in each such
trial the port showed the stale release in that cycle and the held one a
cycle later, with the job's later releases one cycle later too. A meeting
is counted only when the job's releases due before it came in their
measured cycles. The fault of ``bal_recovery_release.sv``, which loses a held
release that meets a stale one, fails the swept trials (table above).

With seed 7 the six tests lengthened the run from 284,695 to 293,713 cycles
in the small build, and ``make test TEST=host SEED=7`` passed on both
builds with them.

Deliberate test bugs in the job table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The faults below are deliberate test bugs. Each was applied to a copy of
``bal_job_table.sv`` or ``bal_job_dispatch.sv`` outside ``rtl/``, never to
the design, and the bench was built against the copy for both builds with
seed 1. A cycle is the bench's clock cycle.

==========================================================  ===================================================
Planted fault (new text)                                    Result
==========================================================  ===================================================
``&& !scheduler_core_job_valid[0]`` appended to             small build only: fails in ``recover`` (cycle
``assign job_table_recovery_ready_ready = !ready_blocked``  18,417) on the checker's assertion that an
                                                            attempt handed over is queued, because the table
                                                            still queues the attempt without the handshake
``|| scheduler_core_job_valid[0]`` appended to              fails in ``recover offer held`` on the ladder bound
``assign ready_blocked``, so an attempt is                  assertion (small cycle 208,199, large cycle
neither taken nor queued while core 0 is                    190,019)
offered a job
``dec_can_go`` of ``bal_job_dispatch`` also                 equivalent, not run. The dispatch stage launches
needs the head not to be a RECOVER attempt                  only from its idle state, and a job is offered to
(``job_table_dispatch_recover``) while                      core 0 only in its offer state, so the new term
``scheduler_core_job_valid[0]`` is high, so queued          never changes a launch. Yosys proved every output
attempts are not launched to any unit while                 and register of the copy equal to the design's
core 0 is offered a job                                     (``equiv_make``, ``equiv_simple -seq 2``,
                                                            ``equiv_induct``, ``ENTRIES = 4``, two cores)
a core's result that continues its ladder is                fails in ``recover`` (small cycle 18,024, large
not put to the record arbiter until it has                  cycle 17,352) on the next rung assertion of
waited 6 cycles (a 3-bit counter per core,                  ``bal_job_table_chk``. With the small run
``delay_q``, holds ``source_request`` of the                continued past assertion failures, that assertion
core low while ``core_continue`` is set and                 failed in 6,225 cycles and no other assertion or
the counter is below 6)                                     check of the bench failed
==========================================================  ===================================================

The first fault once passed the host bench. The checker's assertion on the
attempt handshake now catches it in the ``recover`` test.

Timeout queue head
~~~~~~~~~~~~~~~~~~

The timeout queue (``bal_recovery_timeout``) keeps its head in a register
and up to 63 more items in a FIFO behind it. The head's expiry is decided a
cycle ahead, and every waiting entry (``bal_recovery_entry``) matches the
timeout against its own registered copy of the head's generation, read and
number. From RR_TIMEOUT to RR_TIMEOUT + 8 cycles after a request's
acceptance the interface specification allows either a timeout or a taken
response, so the host tests cannot see a timeout that fires a cycle late.
``bal_recovery_chk`` therefore checks the head with two assertions:

* The head register holds an item whenever the queue holds one.
* A live head that is not suppressed fires in the first cycle at or past
  its deadline and in no other cycle. The assertion computes the deadline
  compare of the present cycle itself, because the queue decides it a
  cycle ahead.

The faults below are deliberate test bugs. Each was applied to a copy of the
named file outside ``rtl/``, and the host bench was built against the copy
for the small build with seed 7 unless the row says otherwise. Faults b, c
and d passed the host bench before the two assertions were added.

=====  ==============================================  ==============================================
Fault  Planted fault                                   Result
=====  ==============================================  ==============================================
a      ``bal_recovery_entry.sv``: ``timeout_match``    ``recover alias`` fails with a record
       without the number compare                      UNCORRECTABLE with RR_TIMEOUT, first at cycle
       (``&& (timeout_last_q[timeout_read_q] ==        225,162 (7 errors), and the stuck record fails
       timeout_number_q)`` removed)                    ``drain_all`` in the next four ``recover``
                                                       tests (formal chapter, Planted fault for the
                                                       timeout queue)
b      ``bal_recovery_timeout.sv``: the expiry of an   survived the host bench. It differs from the
       item pushed straight into the empty head        design only at RR_TIMEOUT = 1, which no test
       forced to 0                                     sets, and was not run again with the two
                                                       assertions, whose firing check would see it
                                                       only at that value
c      ``bal_recovery_timeout.sv``: the held head's    fails on the firing assertion at 43,083 ns
       expiry decided with ``now_q`` instead of
       ``now_next_q``, one cycle late
d      ``bal_recovery_timeout.sv``: ``push_to_head =   fails on the head assertion at 50,903 ns
       push && !head_valid_q``, so a request
       accepted as the last item leaves is stranded
       in the FIFO
e      ``bal_recovery_entry.sv``: the entry's copy     fails in ``recover`` on the re-read phase bound
       ``timeout_read_q <= timeout_next_read`` held    of ``bal_recovery_chk``, at about cycle 21,638
f      ``bal_job_table.sv``, large build: ``if         fails in ``recover`` on the next rung assertion
       (core_source_grant[c])`` inverted in the        of ``bal_job_ladder_chk``, at about cycle
       select of ``job_table_recovery_next_entry``     17,770. The small build has one core and no
                                                       select loop
=====  ==============================================  ==============================================

Fault b is listed in the README's known issues. Fault f also fails the job
table proof at step 8 in the bounded check (formal chapter, Job table).

Running the host testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test BUILD=small TEST=host SEED=2`` runs the bench of one build
through ``dv/unit/host/run.sh``, which you can also call with the build
folder and the seed (``BUILDS=0`` for the small build, ``BUILDS=1`` for the
large build, both by default). ``JOBS`` sets the Verilator and compiler jobs
of this and every other unit bench script (the number of CPUs by default),
and ``make test`` hands its own ``JOBS`` down. Every run has the bound checkers on, and a
failed assertion fails the run.

.. code-block:: text

   make test BUILD=large TEST=host SEED=7
   BUILDS=0 dv/unit/host/run.sh build/unit/host 3

=====  ====  =======  =============  ======================  ===========
Build  Seed  Cycles   Checks passed  Aborts meeting a load   Run CPU
=====  ====  =======  =============  ======================  ===========
small  1     245,138  106,413        24                      11.8 s
small  2     246,457  106,271        17                      10.9 s
small  3     244,460  105,706        21                      11.6 s
small  4     248,151  106,463        21                      10.4 s
small  5     242,785  106,076        23                      10.5 s
small  7     243,838  107,114        17                      10.8 s
large  1     223,326  107,494        15                      11.3 s
large  7     223,802  105,514        24                      10.0 s
=====  ====  =======  =============  ======================  ===========

These runs came before the ``recover halt`` test was added, so their check
counts are below those of the current bench. With that test, ``make test
TEST=host SEED=7`` passed on both builds (README, Runs of this revision).
Every run of the table passed with no assertion failure, with the next rung
assertion and the queue model of ``bal_job_table_chk`` built in. In each,
all 40 rounds of the abort test held a request, and every attempt of the
whole run joined the dispatch queue within 3 cycles of its last answer. Run
CPU is the simulator's own figure. Seed 1 ran through ``run.sh``, and the
other seeds ran the same binaries with ``+seed``. Building the bench in an
empty build folder and running it took 218 CPU-seconds (small, seed 2) and
226 CPU-seconds (large, seed 1), with a peak of 420 MB for the build, on a
machine loaded by other work. Two rebuilds and runs after changes to
comments only took 35 and 136 CPU-seconds (small, seed 1), as the compiler
cache (``OBJCACHE``, which ``make`` sets) supplied more or fewer of the
objects.


Mutants
-------

Every unit's share of the mutant table runs against that unit's own test,
with the test step's command on the small build with seed 7. The rules and
the verdicts are in the Verification chapter, section Mutants.

=======  ==============  ==================================================  ===============
Unit     Rows            Test                                                In make mutants
=======  ==============  ==================================================  ===============
cnp      1               ``make test BUILD=small SEED=7 TEST=cnp``           yes
dma      6-9             ``make test BUILD=small SEED=7 TEST=dma``           yes
host     10-15, 33-35    ``make test BUILD=small SEED=7 TEST=host``          yes
encoder  16-19           ``make test BUILD=small SEED=7 TEST=encoder``       yes
vnp      21              ``make test BUILD=small SEED=7 TEST=vnp``           yes
llr_gen  22              ``make test BUILD=small SEED=7 TEST=llr_gen``       yes
core     23-32           ``make test BUILD=small SEED=7 TEST=core_nominal``  yes
=======  ==============  ==================================================  ===============

Rows 33 to 35 are in the recovery sequencer, which the host testbench
covers. Each core row runs one test of the core testbench. That is the
nominal test (six frames of the nominal code), except for row 27, which
changes the threshold of the shortened lanes and runs the shortened test,
and row 31, which runs the soft test. Rows 26, 29 and 32 stall the loader
in a way that the drain's stall check cannot see, so the bench would wait
without end. They run with ``CORE_SIM_ARGS=+max_cycles=100000``, which
fails the run after 100,000 cycles, over four times the 22,361 cycles of the
nominal test unmutated with seed 7.

Not covered
-----------

* A check with fewer than two live inputs, and a zero edge coefficient. The
  testbench never drives either, and uses nonzero coefficients on all 24
  inputs, including those beyond dc.
* ``bal_ecn`` on its own. It is covered only through the check node.
* Random initial state is applied only through Verilator's random reset of
  variables, not through X propagation.
