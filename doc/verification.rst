Verification
============

The subsystem testbench drives ``bal_top`` only through its ports. A
firmware model writes registers over AXI4-Lite, places descriptors in the
submission rings, rings doorbells and reads completion records, the way
driver software would. An AXI4 memory model answers the DMA master, and a
flash sequencer model sits on the re-read port. Every expected value comes
from the C reference model, called over DPI, and from the interface
specification, never from the design.

Testbench
---------

=====================  ===================================================================
File                   Contents
=====================  ===================================================================
bal_tb.sv              top module, clock (2.778 ns), reset, watchdog, reset-window checks, and
                       the probe bound into every ``bal_core``
bal_tb_pkg.sv          DPI imports, memory model settings, error and cover counters
bal_tb_axil.sv         AXI4-Lite interface and driver with independent AW and W channels
bal_tb_axi_mem.sv      AXI4 slave memory with latency, backpressure and SLVERR
bal_tb_flash.sv        flash sequencer model on the re-read port
bal_tb_env.sv          firmware model and scoreboard
bal_tb_tests.sv        the tests
bal_tb_recover.sv      the DECODE_SOFT and RECOVER tests
bal_tb_dpi.c           memory contents, register map, descriptor packing, model calls
bal_tb_recover_dpi.c   soft reads through the NAND channel model, LLR tables, ladder and pages
bal_tb_coverage.cpp    writes a test's coverage data (section Instrumented runs)
tests.txt              the tests of ``TEST=all``
run.sh                 build and run script
=====================  ===================================================================

The testbench looks inside ``bal_top`` in one place only. A probe module is
bound into every ``bal_core`` and watches the ports that the microarchitecture
documents for it: the job handshake (``scheduler_core_job_valid``,
``scheduler_core_job_ready`` and the job's destination address) and the
statistics outputs ``core_stats_busy``, ``core_stats_iter_valid`` and
``core_stats_iterations``. It records which core took each job and when,
the cycles in which each core held a job, and the finish cycle and
iteration count of every frame. Expected values still come from the model
and the interface specification. The probe only adds timing and placement.

The register map, descriptor layout and record layout reach the testbench
only through ``include/bal_regs.h``, which ``bal_tb_dpi.c`` compiles against.
The code slots used by the tests are read from ``dv/tests/cases/codes.txt``.
The nominal code (N = 1,536, dc = 24, no shortening) must be among them.

Memory model
~~~~~~~~~~~~

The memory is sparse and byte addressed, and untouched bytes read as a
pattern derived from the address. Every read burst gets a random latency,
and responses of different IDs are returned out of order and, when enabled,
interleaved beat by beat. Responses of one ID stay in order. The ready and
valid signals of all five channels are randomized by per-channel
percentages. An address range can be armed to answer SLVERR, separately for
reads and writes. A read with SLVERR returns random data, and a write with
SLVERR changes nothing. A test can also hold back the read data of an
address range. A burst whose next beat lies in the range is not answered
until the range is released, and the later bursts of its ID wait behind it,
while other IDs go on. The write responses of another address range can be
delayed by a given number of cycles. For up to two address ranges each way,
the model notes the first address handshake, the beats handed over, the
first SLVERR beat or response and the latest write response.

Write data is committed to memory when its write response is handed over,
not when it arrives. A completion record that is issued before the responses
of its job's data writes is therefore caught, both by a direct check and by
a data mismatch.

Every byte of memory that the testbench allocates is owned by one buffer,
which lets the model check each written byte. A write is legal only inside
the destination buffer of a job that has not yet had its record written, or
inside the completion ring. Any other write is an error, which also catches
write strobes that reach past an unaligned buffer. A source buffer of an
invalid descriptor must not even be read.

Checks in every test
~~~~~~~~~~~~~~~~~~~~

======================================  ==============================================================
Check                                   Rule
======================================  ==============================================================
completion record                       TAG, STATUS, INVALID, ITERATIONS, RUNG, CORRECTED, both bit
                                        counts and RING equal the model's, reserved bits are 0
decoded data                            the user data of OK and UNCORRECTABLE decode jobs equals the
                                        model's, byte for byte
codeword                                an OK decode has zero syndrome in the model, and its output
                                        re-encodes to that codeword
encoded data                            the encoder output equals the model's and has zero syndrome
aborted and invalid jobs                counts are 0 and the destination is untouched
exactly once                            every submitted tag gets one record, a record for a tag with
                                        no job outstanding is an error, and so is a tag without a
                                        record at the end of the test
ladder bound                            every tag's record arrives within its bound, checked in every
                                        cycle (section Ladder bound)
record after data                       the record's write address is issued after every data write
                                        response of its job. When several outstanding jobs share the
                                        tag, the record goes to the oldest one whose ring and fields it
                                        fits, preferring one whose data has landed, and the scoreboard
                                        checks the same job
write ownership                         no byte is written outside the buffers listed above
AXI4 master                             valid held and payload stable until ready, AxLEN at most 15,
                                        AxSIZE 5, INCR, AxCACHE 0011, AxPROT 000, no 4 KiB crossing,
                                        WLAST on the last beat only, no strobe below the start
                                        address, at most 16 bursts outstanding each way
AXI4-Lite slave                         B and R held with stable payload until ready
reset                                   no ready, valid or irq while ``rst_n`` is low and for three
                                        cycles after, and no burst outstanding when reset is asserted.
                                        The first edge of a reset is skipped, because flops that start
                                        from random values see the reset only on that edge in
                                        simulation
re-read port                            request and release valid held with a stable payload until
                                        ready, no request or release in a test without RECOVER
                                        jobs, and every release names a buffer that the subsystem
                                        holds
statistics                              STAT_OK to STAT_ABORTED and both bit sums match the records
end state                               STATUS shows no job and SLOT_BUSY is 0 after the last record
watchdog                                a test fails after 400,000 cycles without a completion
======================================  ==============================================================

Ladder bound
~~~~~~~~~~~~

The interface specification bounds the life of every accepted job (section
Ladder bound). The subsystem scoreboard checks a bound of that form for
every tag of every test, whatever its opcode, from the write response of
the doorbell that covers its descriptor to the write response of its
record, which the bench's write monitor matches to the job. The bound
is built only from the specification's limits, from the settings of the
bench's own memory and flash models and from the jobs that the bench has
submitted. No count that the design reports (a status register, a busy
count or a probe) enters it.

For a job X the bound is

::

   B = F + sum over j in {X} and A(X) of
           (G + a_j (V + L_j I) + b_j C + r_j P + m_j (S + R + Q))

with the terms below. Every term is taken at the largest value it reaches
between the doorbell and the record, so the bound grows when a test slows
its models down while the job runs.

=====  ========================================================================
Term   Meaning
=====  ========================================================================
A(X)   the jobs ahead of X: every job without a record at X's doorbell, and
       every later job of another ring, which the fetcher can reach first. For
       a RECOVER job every later job counts, because each attempt joins the
       dispatch queue anew. A later job of X's own ring adds two bursts, its
       fetch and its record.
F      256 cycles for the doorbell write and the fetcher's visit
G      16 cycles per job for validation, dispatch and record queuing
a_j    attempts, LADDER + 1 for a RECOVER and 1 for every other job
V      1,024 cycles per attempt for the load and output pipelines (seven reads
       of 36 beats, 192 symbol generator cycles and 36 output beats, doubled)
L_j    the slot's ITER_LIMIT, 0 for ENCODE
I      eight times the iteration target of the requirements, 1,440 cycles in
       the large build and 4,480 in the small build. The target holds per core
       for the nominal code (Z = 64) with two frames in the core. A frame shares
       its core with another frame, Z can be 128, and a bank conflict splits a
       slot into phases, so the bench allows a factor of 2 for each.
b_j    AXI bursts: the descriptor fetch, the record, and for every buffer that
       an attempt reads or writes its bytes / 512 + 2, which covers any
       alignment. A DECODE_SOFT job adds one burst per read.
C      cycles per burst: the memory model's largest read or write latency plus
       (17 x 16 + 4) x 100 / p, for the beats of 16 other outstanding bursts
       and the handshakes, where p is the lowest ready or valid percentage of
       the model
r_j    the reads of a RECOVER's last rung, 0 for other jobs
P      cycles per read for the request, response and release handshakes,
       1 + 1,600 / (q + 1), where q is the lower of the flash model's request
       and release ready percentages
m_j    rungs, LADDER + 1 for a RECOVER and 0 for other jobs
S      32 cycles, the sequencer's share of a rung in the interface specification
R      the answer time of a read: the flash model's largest delay, or
       RR_TIMEOUT + 8 when that is smaller and RR_TIMEOUT was never 0
Q      RR_TIMEOUT + 8 for the wait while the timeout queue is full, 0 while
       RR_TIMEOUT stays 0
=====  ========================================================================

The interface specification gives no iteration, load or output time, so
I and V are the bench's own allowances, taken from the requirements'
iteration target and the widths of the load and output paths.

A test stops some of the environment on purpose, and the bound does not
count those cycles:

=====================================  =========================================================
Cycles not counted                     Why
=====================================  =========================================================
reset                                  ``rst_n`` is low
HALT set or ENABLE clear               the bench wrote CTRL so
error range on a ring                  from an error range over a submission or completion ring
                                       until the bench writes SQ_ERROR or CQ_ERROR
records not acknowledged               the bench holds CQ_HEAD back (``abort_full_ring``)
read data held                         the memory model holds the read data of an address range
                                       (``abort_slverr_decode``, ``abort_slverr_recover``)
re-read answers held                   the flash model holds an answer for a test, or waits for a
                                       free buffer of its pool
=====================================  =========================================================

The bench counts every other cycle against each job whose doorbell has
been written and checks the count against B in every cycle, so a test fails
at the first cycle in which a job has passed its bound without a record,
with the tag, the count and the bound. A record is checked against the
bound once more when the bench reads it. Every submitted tag must get
exactly one record, a record for a tag with no job outstanding is an error, and a job
still without a record at the end of a test fails it. At the end of every
test the bench prints the number of records checked and the largest ratio
of the count to the bound:

::

   [cycle] ladder bound: N records checked, largest ratio r (tag 0xTTTT, c of B cycles), h cycles held by the bench

The bound replaces the earlier scoreboard check, which covered only a
RECOVER job that ran alone with RR_TIMEOUT not 0 and took the decode time
from the cores' busy counts.

Shares of the job table and the sequencer
"""""""""""""""""""""""""""""""""""""""""

The checkers bound the design's own share of each phase. The environment
terms of the bound (the wait for a waiting entry, the dispatch queue, the
time a unit holds an attempt and the record path) can be any length, so no
fixed cycle count can be asserted. ``bal_job_table_chk`` therefore follows
every job from acceptance to its record, counts a cycle as environment in
the cases below, which it sees at the job table's ports, and bounds the job
table's own cycles.

======================================  ==========================================================
Phase of the job                        Environment cycles
======================================  ==========================================================
RECOVER waiting for a waiting entry     no entry is offered (E), or another job takes one
re-reads of a rung, from the take or    every cycle until the sequencer offers the attempt or the
from an UNCORRECTABLE attempt below     failure, because RR_TIMEOUT and the re-read port are not
the last rung                           at the job table's ports
waiting for dispatch                    no unit of the job's kind is ready, or a job is offered to
                                        one of them (Q). Each other job that a unit of the same
                                        kind takes meanwhile adds 4 cycles to the job's allowance
held by a core or the encoder           every cycle until the unit offers the result (D)
result offered, failure offered, or     the record channel to the completion writer is busy (W)
terminal status waiting for its record
any                                     an ABORT write is in progress, or ``regs_job_table_hold`` is set
======================================  ==========================================================

The other cycles are the table's own, and they must stay within
n_k + 8 + S summed over the rungs up to LADDER (the READS of the last rung
plus 40 cycles a rung), which is 41 cycles for every other job. The ITER_LIMIT
of the slot is not at the job table's ports either, and is covered by the
unit hold, which the checker measures. Once the terminal status is set, the
record must reach the completion writer within 16 cycles in which the record
channel is idle. Every record handed to the writer must retire exactly one job
with its tag and ring whose terminal status is set, so a record that is lost,
held back or written twice fails.

The checker also bounds the step from a core's result to the next rung. A
core's UNCORRECTABLE result for a RECOVER below its last rung is taken
through the record arbiter, which grants one of CORES + 4 sources in
rotating order while the record queue has room, and the next-rung request
to the sequencer is made in the cycle of that take. The result must
therefore be taken within CORES + 3 cycles in which the record queue has
room (5 in the large build, 4 in the small build), and the take must come
with the next-rung request for the job's own waiting entry or, for a job
that the abort has reached, end the job with an ABORTED record at the
attempt's rung, counts 0 and its waiting entry given back. Cycles in which
the record queue is full count toward W.

``bal_recovery_chk`` bounds the sequencer's part of each rung. It follows
every waiting entry from its take, or from the job table's request for the
next rung, to the attempt or the failure offered to the job table, or to
the end of the job. A cycle in which a read of the rung is still to be
requested counts as P_k when ``rr_req_ready`` is low, the port carries
another entry's request, the timeout queue holds 64 requests or HALT is
set. The other cycles must stay within n_k + T + 8 + 32, with T the largest
RR_TIMEOUT since the take, and an entry that sees RR_TIMEOUT at 0 is not
bounded. Time spent waiting behind another entry's attempt or failure offer
counts as the sequencer's own. T is taken from the take, not from the
job's acceptance, and no test shortens RR_TIMEOUT under load.

This assertion found that the sequencer offered no request while its
timeout queue held 63 requests, one below its 64 places, until the queue's
head timed out. In the host bench's ``recover`` test (seeds 3 and 7, both
builds, RR_TIMEOUT 3,000) every ladder was then held back for about 2,500
cycles, and one rung exceeded its share. The sequencer kept a place for the
request in its output register even when that register was empty, and it
now counts the place only while the register holds a request.

The checker assertions hold in the host unit bench (seeds 1 to 5 and 7 on
the small build, 1 and 7 on the large build) and in the subsystem tests
``recover_ladder``, ``recover_timeouts``, ``recover_many``,
``recover_abort``, ``abort_full_ring``, ``slverr_cpl``, ``reset_traffic``
and ``recover_errors`` (small build, seed 1, short form).

With the check in place, ``make test BUILD=small FORM=short SEED=7 TEST=top``
passed all 37 subsystem tests of commit 53d19b4 and checked 571 records, and ``make test
BUILD=large FORM=short SEED=7
TEST=smoke_decode_hard,dual_core,decode_soft,recover_abort`` passed its four
tests. No job passed its bound. The table gives the records each test
checked and the largest ratio of a job's counted cycles to its bound. The
large build ran only the four tests above, and the full forms and other
seeds have not run with the check.

=======================  ===============  =====================  ===============  =====================
Test                     Records (small)  Largest ratio (small)  Records (large)  Largest ratio (large)
=======================  ===============  =====================  ===============  =====================
``abort_decode``         17               0.0546
``abort_full_ring``      9                0.0002
``abort_load_overlap``   12               0.0096
``abort_queued``         14               0.0499
``backpressure``         12               0.0267
``codeword``             10               0.0127
``decode_hard_nominal``  16               0.0208
``decode_hard_random``   16               0.0304
``decode_soft``          9                0.0506                 9                0.0343
``dual_core``            24               0.0192                 64               0.0093
``encode``               16               0.0135
``encode_decode``        10               0.0316
``fer_rtl``              3                0.1597
``invalid_desc``         22               0.0148
``irq_coalesce``         8                0.0424
``iteration_time``       25               0.1540
``mixed_dc``             16               0.0497
``parity_errors``        50               0.0403
``recover_abort``        7                0.0255                 7                0.0262
``recover_abort_error``  87               0.0119
``recover_errors``       6                0.0289
``recover_ladder``       11               0.0538
``recover_many``         36               0.0135
``recover_mid_soft``     8                0.0309
``recover_stale``        37               0.0186
``recover_timeouts``     1                0.1681
``reset_traffic``        20               0.0418
``shortened_errors``     20               0.0582
``slot_busy``            3                0.0800
``slverr_cpl``           8                0.0196
``slverr_desc``          17               0.0411
``slverr_read``          24               0.0295
``slverr_write``         24               0.0262
``smoke_decode_hard``    1                0.0368                 1                0.0500
``stats``                21               0.0443
``table_busy``           3                0.1049
``tag_reuse``            19               0.0305
``throughput_hard``      16               0.0181
``unaligned``            12               0.0264
=======================  ===============  =====================  ===============  =====================

The rows of ``abort_load_overlap`` and ``recover_abort_error`` come from the
same command on a later revision, which added these tests (section Ordering
rows and their tests).

The bound is loose by a factor of about 6 or more. Most of it is the iteration
allowance, since every attempt is allowed the slot's full ITER_LIMIT at
eight times the iteration target and the jobs ahead are counted one after
another, while the frames of these tests converge in a few iterations and
two cores decode side by side.

Deliberate test bugs
""""""""""""""""""""

Two deliberate test bugs were applied to copies of ``bal_job_table.sv``
outside ``rtl/``, and the host bench was built against each copy for the
small build (seed 1), and against the second also for the large build:

* ``|| !job_table_cpl_valid`` appended to the right side of ``assign
  ready_blocked``, so a ready attempt joins the dispatch queue only while a
  record is offered to the completion writer, and a RECOVER with no other
  record behind it waits. The bench fails at cycle 17,779, in its ``recover``
  test, on the bound assertion. No other check of the bench had failed by then,
  and its drain wait would have ended only after 60,000 cycles.
* ``&& 1'b0`` appended to the right side of ``assign
  enc_scheduler_result_ready``, so no encoder result is taken. The bench fails
  at cycle 1,248 on the checker's older assertion that a terminal status is set
  once, before the bound assertion can see the lost completion.

The faults that hold ready attempts while core 0 is offered a job, and that
delay a continuing result at the record arbiter, are listed in the unit
verification chapter (section Deliberate test bugs in the job table).

The scoreboard's own check was shown to fail on a deliberate test bug. In a
copy of ``bal_tb_env.sv`` outside the project, ``bound_of`` returned the
bound divided by 100, and the small build's bench was built from the copy
(seed 7, short form):

==========================  ===================================================================
Test                        Result
==========================  ===================================================================
``smoke_decode_hard``       fails at cycle 1,433, when tag 0x0101 has counted 942 cycles against
                            its bound of 941. Its record landed after 3,469 counted cycles.
``recover_timeouts``        fails at cycle 4,530, when the RECOVER tag 0x0101 has counted 3,527
                            cycles against its bound of 3,526. Its record landed after 59,289.
==========================  ===================================================================

Both tests pass with the bound as committed, so the periodic check fails a
test as soon as a job passes its bound, long before its record arrives.

Protocol model
~~~~~~~~~~~~~~

``dv/protocol/bal_reread.m`` is a Murphi model of the job table's side of
the re-read, timeout, abort and reset protocol, with the flash sequencer and
firmware around it. ``make model`` checks it with rumur and finds no error
(1,857,030 states after symmetry reduction). On two threads the check took
68 s and 77 s in two runs, and the whole target 72 s and 81 s. Its sizes
are the smallest at which the interesting events collide:

================  =====  ====================================================
Constant          Value  Meaning
================  =====  ====================================================
JOBS              2      RECOVER jobs in the job table
ENTRIES           1      waiting entries, so the second job waits for the first
GENS              2      generations, so the entry wraps onto a reserved one
EPOCHS            2      epochs, so the second reset reuses the first value
RESETS            2      resets in one run
BUFFERS, PAGES    2      read buffers and pages
NET               2      requests and responses the sequencer holds at once
TAGS              2      tags, so an abort can hit two jobs
================  =====  ====================================================

A job is submitted, takes the free entry at its next generation and offers
its read, which the sequencer accepts and later answers with a buffer,
answers with an error, or loses. The job table takes a current answer, drops
a stale one and releases its buffer. An accepted read can time out at any
time until its answer is taken. A job with its buffer starts the DMA read,
and the end of that read decides the job (OK or UNCORRECTABLE). An abort
decides every job of its tag at once, except a job in the middle of its DMA
read, which is decided ABORTED when the read ends. The terminal status
releases the job's buffer, moves an outstanding id to the reserved set and
frees the entry, as the interface specification says (section Re-read
port), and the record follows later. Firmware resets by the sequence of the
interface specification (section Reset): it sets HALT, waits for IDLE,
resets and writes the next epoch, which no request or response may carry.
At the reset the sequencer takes back every buffer that it handed over and
that was not released.

The model checks these properties:

=================================  ==========================================================
Property                           Rule
=================================  ==========================================================
terminal status set twice          a job's terminal status is set once
decode reads a buffer that is not  the DMA read finds the job's own page in a buffer the
its own page                       job holds
buffer released twice              a release finds the buffer handed over
every buffer released once         a buffer in the pool has no holder, and a handed-over
                                   buffer has exactly one, a response in flight or an entry
entry held until terminal status   a held entry belongs to one undecided job, and every
                                   undecided job past its issue holds its entry
no lost tag, record for a tag      every open tag has a job, and no record comes for a tag
with no open job                   without one
reset withdraws a re-read request  IDLE holds at the reset, so no request is offered and no
offer, reset with a DMA read       DMA read is outstanding
outstanding
every job ends (liveness)          once firmware is calm, every job can leave the table and
                                   every buffer can return to the pool
=================================  ==========================================================

The liveness property is rumur's: from every reachable state, a state in
which the property holds must be reachable. A ghost step ``calm`` can be
taken once, after which firmware neither aborts nor sets HALT for a reset
and the sequencer loses no request, so the jobs must end through answers,
errors and timeouts alone. A job that waits for an entry whose next generation is held by a lost
request is exempt, because the interface specification lets it wait until
RR_EPOCH is written. The check shows that the jobs can always end, not that
every order of steps ends them. In a finite model the two agree for every
schedule that, in a state it visits infinitely often, takes each step that
is enabled there infinitely often (a random choice among the enabled steps
is one). So a job can only be kept from ending by a schedule that starves
one step for good. Deadlock detection is off, because a job that is exempt
above may stop the model, and the liveness property catches every other
stop.

The model leaves out the reads of a rung and the READ field (each job has
one read), later rungs, the dispatch queue and the cores, the release queue
and ``rr_rsp_ready``, the timeout queue and RR_TIMEOUT = 0, and a write of
RR_EPOCH without a reset. A job's DMA read and its terminal status are one
step, so the model cannot see a buffer released while an aborted job's read
is still outstanding.

Planted faults
~~~~~~~~~~~~~~

These are deliberate test bugs. ``make model-faults`` runs
``dv/protocol/bal_model_faults.py``, which writes a copy of the model with
one fault at a time, checks it with rumur on one thread, two copies at a
time, and passes only when every copy fails on the error given below. The
run took 3 minutes 9 seconds and 3 minutes 30 seconds in two runs (6
CPU-minutes each), mostly in the three liveness rows, which check the whole
state space.

====================================  ====================================  ===========================================
Fault in the copy                     Error found                           Directed test
====================================  ====================================  ===========================================
a stale answer's buffer is not        every buffer released once            subsystem ``recover_stale``, which ends
released                                                                    with every buffer released
the terminal status does not release  every buffer released once            host ``recover abort``, subsystem
the job's buffer                                                            ``recover_abort`` and every RECOVER test,
                                                                            which end with every buffer released
the sequencer keeps handed-over       every buffer released once            subsystem ``recover_stale`` (the flash
buffers at a reset                                                          model takes them back at its reset)
a timeout clears the request but      every job ends                        subsystem ``recover_timeouts``
never ends the job
a late answer does not free its       every job ends                        host ``recover reserved generation``
reserved id
a reset keeps the reserved ids        every job ends                        host ``recover reserved at reset``,
                                                                            through an assertion of
                                                                            ``bal_recovery_chk`` (see below)
firmware resets without waiting for   reset withdraws a re-read request     the bench's own reset sequence, which
IDLE                                  offer                                 waits for IDLE
issue ignores HALT                    reset withdraws a re-read request     host ``recover halt``
                                      offer
the DMA read ignores HALT             reset with a DMA read outstanding     the HALT assertion of ``bal_dma_chk``
firmware writes an epoch that a       decode reads a buffer that is not     subsystem ``recover_stale`` (answers of
message still carries                 its own page                          the old epoch after a reset)
the epoch check of a response         decode reads a buffer that is not     subsystem ``recover_stale``
                                      its own page
the generation check of a response    decode reads a buffer that is not     subsystem ``recover_stale`` (the entry
                                      its own page                          taken again under its next generation)
the issue guard on a reserved         decode reads a buffer that is not     host ``recover reserved generation``
generation                            its own page
the move of an outstanding id to the  decode reads a buffer that is not     host ``recover reserved generation``
reserved set at the terminal status   its own page                          (timeout) and ``recover abort while
                                                                            issuing`` (abort)
the abort's guard on decided jobs     terminal status set twice             host ``recover abort decided``,
                                                                            subsystem ``abort_full_ring``
====================================  ====================================  ===========================================

The host test ``recover reserved at reset`` covers the row of the reserved
ids at a reset. The only read of a RECOVER job times out and its answer is
held back, so its id is reserved when the test resets the subsystem by the
sequence of the interface specification and writes a new RR_EPOCH. RECOVER
jobs are then placed one at a time. A job that takes another entry keeps it
with a held answer, so the later jobs must take the reserved entry, and each
take of that entry must have the next generation. Once the entry is taken
under the reserved generation, its request must carry the new epoch. The
held answer of the old epoch, with the same entry, read and generation, is
then sent and must be dropped as stale (RR_STALE reads 1) with its buffer
released, and the job must complete OK on its own answer. The interface
specification fixes neither which free entry a job takes nor the generation
of an entry's first take after a reset, so the test reads both from the
first request. On the design ``make test BUILD=small TEST=host SEED=7``
passed with 107,737 checks, and the same command with ``BUILD=large`` with
106,232, before the ordering tests were added. The test takes 1,859 cycles in the small build and 2,209 in the
large build. Timed on the simulation binaries that these commands build, it
adds about 0.6 s to the bench's simulation of about 10 s in each build.

These deliberate test bugs were applied to copies of ``bal_recovery.sv``
outside ``rtl/``, and the host bench was built against each copy for the
small build (seed 7):

* ``zombie_q <= '0;`` removed from the reset branch of the entry state, so
  the reset keeps the reserved ids. The bench fails in the new test at
  478,169 ns (cycle 239,085), the first cycle after the reset, on the
  assertion of ``bal_recovery_chk`` that a reserved id is one still
  unanswered. With the run continued past assertion failures, the
  assertion fails in each of the 55 cycles up to the RR_EPOCH write and the
  test's own checks pass, because that write frees every reserved id too.
  Keeping the reserved ids through the reset alone therefore cannot be seen
  at the ports when firmware follows the reset sequence.
* the same line and ``if (regs_rec_epoch_write) zombie_q <= '0;`` both
  removed, so nothing frees the reserved ids across a reset. The bench stops
  on the same assertion. With the run continued, the new test fails at
  cycle 243,339 with ``ladder 37 took no entry after 6 takes of entry 0``.
  After six takes of the entry and 31 jobs that kept the other entries,
  the next job found no free entry, so the reserved generation was never
  taken again and no stale answer was counted. Every other test of the
  continued run passes.

No test checked that the sequencer offers no request while HALT is set, so
the host test ``recover halt`` was added. As a deliberate test bug,
``&& !regs_rec_halt`` was removed from ``assign req_load`` in a copy of
``bal_recovery.sv`` outside ``rtl/``, and the host bench was built against
that copy for the small build (seed 7). It failed only in the new test, at
cycle 238,454, with all ten requests accepted while HALT was set instead of
the one already offered. On the design the host bench passes on both builds
(seed 7, 108,482 checks small and 106,846 large, with the ordering tests).

These removals give no error: the check that a response's job has the
request outstanding (the entry is freed at the terminal status, so the
check that the entry is held with the same generation already drops the
late answer), the halt guard of submission, the guard that keeps a request
from timing out before it is accepted, and ending an aborted job in the
middle of its DMA read at once (see above). Each was checked the same way
on a copy of the model, in 108 to 115 s.

In the earlier model, which held an entry until its record, removing the
check that a response's job has the request outstanding let a timed-out
read's answer set a second terminal status. That check had no directed
test for the timeout case, so the host test ``recover late timeout`` was
added. As a deliberate test bug, ``(state_q[rsp_id_q.entry] == ENTRY_ISSUE)
&&`` and ``&& outstanding_q[rsp_id_q.entry][rsp_id_q.read]`` were removed
from ``assign rsp_take`` in a copy of ``bal_recovery.sv`` outside ``rtl/``,
so a response is taken whenever its epoch and generation match.
The host bench was built against that copy for the small build (seed 7).
Run as committed, it fails earlier, in its ``recover`` test, on the
assertion of ``bal_recovery_chk`` that an accepted id stays waited on or
reserved until it is answered. So the copy's bench also ran ``recover late
timeout`` right after the ladder test. It failed there on the same
assertion, at cycle 19,404, and with the run continued past assertion
failures the test's own check failed at cycle 19,409 (no stale answer
counted, one expected). On the design the test passes on both builds.

Tests
-----

All tests run on fixed seeds. Each prints its progress and ends with
``TEST <name> PASSED`` or ``TEST <name> FAILED`` and a non-zero exit code.

======================  =========================================================================
Test                    What it checks
======================  =========================================================================
smoke_decode_hard       one DECODE_HARD job on the nominal code with a few bit errors
decode_hard_random      96 jobs (48 in the small build) on random codes, random error counts up
                        to 0.2 % of the frame bits, random byte alignment, rings and weights,
                        random memory latency and backpressure
codeword                frames that are already codewords complete OK in iteration 1 with zero
                        corrections, on every slot
unaligned               decode and encode buffers at arbitrary byte addresses, across 4 KiB edges
backpressure            heavy backpressure and latency on every AXI channel and on AXI4-Lite
slverr_read             SLVERR on the source reads of three jobs gives AXI_ERROR for exactly
                        those jobs, and later jobs run normally
slverr_write            the same for SLVERR on destination writes
slverr_desc             a descriptor fetch error stops its ring (SQ_ERROR, ERR_STATUS.FETCH,
                        error interrupt, HEAD unchanged) while other rings run, clearing the
                        cause does not restart it, and SQ_ERROR restarts it at HEAD
slverr_cpl              an error on a completion write after the data has landed stalls the
                        writer with the record held (CQ_ERROR, STATUS, CQ_TAIL unchanged, error
                        interrupt), later records wait, and CQ_ERROR writes it exactly once
abort_queued            jobs waiting for dispatch complete ABORTED at once without reading their
                        source, an unused tag is ignored. A job counts as waiting when no core
                        had taken it by the time its ABORT write was answered (from the
                        probe), and such a job must never reach a core
abort_decode            aborts while decoding, loading and encoding give ABORTED with an
                        untouched destination, and the next jobs on the same unit are correct
abort_full_ring         aborts of jobs whose records wait on a full completion ring are ignored,
                        a decoding job is aborted, and every tag completes exactly once
abort_slverr_decode     an abort and an SLVERR on the frame load of a DECODE_HARD job in a core,
                        in both orders, described below
abort_slverr_recover    the same for the attempt of a RECOVER job, loading from a re-read buffer
                        that answers SLVERR, at rung 1 and (full form) at rung 0
abort_slverr_encode     an abort and an SLVERR on the source reads of an ENCODE job, the abort
                        at three points of the source read, described under Ordering rows and
                        their tests
abort_load_overlap      a job that loads while an aborted job's load drains must run as the
                        model says, described under Ordering rows and their tests
recover_abort_error     an abort before and after a re-read error and a re-read timeout of one
                        ladder, described under Ordering rows and their tests
tag_reuse               tags reused after completion, several jobs in flight with one tag, and
                        an abort that hits every job with a shared tag
slot_busy               SLOT_COMMIT and CLEAR on a busy slot answer SLVERR and change nothing,
                        the slot takes a new code once free, a cleared slot makes descriptors
                        invalid, malformed slot contents and partial strobes are refused
reset_traffic           halt, wait for IDLE and reset with jobs in flight, register accesses in
                        the first cycle after reset, reset values, then correct jobs, twice
invalid_desc            unknown opcodes, RECOVER, empty slots and bad read counts complete
                        ABORTED with INVALID and touch no data, between valid jobs
encode                  ENCODE on every test code against the model, and a singular slot
                        giving ABORTED with INVALID and no output
encode_decode           ENCODE, then DECODE_HARD of the encoder's own output with bit errors
irq_coalesce            interrupt by count (including a count of 0), by time, timer restart
                        on a CQ_HEAD write, and IRQ_ENABLE masking
throughput_hard         back-to-back DECODE_HARD jobs on the nominal code, reported below
decode_hard_nominal     96 jobs (48 small) on the nominal code with random error counts up to
                        0.3 % of the frame bits, random alignment, rings, weights and doorbell
                        batching, random memory latency and backpressure
dual_core               64 nominal jobs (24 small) that keep every core busy. Every job reaches
                        exactly one core, every core decodes, the two cores of the large build
                        hold jobs in the same cycles, and STAT_CORE_BUSY(c) equals the cycles
                        in which ``core_stats_busy`` of core c was high
mixed_dc                dc 24 frames alternating with dc 12 frames on one ring, first with the
                        dc 12, Z 16 shortened code and then with dc 12, Z 128. Some core must
                        take a dc 12 job right after a dc 24 job or the reverse
parity_errors           one bit error in every parity symbol, the last included, of the
                        dc 12, Z 16 shortened code and the nominal code. The model and the
                        design must both correct every frame. The test fails and lists the
                        jobs still outstanding when no record arrives for 50,000 cycles
shortened_errors        one bit error in each of the three stored symbols at each side of the
                        removed shortened range, then two to four random symbol errors within
                        eight symbols of it, on the two shortened codes
iteration_time          target 1, described below
fer_rtl                 frames read through the NAND channel model at the three points of
                        ``make fer``, described below
stats                   every statistics register against the test's own counts from the
                        records it checks, described below
decode_soft             DECODE_SOFT with 1, 2, 3, 4 and 7 reads drawn by the NAND channel model,
                        each through an LLR table fitted to its read count, against the model,
                        with reads answered 300 to 600 cycles late and two ENCODE jobs beside
                        the first seven-read job, so that eight or more read bursts of the
                        loader, the encoder and the fetcher are outstanding together
recover_ladder          RECOVER jobs that succeed at every rung, fail at the last rung and stop
                        at a shorter last rung, with the records' rung, iterations and counts
recover_errors          a re-read error on rung 0's read and on a later rung's read, and a
                        timeout, each ending the ladder with its reason, and the stale answers
                        counted in RR_STALE
recover_abort           aborts while a ladder waits on rung 0's read and on rung 1's read; the
                        late answers are dropped, counted as stale and released
recover_stale           a timed-out read answered while its entry serves a new job, and reads
                        answered after a reset with a new epoch
recover_many            32 waiting entries full while decodes run, and a 33rd ladder that waits
                        for a free entry
recover_mid_soft        an abort, another ladder's re-read error and a stale error answer, each
                        timed into a running rung 1 soft decode
table_busy              writes to an LLR table and a ladder named by jobs in flight are refused
                        and change nothing
recover_timeouts        one RECOVER through every rung of the ladder with RR_TIMEOUT 1,500 and
                        every read answered 16 cycles before its timeout. The record must match
                        the model, come after the seven waits and within the ladder bound
write_meets_read        an ENCODE job writes its frame over bytes that a DECODE_HARD job in
                        flight reads, described under Ordering rows and their tests
slverr_output           the destination after an AXI error, described under Ordering rows and
                        their tests
halt_bursts             no AXI address after the cycle after the effect cycle of a HALT write,
                        described under Ordering rows and their tests
abort_attempt_end       ABORT written in the last cycles of a RECOVER job's rung 0 attempt, which
                        ends UNCORRECTABLE below the last rung, described under Ordering rows and
                        their tests
slverr_encode_output    an ENCODE job whose output write is answered SLVERR, then the next ENCODE
                        job, described under Ordering rows and their tests
abort_finish_sweep      ABORT moved one cycle a trial over the last source beat and over the
                        first output write of a DECODE_HARD and an ENCODE job, described under
                        Ordering rows and their tests
abort_error_meet        ABORT moved one cycle a trial over an SLVERR on the source and on the
                        output of a DECODE_HARD and an ENCODE job, described under Ordering rows
                        and their tests
units_finish_together   the records of the core and the encoder, and in the large build of two
                        cores, due at the completion writer in one cycle or adjacent cycles,
                        described under Ordering rows and their tests
======================  =========================================================================

Corner cases
~~~~~~~~~~~~

==================================================  ==========================================
Corner case                                         Test
==================================================  ==========================================
a single error at every parity position             parity_errors
shortened slots with errors next to the shortened   shortened_errors
range
one core alternating between dc 12 and dc 24        mixed_dc
ties between second LLRs during pre-sorting         ``cnp`` unit suite, cover point
                                                    ``bal_cnp_presort_chk.second_llr_tie``
a re-read error or abort arriving mid soft decode   recover_mid_soft
an abort and a load read error of one job in a      abort_slverr_decode, abort_slverr_recover
core, in either order
a frame that is already a codeword                  codeword
an AXI error on the completion write after the      slverr_cpl
data has landed
both cores busy at once                             dual_core (one core in the small build)
==================================================  ==========================================

Abort meeting a load error
~~~~~~~~~~~~~~~~~~~~~~~~~~

A job in a core completes AXI_ERROR when a read of its frame load has an
error response, also when the response arrives after the abort has reached
the job (interface specification, section Abort). The two tests arm SLVERR
on the job's load buffer, the source of a DECODE_HARD job or one re-read
buffer of a RECOVER attempt, and bring the abort and the error to the ports
in a fixed order:

* Abort first. The buffer's read data is held from the start, so the
  loader's bursts are issued and answered by nothing. Once an erroring burst
  has been issued, ABORT is written, and its response comes before any
  SLVERR beat.
* Error first. The data flows until the first SLVERR beat has been handed
  over, and the rest of the buffer is then held before ABORT is written.

In both orders the test checks that reads of the load are still held when
ABORT is written, submits a DECODE_HARD job while they are held, so that it
can queue on the same core behind the drained beats, and checks that the
aborted job writes no record for 400 cycles while its reads stay held. The
data is then released. The record must have STATUS AXI_ERROR, INVALID, RR_ERROR
and RR_TIMEOUT clear, zero counts, the job's ring and RUNG 0 for DECODE_HARD
or the failing attempt's rung for RECOVER. A RECOVER ladder must request no
read beyond that rung, write nothing to its destination and release every
buffer. The later job, and more jobs until one has run on the aborted job's
core, are held to the model. The flash model arms the failing re-read buffer
as it presents the answer, before the subsystem can take the address.

On the design both tests pass with seed 7 in the small build (full and
short form) and in the large build (full form). In the small build the core
took the later job only after the held reads had been released, in every
phase, so no job queued behind the drained beats. In the large build the
other core took it, and the jobs that followed reached the aborted job's
core after the drain.

As a deliberate test bug, the load answer's status in a copy of
``bal_iter_ctrl.sv`` outside ``rtl/`` was changed from
``load_ctrl_done.error ? STATUS_AXI_ERROR : STATUS_ABORTED`` to
``(load_ctrl_done.error && !entry_q[e].abort_requested) ? STATUS_AXI_ERROR :
STATUS_ABORTED``, so an abort hides a load error. Both tests failed in all
four of their phases, each with ``status 3, expected AXI_ERROR (2) after an
error response to a load read``, while ``slverr_read`` and ``abort_decode``
passed on the same copy.

A second deliberate test bug, in a copy of ``bal_loader_fetch.sv``, let the
fetch stage finish as soon as it was stopped, with ``|| stop_q`` added to
``completed_q == issued_q`` in ``assign finished``, so an aborted load is
answered before its issued reads drain. Both tests failed in every phase on
the drain assertion of ``bal_loader_chk`` and on their own checks: the
record was written while the load's reads were held, its status was
ABORTED, and the later DECODE_HARD job, which the core now took during the
hold, completed AXI_ERROR on the drained SLVERR beats. ``abort_decode`` fails
on the same assertion.

Ordering rows and their tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The interface specification gives the outcome wherever two requests meet
(section Ordering). The table lists the rows that concern jobs, records and
reset, with the tests that check them. The register rows are checked in the
host unit bench (unit verification chapter). A test is named only where its
checking code holds the outcome. Where two events must meet in one cycle,
the subsystem tests cannot place them there from the ports, and no test
counts whether such a cycle occurred.

==================================  ===========================================================================
Row                                 Tests and what they check
==================================  ===========================================================================
abort and a job finishing           ``abort_finish_sweep``: the abort response moved over the last source
                                    beat and the handshake over the first output write, one cycle a trial,
                                    for DECODE_HARD and ENCODE. ABORTED when the response came first, the
                                    model's record when the output write came first, either in between,
                                    and no output write from an ABORTED job.
                                    ``abort_decode``: aborts while loading, decoding and encoding complete
                                    ABORTED with the destination untouched, and the next jobs of the unit
                                    match the model. ``abort_full_ring``: aborts of jobs whose records
                                    wait on a full completion ring are ignored, and their records are the
                                    model's. ``recover_abort``: an abort while a ladder writes its output,
                                    and one while its record is held by a stopped writer, are ignored. Host
                                    ``abort``: the bench's units keep a result that they present in the
                                    abort's cycle, or are about to present, and the record must carry it
abort and an AXI error of one job   ``abort_slverr_decode`` and ``abort_slverr_recover``: AXI_ERROR in both
                                    orders for a job in a core (section Abort meeting a load error).
                                    ``abort_slverr_encode``: AXI_ERROR for an ENCODE job aborted before its
                                    first SLVERR beat, between an SLVERR burst and its last source beat, and
                                    after its last source beat. ``abort_error_meet``: the abort handshake
                                    moved one cycle a trial over an SLVERR on the first source beat and on
                                    the first output write response of DECODE_HARD and ENCODE jobs, and
                                    AXI_ERROR in every trial with an error response
abort and a re-read response        ``recover_abort``: aborts while a ladder waits on rung 0's read, and on
                                    rung 1's read after rung 0's answer was taken. Each late answer is
                                    counted in RR_STALE, and every buffer is released by the end of the
                                    test. Host ``recover abort`` and ``recover abort while issuing``: every
                                    buffer released and no answer left waiting. Host ``order abort
                                    answer``: the answer placed from four cycles before the abort handshake
                                    to eight after it, stale after the abort response, and every buffer
                                    released once
abort and a re-read error or        ``recover_abort_error``: the four orders, described below. Host
timeout                             ``recover abort decided``: an abort after a re-read error, while the
                                    failure waits for a record slot, leaves the failure's record
two units finishing together        ``units_finish_together``: the records of the core and the encoder, and
                                    in the large build of two cores, due at the completion writer from 3
                                    cycles apart in one order to 3 in the other, one record per job that
                                    matches the model. Every subsystem test holds each tag to exactly one
                                    record. ``unaligned``,
                                    ``backpressure``, ``slverr_read``, ``slverr_write``, ``reset_traffic``
                                    and ``decode_soft`` run ENCODE and decode jobs side by side, and
                                    ``dual_core`` runs both cores of the large build. Host ``traffic``
                                    runs every opcode over four rings
completion ring full                ``abort_full_ring``: a ring of four entries holds three records while
                                    eight jobs have finished, and every tag completes exactly once after
                                    the entries are handed back. Host ``full ring``: 40 jobs through a ring
                                    of four entries
record and its job's data           every subsystem test: the memory model commits write data with its
                                    response, and a record's write address must follow the last data
                                    response of its job (section Checks in every test). ``slverr_cpl``:
                                    the failing record write comes after the job's data has landed
completion write error and later    ``slverr_cpl``: CQ_TAIL stays, no record lands during the stall, three
records                             later jobs wait, and the retry writes the held record once at its entry
                                    before the others. ``recover_abort_error``: records of ended ladders
                                    wait behind the stall and are written after the retry. Host
                                    ``completion error``
a job's data write and another      ``write_meets_read``: with the encoder held, the decode must give the
job's read of the same bytes        old bytes' result, with the decode's reads held, the new frame's. In free
                                    rounds a decode whose reads all came before or after the frame landed
                                    must give that result, and one whose reads met the landing may give
                                    either or that of a mix. Each job has one record
HALT set and a new burst            ``halt_bursts``: HALT written 0 to 7 cycles after core 0 takes a job,
                                    with every address taken in the cycle it is offered and the write
                                    responses held from the handshake on. No read or write address may be
                                    taken after the cycle after the effect cycle, every burst completes,
                                    and every job then runs to the model's record. Host ``order halt
                                    request`` holds the re-read port to the same bound
AXI error response and a job's      ``slverr_output``: a read error on the first source byte of a
output                              DECODE_HARD and of an ENCODE job, and a write error on the first and
                                    on the last output byte of two decodes of a frame whose error-free
                                    decode is the reference. The read error jobs write no destination byte,
                                    and every output byte 512 or more bytes from the failing byte holds the
                                    reference output. ``slverr_read`` and ``slverr_write`` check only the
                                    status
reset and traffic                   ``reset_traffic``: reset with jobs in flight, twice, after which a
                                    record of a discarded job would name a tag with no job and fail, and
                                    register accesses from the first cycle after the reset. Every test:
                                    no ready, valid or irq while ``rst_n`` is low and for three cycles after
                                    it, and no burst outstanding at the reset. ``recover_stale``: answers
                                    of the old epoch after a reset are dropped as stale
reset and a register access in      host ``order reset access``: a write and a read taken before a reset in
progress                            mid-traffic get no response, and a write and a read offered from the
                                    first cycle after the reset are answered
==================================  ===========================================================================

Four subsystem tests were added for the gaps of the table.

``abort_slverr_encode`` arms SLVERR on the whole source of an ENCODE job
and writes ABORT at one of three points of the source read, each point in
two rounds in the full form and one in the short form. Before the first
SLVERR beat, the source reads are held from the start and ABORT is written
once an erroring burst has been issued. Between an SLVERR burst and the last
source beat, the reads run until one whole burst has been answered SLVERR,
the rest of the source is then held, and ABORT is written 400 cycles later.
After the last source beat, the completion writer is first stalled by a
failing record write of a DECODE_HARD job, every source beat is answered
SLVERR, and ABORT finds the ENCODE job with its record held back. An error
response decides the status over the abort (interface specification,
section Abort at the ports), so every round must end with one AXI_ERROR
record and no destination byte written. In the first two points the test
also checks that reads of the source are still held when ABORT is written,
that no record is written while they stay held for 400 more cycles, and
that the last source beat comes after the abort response. Two later ENCODE
jobs must match the model.

The test passed in the small build with seed 7 in the full form (13,123
cycles), with every round ending AXI_ERROR. Between an SLVERR burst and the
last source beat the abort was written with 11 and 6 SLVERR beats and one
whole burst handed over, and two bursts still held. After the last source
beat it was written with all 33 beats answered SLVERR. The short form and
the large build have not run with the three points. The encoder unit bench
expects the same: it requires AXI_ERROR for every job with a read error,
aborted or not.

``abort_load_overlap`` aborts a job while its source reads are slow (read
data valid in a quarter of the cycles), with a DECODE_HARD job behind it in the same
doorbell. The aborted job uses a slot with an iteration limit of 63 and a
frame beyond correction, so it is still in its core when ABORT is written.
The abort moves from 8 to 154 cycles after the job's first read, over 12
rounds (6 in the short form). The later job must complete with the model's
status, iterations, counts and data, and the aborted job with one ABORTED
record. The test records which core took each job and when (from the core
probe), and the read bursts of both sources at the AXI port. It fails unless
the later job was taken by the aborted job's core after the abort and before
the aborted job's record in at least one round. In the large build every
other round first places a job whose reads are held until the later job has
a core, so that the later job must wait for the aborted job's core, and the
other rounds leave the second core free. The large build must also have a
round in which the later job's reads run while the aborted reads drain.

In the small build (seed 7, full form) 11 of the 12 aborts came while
reads of the aborted load were outstanding, and in each of these rounds the
core took the later job 13 cycles after the last read beat of that load. In
the other round the abort came 24 cycles after that beat, and the core took
the later job 429 cycles after it. In every round the later job was taken
20 to 35 cycles before the aborted job's record. No round had a core take a
job while reads of its own aborted load were outstanding, so that case was
not reached from the ports.

``recover_abort_error`` runs four ladders whose only read of rung 0 ends
them:

* Abort, then re-read error. The error answer is held until the job is
  ABORTED at rung 0, and it must then be counted in RR_STALE.
* Abort, then timeout (RR_TIMEOUT 400). The job is ABORTED, and no second
  record may follow during the next 1,000 cycles. The answer, sent after
  that, must be counted in RR_STALE.
* Re-read error, then abort. The completion writer is stopped on a
  DECODE_HARD job's record before the ladder is placed. Once its read has
  been requested, 40 invalid descriptors are placed, whose records fill the
  record path until fetching stops. The error answer is then sent, so the
  ladder's failure waits for the record path when ABORT is written 100
  cycles later. After the retry the record must be UNCORRECTABLE with
  RR_ERROR and RUNG 0.
* Timeout, then abort. The same with RR_TIMEOUT 2,000 and the answer held,
  and ABORT written 100 cycles after RR_TIMEOUT + 8. The record must be
  UNCORRECTABLE with RR_TIMEOUT, and the late answer must then be counted in
  RR_STALE.

Each ladder must request one read, every buffer must be released, and one
or two later ladders (short and full form) must match the model.

Before these tests, the scoreboard compared a record's RING only to tell
jobs that share a tag apart. It now fails every record whose RING differs
from the submission ring that the test wrote the descriptor to.

``write_meets_read`` places a noisy codeword of the nominal code in the
destination of an ENCODE job, and a DECODE_HARD job whose descriptor reads
that buffer as its frame. The expected results of both frames come from the
model, the old one from the buffer before the jobs start and the new one
from the buffer once the whole frame has landed. The record of the decode
must match one of them, and its user data is compared with that one. Two
rounds fix the order. In the first, the encoder's source reads are held
until the decode has its record, and the record must be the old frame's. In
the second, the decode's reads are held until the encoder has its record,
and the record must be the new frame's. Then 12 free rounds (6 in the short
form) place the decode 0 to 330 cycles after the encode (0 to 300 in the
short form). The memory model's cycles decide what a free round allows: the
old frame's result when the decode's last frame beat came before the first
byte of the new frame landed, the new frame's when its first frame read was
issued after the last byte landed, and otherwise either one or a decode of
mixed bytes. A decode of mixed bytes must complete once, OK or
UNCORRECTABLE, and its counts and data are not checked. The test fails when
no free round had frame reads while the frame landed.

The interface specification (section Descriptor) leaves the order free
for every byte, so a read that meets a write of several bursts can see any
mix of old and new bytes. The test passed in the small
build with seed 7. In the full form 6 of the 12 free rounds had frame reads
while the frame landed, and one of them decoded mixed bytes. In the short
form 3 of the 6 free rounds met and none decoded mixed bytes. The test has
not run in the large build.

As a deliberate test bug, the ENCODE job's record was offered before its
last write response, and the test failed in its first round (section
Deliberate test bugs for the ordering tests).

``slverr_output`` decodes a noisy frame of the nominal code without errors
first, and its checked output is the reference. Two more decodes of the
same frame (``tb_job_decode_at``) then get an SLVERR on the first and on the
last byte of their destination. A burst holds at most 512 bytes, so every
byte 512 or more bytes away from the failing one is in a burst answered OKAY
and must hold the reference output. A DECODE_HARD and an ENCODE job with an
SLVERR on the first byte of their source must write no byte of their
destination. All four records must be AXI_ERROR. The test can fail on a
one-line fault in the DMA write client that ends a request's bursts at its
first error response, or on one that lets a job with a read error reach its
output stage. The first, planted as a write client whose beats carry no
strobes after the first error response, made the test fail (section
Deliberate test bugs for the ordering tests), and the second has not been
planted. ``slverr_encode_output`` checks the ENCODE output after a write
error. In the small build with seed 7 the test passed, and the two
write-error decodes wrote 704 and 590 bytes of their 1,056.

``halt_bursts`` runs 16 trials (8 in the short form) with the memory taking
every address in the cycle it is offered. Each trial submits four jobs and
writes CTRL with HALT from 2 to 9 cycles after core 0 takes a job, so that
the write meets the start of a frame load. The bench drives this write itself
and notes its handshake cycle. Write responses are held from then on, so the
count of outstanding write bursts can only rise, and a rise is a write
address taken. The first read address after the cycle after the effect cycle
is noted by a read watch over the whole address space. For 400 cycles no
address of either kind may be taken, and once the responses are let go
every burst must complete with no address taken for 300 more cycles. HALT is
then cleared and every job must end with the model's record. A write response
handed over in the cycle of a new write address would hide that address. In
the small build with seed 7, 5 of the 16 trials had the frame load's first
read address in the effect cycle or the cycle after it, and in the trials
that wrote HALT one or more cycles earlier no address followed. With a
planted fault that lets the DMA see HALT one cycle late, the six trials that
wrote HALT 7 to 9 cycles after core 0 took a job failed, each with a read
address taken three cycles after the handshake (section Deliberate test bugs
for the ordering tests). Neither test has run in the large build.

``abort_attempt_end`` runs RECOVER jobs on the dc 12, Z 16 shortened code
with ITER_LIMIT 2 and a ladder of two rungs: rung 0 with READS 1 and rung 1
with READS 3 and a table fitted to a drift of 0.7 V, with rung 2 left at
READS 0 (LENGTH 2). Each job has LADDER 1 and a page drawn at a spread of
0.3 V and a drift of 0.7 V, about 8 % of read 0's bits in error, whose rung
0 ends UNCORRECTABLE in the model. The memory answers every burst after 16
cycles and the flash model accepts every request at once and answers it 4
cycles later, so every attempt runs to the same cycle. A first job without
an abort gives the cycles from the rung 0 attempt's dispatch to the core's
verdict (``core_stats_iter_valid``) and to its result (``core_stats_busy``
falling). Each later trial writes ABORT on the AXI4-Lite channels so that
its effect cycle falls before the verdict (a quarter of the trials), from
the verdict up to the result (half) or at or after the result (the rest).
The test has 24 trials, 8 in the short form. The port watches of the flash
and memory models give the start of every request offer, every response
handshake, the read beats of the job's re-read buffers and its first output
write. An ABORTED record must have no request offered after the abort
response, RR_STALE must rise by at least the answers handed over after the
response and by no more than the answers to reads 1 and 2, and no output
write may come before the abort handshake. A record with the job's own
status is allowed only when the abort response came at or after the last
source beat of the rung 1 attempt, and RR_STALE must then be unchanged.
Every buffer must be released by the end of each trial. The log counts the
trials of each window, and a window without a trial fails the test.

``slverr_encode_output`` runs four rounds, two on the nominal code and two
on the dc 16, Z 96 code. In each round an ENCODE job gets SLVERR on the
first (even rounds) or last (odd rounds) byte of its destination and must
complete AXI_ERROR. Its source is a copy of the source of the round's next
ENCODE job, which then runs on the same encoder and must match the model.
Every byte of the failing job's destination 512 or more bytes from the
failing byte lies in a burst answered OKAY and must equal the next job's
frame.

Both tests pass in the small build with seed 7 in their short form
(``abort_attempt_end`` with 8 trials: 2 before the verdict, 4 between the
verdict and the result and 2 with or after the result, every one ending
ABORTED). On the RTL before the job table's abort mark,
``abort_attempt_end`` fails: trials whose abort comes after the verdict end
OK or UNCORRECTABLE at rung 1 with the abort response long before the last
source beat of the rung 1 attempt. Neither test has run in the large build
or in its full form. The planted fault of ``slverr_encode_output`` was run
in the short form (section Deliberate test bugs for the ordering tests).

On the design, ``abort_load_overlap`` and ``recover_abort_error`` pass in
the small build with seed 7, in the full and the short form. The two tests
have not run in the large build.
``make test BUILD=small SEED=7 TEST=top FORM=short`` then ran every
subsystem test with the RING check, before the encoder kept a read error
through an abort and before ``abort_slverr_encode`` took its three points.
It reported 41 tests passed and ``abort_slverr_encode`` failing as a known
issue in its error-first rounds, with 686 records checked and a largest
ladder bound ratio of 0.1681 (``recover_timeouts``).

Three more tests drive the rows of an abort and a job finishing, an abort
and an AXI error of one job, and two units finishing together to their
meeting cycles. They run on the dc 12, Z 16 shortened code, whose jobs are
short, and decode codewords, which the model decodes OK in one iteration.
The memory answers every burst 16 cycles after its address or its last W
beat. Each job is placed through a doorbell that the bench writes on the
AXI4-Lite channels, noting its handshake cycle. A lone job first gives the
cycles from that handshake to the port event that the test aims at, and the
trials are then placed around it. Every trial is judged by the cycles that
the memory model saw at the ports, and a test fails when a case that it
aims at is never reached. A job's first output write can come at another
cycle from job to job, by up to 61 cycles for the core and 7 for the encoder
in the small build. So when ``abort_finish_sweep`` or
``units_finish_together`` has missed a case after its sweep, it aims up to 6
more trials (12 in the full form) at it, using the latest cycle seen.

``abort_finish_sweep`` moves the ABORT write one cycle a trial. The first
sweep places its response from 3 cycles before the job's last source beat
to 3 cycles after it, and the second places its handshake from 3 cycles
before the first output write to 3 cycles after it (6 cycles each way in the
full form). The record must be ABORTED when the abort response came before
the last source beat, and the model's when the first output write came
before the abort handshake. In between either is allowed, and an ABORTED job
must have made no output write. The test also fails when a first output
write comes before the last source beat, because rules 2 and 3 of section
Abort at the ports would then both apply. For each opcode it needs trials
with the abort response 1 or 2 cycles before the last source beat, at it or
1 cycle after it, and with the handshake at the first output write or 1
cycle before it and 1 or 2 cycles after it.

``abort_error_meet`` arms SLVERR on the first byte of the job's source or
of its output, so that the first source beat or the first output write
response is an error response. A lone job gives the cycle of that response,
and ABORT is then written with its handshake from 9 cycles before it to 3
after it for a source error (12 and 6 in the full form), and from 3 before
to 3 after for an output error (6 in the full form). Every trial with an
error response must end AXI_ERROR, and a trial without one is held to the
rules of ``abort_finish_sweep``. For each opcode and error the test needs a
trial with the error response before the abort handshake and one at or
after it. For a source error it also needs one with the error response
between the handshake and the abort response, and one with it after the
abort response, while the job's issued reads drained.

``units_finish_together`` cannot see a record reach the completion writer.
The ports show each job's last data write response and the write address of
the burst that carries its record, and a lone job gives the cycles between
the two, 17 for a core and 14 for the encoder in both builds. A record is
taken as due at the writer that many cycles after its job's last response.
One job is placed through its doorbell. The source reads of the other job
were issued earlier and are held by the memory model, which lets them go a
chosen number of cycles before or after that doorbell and answers that job's
output writes 64 cycles later than the other's. Their output bursts are then
far apart when their last responses come together, so neither job waits for
the other on the write channel. The sweep moves the two due cycles from 3
cycles apart in one order to 3 in the other (6 in the full form), one cycle
a trial. The scoreboard holds each job to one record that matches the model,
and the test needs a trial with the records due in one cycle or the held
job's 1 cycle first, and one with them due in one cycle or the other job's 1
cycle first. In the small build the two jobs are a DECODE_HARD on the core
and an ENCODE on the encoder. The large build also runs two DECODE_HARD
jobs, which must have run on different cores in some trial.

=====================  =====  =====  =======  ============================================
Test                   Build  Form   Cycles   Cases reached
=====================  =====  =====  =======  ============================================
abort_finish_sweep     small  short  14,363   every case of both opcodes in 2 trials
abort_finish_sweep     small  full   24,850   every case in 1 to 3 trials
abort_finish_sweep     large  full   15,708   every case in 1 to 3 trials
abort_error_meet       small  short  15,988   every case, AXI_ERROR in all 44 trials
abort_error_meet       small  full   26,486   every case, AXI_ERROR in all 68 trials
abort_error_meet       large  full   17,344   every case, AXI_ERROR in all 68 trials
units_finish_together  small  short  14,318   due within 1 cycle in 3 of 7 trials
units_finish_together  small  full   23,353   due within 1 cycle in 3 of 13 trials
units_finish_together  large  full   24,491   due within 1 cycle in 4 of 13 trials for the
                                              core and the encoder and in 4 of 13 for two
                                              cores
=====================  =====  =====  =======  ============================================

These runs used seed 7. The short forms also passed with seeds 1 to 6 and
8 in the small build. On the design every trial whose abort response came up
to 4 cycles after the last source beat (7 in the full form) ended ABORTED,
and every trial whose abort handshake came from 3 cycles before the first
output write on (6 in the full form) kept the model's record. No trial was
placed between these points. Records due within one cycle of each other
were written in one burst, in either
order within it. With two or more cycles between them, the later record was
written in its own burst 32 cycles after the earlier one. The three short
forms take 44,669 cycles and 23 to 27 CPU-seconds in all on a loaded machine,
uninstrumented, and their instrumented run in continuous integration has not
been timed. Each of the three short forms failed on a deliberate test bug
aimed at its own row, in the small build with seed 7 (section Deliberate
test bugs for the ordering tests). With the fault aimed at
``units_finish_together``, a bound checker stopped the run first. The faults
have not been run in the large build or in the full forms.

Deliberate test bugs for the ordering tests
"""""""""""""""""""""""""""""""""""""""""""

These are deliberate test bugs. The rows of ``bal_loader_fetch.sv``,
``bal_job_table.sv`` and ``bal_host_pkg.sv`` that give no line were each
applied to a copy of one RTL file outside ``rtl/``, and the small build's
bench was built from a file list that named the copies in place of the
originals (seed 7, short form). To save builds, one bench carried the
faults of several units. The loader copy was built with copies of
``bal_encoder.sv`` and ``bal_job_table.sv`` whose faults touch only ENCODE
jobs and RECOVER jobs, which ``abort_load_overlap`` does not run, and the
``bal_job_table.sv`` and ``bal_host_pkg.sv`` rows share one bench with that
copy of ``bal_encoder.sv``. The failure messages show which fault each test
caught. The other rows were each planted in their own copy of the whole
tree, and ``make test BUILD=small SEED=7 TEST=<test>`` ran the test on the
copy, in the full form unless the result says short form (``FORM=short``).
Their line numbers are those of the copy. A copy of the unchanged tree
passed the three tests with the same command. The copies of the last three
rows also ran ``abort_decode``, ``abort_slverr_decode``,
``abort_slverr_encode``, ``abort_attempt_end``, ``dual_core``,
``encode_decode`` and the other two of ``abort_finish_sweep``,
``abort_error_meet`` and ``units_finish_together`` in the short form, all
of which passed on a copy of the unchanged tree.

============================  ===========================================  =========================  ==========================================
Copy of                       Change                                       Test                       Result
============================  ===========================================  =========================  ==========================================
``bal_loader_fetch.sv``       ``|| stop_q`` added to ``completed_q ==      ``abort_load_overlap``     fails in all 6 rounds. The later
                              issued_q`` in ``assign finished``, so an                                DECODE_HARD job completes UNCORRECTABLE
                              aborted load is answered before its reads                               after 20 iterations, where the model
                              drain                                                                   gives OK in 3. In round 0 the core took
                                                                                                      it while the aborted reads drained.
                                                                                                      The assertion at line 75 of
                                                                                                      ``bal_loader_chk`` fails as well
``bal_encoder_control.sv``    the status of a job ended without output     ``abort_decode``           fails in all three rounds that abort while
line 424                      set to ``STATUS_AXI_ERROR`` in place of                                 encoding. Each aborted ENCODE job, with no
                              ``wait_context.read_error ?                                             error response, completes with status 2
                              STATUS_AXI_ERROR : STATUS_ABORTED``                                     (AXI_ERROR) where ABORTED is expected.
                                                                                                      ``abort_slverr_encode`` expects AXI_ERROR
                                                                                                      in every round, so it cannot catch this
                                                                                                      fault
``bal_job_table.sv``          ``&& !(entry_valid_q[abort_pick] &&          ``recover_abort_error``    the ladders ended by the re-read error
                              recovery_job_table_failed[...])`` removed                               and by the timeout complete ABORTED,
                              from ``assign abort_hit_waiting``, so an                                where UNCORRECTABLE is expected, and the
                              abort ends a ladder whose failure waits                                 assertions at lines 589 and 599 of
                              for the record path                                                     ``bal_job_table_chk`` fail
``bal_host_pkg.sv``           ``image[97:96] = record.ring`` replaced by   every test with records    ``unaligned`` fails with 9 errors, each
                              ``image[97:96] = 2'd0``, so every record     of rings 1 to 3            ``RING 0, its descriptor was written to
                              names ring 0                                                            ring N`` and no other error.
                                                                                                      ``smoke_decode_hard``, on ring 0 only,
                                                                                                      passes
``bal_top.sv`` line 573       ``.dma_enc_wr_done`` driven by the           ``write_meets_read``       fails in its first round (read first) by
                              encoder's last write beat taken by the DMA                              cycle 5,046. The record came before the
                              (``client_dma_wr_valid``,                                               frame had landed, so the frame differs
                              ``dma_client_wr_ready`` and                                             from the model at byte 0 and has a nonzero
                              ``client_dma_wr_last`` of its client) in                                syndrome, and the rest of the frame is
                              place of the DMA's ``wr_done``, so the                                  written after the record. The run stops at
                              ENCODE record is offered before its last                                the error limit before the write-first
                              write response                                                          round
``bal_encoder_control.sv``    ``&& !input_context.aborted`` added back to  ``abort_slverr_encode``    fails at cycles 1,059, 2,299, 7,313 and
line 264                      the read error condition, reverting the fix                             8,553, in both rounds of the abort before
                              that keeps an encoder read error through an                             the first SLVERR beat and of the abort
                              abort, so an abort before the last source                               between an SLVERR burst and the last
                              beat hides the read error                                               source beat, with status 3 (ABORTED) where
                                                                                                      AXI_ERROR is expected. The rounds with the
                                                                                                      abort after the last source beat pass
``bal_dma.sv``                lines 89 and 90: a flop ``halt_late_q``      ``halt_bursts``            full form: fails in the six trials that
                              takes ``halt`` every cycle and drives the                               wrote HALT 7 to 9 cycles after core 0 took
                              ``halt`` input of both engines (lines 100                               a job, each with a read address taken
                              and 131), so the DMA sees HALT one cycle                                three cycles after the handshake (the
                              late                                                                    first at cycle 9,690). The assertion at
                                                                                                      line 187 of ``bal_dma_chk`` fails in each
                                                                                                      of them
``bal_dma_wr_align.sv``       line 260, with the buffer's read data        ``slverr_output``          full form: fails at cycle 9,692. The
                              renamed ``read_word_raw`` (lines 101 and                                decode with the error on output byte 0
                              257): a beat read from the write buffer                                 wrote no byte, where the design writes
                              while ``resp_error_q`` is set has no                                    704, and all 544 bytes from byte 512 on
                              strobes, so the bursts of a request read                                differ from the reference. The other three
                              out after its first error response write no                             jobs behave as on the design, and no
                              byte                                                                    assertion fails
``bal_dma_wr_align.sv`` line  ``resp_error_q <= 1'b0;`` removed from the   ``slverr_encode_output``   short form: fails in all four rounds, 4
304                           ``resp_final`` branch, so an error response                             errors in 4,717 cycles. The next ENCODE
                              of one write request stays set for the                                  job completes AXI_ERROR where the model
                              client's next request                                                   gives OK, the first by cycle 1,626, and
                                                                                                      its output matches the model. No assertion
                                                                                                      fails
``bal_encoder_control.sv``    ``input_valid_q`` replaced by ``1'b0`` as    ``abort_finish_sweep``     short form: fails at cycles 12,488 and
line 261                      the first argument of ``abort_hits`` in the                             12,644, in the two ENCODE trials whose
                              input stage, so an abort that reaches an                                abort response came 2 and 1 cycles before
                              ENCODE job while its source is read is                                  the last source beat, with status 0 (OK)
                              ignored                                                                 where ABORTED is expected. The DECODE_HARD
                                                                                                      trials pass and no assertion fails.
                                                                                                      ``abort_decode`` fails as well, with an
                                                                                                      ENCODE job aborted while encoding that
                                                                                                      completes OK
``bal_loader_fetch.sv``       ``&& !stop_q`` added to the condition that   ``abort_error_meet``       short form: fails in 12 of the 13
line 95                       sets ``error_q``, so an error response to a                             DECODE_HARD trials with an SLVERR on the
                              load read is lost once the abort has                                    source, the first at cycle 716, each with
                              reached the load                                                        status 3 (ABORTED) where AXI_ERROR is
                                                                                                      expected. Only the trial with the abort
                                                                                                      handshake at the last source beat ends
                                                                                                      AXI_ERROR. No assertion fails.
                                                                                                      ``abort_slverr_decode`` fails as well, at
                                                                                                      cycles 4,461 and 8,463
``bal_job_table.sv`` lines    ``core_source_grant[c] &&`` and              ``units_finish_together``  short form: the assertion at line 195 of
437 and 440                   ``enc_grant &&`` removed from the two                                   ``bal_job_invariant_chk`` fails from cycle
                              result ready signals, so a unit result that                             5,186 in the first trial of the sweep,
                              meets another record in one cycle is taken                              whose records were due in one cycle, and
                              and dropped                                                             in every cycle after it, so the run stops
                                                                                                      at the error limit at cycle 5,705. Run
                                                                                                      with ``+verilator+noassert``, the test
                                                                                                      fails on its own check in both trials with
                                                                                                      the records due in one cycle. The
                                                                                                      encoder's record is dropped in one and the
                                                                                                      core's in the other, each reported as 1
                                                                                                      record for 2 jobs after the 40,000-cycle
                                                                                                      wait (the first at cycle 45,245). No other
                                                                                                      test run on the copy fails, nor do the six
                                                                                                      that run ENCODE and decode jobs side by
                                                                                                      side (section Ordering rows and their
                                                                                                      tests)
============================  ===========================================  =========================  ==========================================

Throughput
~~~~~~~~~~

throughput_hard uses the nominal code with the hard LLR table of largest
magnitude (31) and a variable node offset of 8. Every frame carries 4 bit
errors, and a frame that the model does not correct within three iterations
is drawn again, so every job is one that target 2 describes. All frames are
drawn before the timed part. The jobs are submitted over the four rings with
the memory at low latency and no backpressure, and the figure counts
everything from the first doorbell to the last record, so descriptor fetches,
DMA and completions are included. It is computed as user bytes x 360 MHz /
cycles. The scoreboard holds every record and every output byte to the
model, and the test fails when a record is not OK or reports more than three
iterations.

By default the test runs 16 jobs, which is what continuous integration can
afford, and prints the figure marked as measured over fewer jobs than the
target's 500. The target measurement runs 500 jobs and fails when the
figure is below 1.0 GB/s (large) or 180 MB/s (small). ``THROUGHPUT_JOBS``
sets the job count:

.. code-block:: text

   make test BUILD=large TEST=throughput_hard SEED=7 THROUGHPUT_JOBS=500
   make test BUILD=small TEST=throughput_hard SEED=7 THROUGHPUT_JOBS=500

Iteration time
~~~~~~~~~~~~~~

iteration_time runs 120 back-to-back DECODE_HARD frames (60 in the small
build) on the nominal code, with random error counts up to 0.2 % of the
frame bits, and reads the iteration time of each core from the probe. The
count starts at the fourth frame that the core finishes and ends at its
fourth-last, so the core has two frames decoding throughout. The figure is
the cycles between those two finishes divided by the iterations of the
frames finished in between. The test also prints each core's busy cycles
divided by all its iterations, which includes loading the first frame and
writing the last, and the time per iteration of one frame decoded alone
(20 iterations, its load included). It checks that
``core_stats_iter_valid`` pulsed once per frame and that
``core_stats_iterations`` sum to the model's counts, and prints whether the
target (180 cycles large, 560 small) is met. Like throughput_hard it fails
only on functional errors.

Frame error rate on the RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~

fer_rtl decodes the first frames of each channel point of ``make fer``
through the subsystem, 3 per point by default. The testbench draws the code
and the frames with the same generator, seed and order as ``make fer`` (set
``+FER_SEED=n``, default 1, and ``+FER_FRAMES=n``), and each point loads the
hard LLR table of its channel into its own slot. The scoreboard holds every
record and every output byte to the model, so any difference in decoded
data, iteration count or status fails the test. For each point the test
prints the raw bit error rate, the frame errors of the design and of the
model against the data that was sent, the counts by status and the mean
iteration count, and a line with the design's frame errors and iteration
total in the form that ``make fer`` prints for the model.

``make fer`` runs the fixed-point model and the floating-point decoder over
``FRAMES`` frames at each point (the model's logs are make targets, reused
while the model and the settings are unchanged) and, side by side, fer_rtl
over the first ``FER_RTL_FRAMES`` of them (default 100). It passes when every
point meets target 3, fer_rtl passes and the design's frame errors and
iteration totals equal the model's over the same frames. The floating-point
decoder is not run in the testbench, because it takes too long per frame.
The RTL run is stopped after ``FER_RTL_TIMEOUT`` seconds, by default 60 s for
each of its frames plus 600 s, and a run that is stopped fails. A frame took
about 9 s of CPU time in the 3-frame run, so the 300 frames of the default
need about 45 minutes of CPU time.

.. code-block:: text

   make fer BUILD=small FRAMES=2000 FER_RTL_FRAMES=100

The three points are hard reads of the nominal code at cell voltage spreads
of 0.355, 0.365 and 0.375 (``bal_fer_sigma`` in ``dv/fer/bal_fer_points.h``,
which fer_rtl includes too). They lie on the waterfall of both builds, where
the floating-point decoder fails between about 1e-3 and 1e-1 of the frames.
1.5 times its frame errors then stays far below the 2,000 frames, so every
point bounds the loss of the fixed-point decoder.

The model part of ``make fer BUILD=small FRAMES=2000`` and ``make fer
BUILD=large FRAMES=2000`` (seed 1, 2,000 frames a point) gave these
figures. The error counts are frames.

======  ========  =====  ==================  ==================  =====  ======
Spread  Raw BER   Build  Floating-point      Fixed-point         Ratio  Target
                         errors (FER)        errors (FER)
======  ========  =====  ==================  ==================  =====  ======
0.355   2.43e-3   small  15 (7.50e-3)        18 (9.00e-3)        1.20   met
0.365   3.08e-3   small  39 (1.95e-2)        45 (2.25e-2)        1.15   met
0.375   3.83e-3   small  131 (6.55e-2)       134 (6.70e-2)       1.02   met
0.355   2.43e-3   large  11 (5.50e-3)        15 (7.50e-3)        1.36   met
0.365   3.08e-3   large  28 (1.40e-2)        36 (1.80e-2)        1.29   met
0.375   3.83e-3   large  93 (4.65e-2)        102 (5.10e-2)       1.10   met
======  ========  =====  ==================  ==================  =====  ======

Over the first 100 frames of each point the model made 1, 1 and 6 frame
errors in 466, 553 and 698 iterations in the small build, and 1, 1 and 6 in
451, 534 and 660 iterations in the large build. These are the totals that
fer_rtl must repeat. In the small build it did (``make fer BUILD=small
FRAMES=2000``, which passed whole). In the large build it has not run its
100 frames a point at these spreads, because its testbench build was killed
for lack of memory.

Statistics
~~~~~~~~~~

stats runs DECODE_HARD jobs on the nominal code and on the dc 12, Z 128 code
(OK, and UNCORRECTABLE from frames beyond correction), and three jobs on a
code with an iteration limit of 63 that are aborted while they decode. It
counts records by status, sums the bit correction fields and counts each
decode result in the histogram bin of the core that the probe saw take it.
It clears the statistics first and checks that every register reads 0, then
compares STAT_OK to STAT_ABORTED, both 48-bit sums, STAT_CORE_BUSY of each
core against the cycles in which ``core_stats_busy`` was high, every bin of
STAT_HIST of both cores (core 1 reads 0 in the small build) and RR_STALE.
A write of STAT_CLEAR with bit 0 clear must change nothing. After a clear
every register must read 0 again, and six more decodes must be counted from
0.

Cover points
------------

The testbench counts the following events and prints the counts at the end
of every test. The cover properties of the bound checkers are listed under
Coverage below.

==========================================  =============================================
Cover point                                 Reached by
==========================================  =============================================
axi read / write unaligned start            never, the DMA starts every burst 32-byte aligned
axi read / write 16 beats                   every data test
axi write partial strobes                   unaligned, decode_hard_random
axi write data before its address           every data test, when the DMA sends W first
axi read data interleaved                   backpressure, decode_hard_random
axi 8 or more reads / writes outstanding    throughput_hard, backpressure
axi read / write SLVERR                     slverr_read, slverr_write, slverr_desc, slverr_cpl
record status 0 to 3, and 3 invalid         decode_hard_random, abort tests, invalid_desc
record from ring 0 to 3                     decode_hard_random
record OK in iteration 1                    codeword
record while its tag is shared              tag_reuse
completion ring wrap                        abort_full_ring, throughput_hard
reset with jobs in flight                   reset_traffic
job taken by the core of an aborted job     abort_load_overlap
before its record
RECOVER abort, then re-read error or        recover_abort_error
timeout, and the two failures before an
abort
==========================================  =============================================

Running
-------

``dv/tb/run.sh`` builds and runs the subsystem testbench. ``make test``
calls it, and you can also call it directly.

.. code-block:: text

   dv/tb/run.sh BUILD=large TEST=all SEED=1
   dv/tb/run.sh BUILD=small TEST=abort_decode SEED=7
   dv/tb/run.sh BUILD=small TEST=codeword,encode OUT=build/tb

============  ===========================  ================================================
Argument      Default                      Meaning
============  ===========================  ================================================
BUILD         large                        large or small
TEST          all                          a test name, a comma-separated list, or all
SEED          1                            seed of the C model's and the bench's generators
OUT           build/tb                     build and log folder
JOBS          number of CPUs               parallel compile and test jobs
============  ===========================  ================================================

``BAL_TB_ARGS`` in the environment adds simulator arguments to every test
run, such as ``+THROUGHPUT_JOBS=500`` or ``+FER_FRAMES=100``.

The tests of ``all`` are listed in ``dv/tb/tests.txt``, one name per line.
A new test is added there and in the dispatch of ``bal_tb_tests.sv``.

The script compiles the C model and ``bal_tb_dpi.c`` with gcc, builds every
file under ``rtl/`` (the bound checkers of ``rtl/check`` included) with the
testbench in Verilator with assertions on and random initial values, runs
the tests, prints one line per test and ends with ``N passed, N failed``. It
exits non-zero when any test fails. A single test prints its whole log.
Each run keeps its test logs and its ``results.txt`` in a folder of its own,
``<OUT>/<BUILD>/run_<date>_<time>_<suffix>``, whose name it prints at the
start, so runs side by side in one ``OUT`` count only their own tests. The
build is reused while no source file, header or option has changed. Runs in
one folder share the bench, and a run that must rebuild it waits until no
other run is building or simulating there.

Verilator reads ``dv/verilator/bal_sim.vlt``, which keeps the symbol LLR
generator, the encoder accumulator and the RAM wrappers and macro models as
one model each, and both benches run Verilator with ``--hierarchical``. The
check node processors and the variable node columns are instantiated through
fixed-size wrappers without parameters (``bal_cnp_large``, ``bal_cnp_small``,
``bal_vnp_column_large`` and ``bal_vnp_column_small``), which the
configuration file marks as hierarchical blocks. Each is converted and
compiled once as a library, and every instance links it.

The large build's subsystem bench built in 14 minutes (844 s) with four jobs,
on a machine whose load average stayed between 20 and 30 on eight cores
from other work. Its steps overlap as follows.

================================================================  ==========
Step of ``dv/tb/run.sh BUILD=large``                              Time
================================================================  ==========
conversion of ``bal_cnp_large`` and ``bal_vnp_column_large``      1 min
C++ of both blocks, here alongside the top level's conversion     3.5 min
conversion of the top level (1.6 GB, the largest process)         4 min
C++ of the top level, 215 MB in eight compile units               8.5 min
link                                                              under 1 min
================================================================  ==========

The top level's C++ is the longest step. Its largest compile unit (38 MB)
ends about five minutes after the smallest, so the four jobs are not kept
busy to the end. The core bench of the large build took 11 minutes with
four jobs on a machine under a load of 25 to 60.

A later build of the large bench with two jobs took 1,239 s of CPU time
(user and system) and 33 minutes, on a machine loaded to 15 to 25. The bench
simulates about 100 cycles of the large build per second of CPU time, and a
profile of throughput_hard puts 81 % of it in the check node and variable
node blocks. Compiling those blocks at ``-O2`` instead of ``-O1`` left the
CPU time of codeword (seed 7) unchanged at 44 s, so the script keeps
``-O1``. Five large build tests, which CI ran at the time, took the
following CPU time each, as the simulator reports it (``dv/tb/run.sh
BUILD=large TEST=<test> SEED=7``).

=============================  ==========  ==========
Test                           Cycles      CPU time
=============================  ==========  ==========
smoke_decode_hard              2,284       24 s
codeword                       4,440       42 s
encode_decode                  5,606       58 s
throughput_hard (16 jobs)      5,838       64 s
dual_core                      21,524      245 s
=============================  ==========  ==========

The small build simulates 750 to 950 cycles per CPU second, depending on
the load of the machine (codeword, 12,099 cycles, took 12.5 s and 16.4 s in
two runs). A profile of codeword in the small build (perf, seed 7, the
12.5 s run) puts 43 % of the time in the
check node blocks, 12 % in the variable node columns, 9 % in the symbol LLR
generator, 4 % in the encoder accumulator and most of the rest in other
design logic. The testbench's own code, its DPI calls with the C model and
the timing scheduler come to about 2 %, so the testbench has no hot spot
worth removing. The hierarchical blocks also make the simulation faster, as
a flat build of the small bench (without ``--hierarchical``) showed. The
two codeword runs of the table ran side by side.

=========================  ==========  ==============  ===========================
Small bench                Build jobs  Build CPU time  codeword (12,099 cycles)
=========================  ==========  ==============  ===========================
hierarchical (the script)  3           808 s           16.4 s
flat                       2           1,276 s         31.3 s
=========================  ==========  ==============  ===========================

Verilator 5.052 writes the rule that converts a hierarchical block with two
targets (the block's makefile and its wrapper), so a parallel build can
convert the same block twice at once into one directory. The builds above
did that and still succeeded. If a build fails inside a block's directory,
run it again.

Flat, the large build does not fit. Verilator copies the logic of every
instance into its own scope before it unrolls loops and optimizes, so a
module kept out of line (``no_inline``) still costs its conversion once per
instance, and only its C++ functions are merged at the end. Linting
``bal_core`` alone flat gave these figures (``verilator --lint-only
--stats``, one thread):

=============================  ==============  ==============
Figure                         Large           Small
=============================  ==============  ==============
Unrolled loop iterations       485,517         112,989
Peak memory                    4.4 GB          1.1 GB
Conversion time                552 s           194 s
=============================  ==============  ==============

Linting the units alone accounts for all of it: 15,122 unrolled iterations
per check node processor (n_m = 16) and 569 per variable node lane, times 16
and 384 instances per core, against 14,498 and 381 times 4 and 96 in the
small build. The subsystem has two such cores, so the large build carries
eight times the check and variable node instances of the small build.

Every log also counts as failed when a bound checker of ``rtl/check``
reports an assertion failure, even if the test's own checks passed.

Test runs and known issues
--------------------------

``make test`` runs ``dv/scripts/run_tests.sh``, which runs the unit suites,
each test of the decoder core bench on its own and every subsystem test of
one build. The suites run side by side, one per CPU. The core bench and the
subsystem bench are each built once per run.

.. code-block:: text

   make test BUILD=large SEED=7
   make test BUILD=small TEST=cnp
   make test BUILD=small TEST=core_dc12_z128
   make test BUILD=small TEST=recover_abort

``TEST`` takes a unit suite (``gf_check``, ``model``, ``cnp``, ``vnp``,
``llr_gen``, ``dma``, ``host``, ``encoder``), ``core`` or one core bench test
as ``core_<name>``, ``top`` for every subsystem test, or a subsystem test
name. Several names can be given separated by commas.

``dv/tests/known_issues.txt`` lists the tests that fail on the design as it
stands, one line per build and test with its reason. A listed test still
runs under ``make test`` and is reported with its reason, but does not fail
the run. A listed test that passes is reported as such, so that its line
can be removed. ``make ci`` sets ``BAL_SKIP_KNOWN=1``, which skips the
listed tests. Every test that is not listed runs in CI on the small build.
On the large build CI runs the four subsystem tests named in the table of
CI steps below.

Coverage
--------

``make coverage`` runs the tests of one build with Verilator's line and
branch coverage and the cover properties of the bound checkers switched on,
merges the data of every test and reports the coverage of each RTL file and
of the whole design, and the hit count of every cover point.

.. code-block:: text

   make coverage BUILD=small
   make coverage BUILD=small TEST=core,host
   make test BUILD=small COVERAGE=1
   make coverage-report BUILD=small

``make coverage`` is ``make test`` with ``COVERAGE=1`` followed by ``make
coverage-report``, and it takes ``TEST`` and ``SEED`` like ``make test``.
With ``COVERAGE=1`` the benches build in ``<OUT>/coverage``, apart from the
uninstrumented benches, and every test is judged exactly as in the plain run,
so one instrumented pass gives both the verdicts and the coverage data. The
data, the merged files and the report are kept in
``<OUT>/coverage/data/<BUILD>``. ``make coverage-report`` reports from the
data of an earlier instrumented run without running any test.

Instrumented runs
~~~~~~~~~~~~~~~~~

With ``COVERAGE=1`` the subsystem, core and unit bench scripts build with
``--coverage-line --coverage-user`` and the configuration file
``dv/verilator/bal_coverage.vlt``, and each test writes its own data file to
the folder named by ``COVERAGE_DIR``. Toggle coverage is not collected. Each
script deletes its test's data file before the test starts, so a test that
stops early leaves no stale data behind.

``bal_coverage.vlt`` turns line coverage off in the bound checkers, the SRAM
macro models and the testbench, which the report never reads. The cover
properties of the checkers stay on, because ``coverage_off`` leaves user
points alone. The core and subsystem benches also read
``dv/verilator/bal_coverage_split.vlt``, which turns line coverage off in
the check node files (``rtl/cnp/``) and the variable node lane
(``bal_vnp.sv``). Their counters sit in the innermost loops of the
simulation, where the core and subsystem benches spend most of their time.
The lines of these files are therefore counted in the check node and
variable node unit benches only, so a line that only a core or subsystem
test reaches counts as not hit. The report still finds every one of them in
the merged data, and it fails if a file is measured by no bench.

The subsystem and core benches write their data themselves, through
``tb_coverage_save`` in ``dv/tb/bal_tb_coverage.cpp``, when the test ends
and before the final blocks run, and then drop every point. The scripts name
the file with ``+COVERAGE_FILE`` and send Verilator's own write at the end
to ``/dev/null``. Verilator 5.052 deletes the model of each hierarchical
block in the block's final block and writes the coverage data after that,
through the deleted block's counters, so every instrumented hierarchical
simulation that left the write to Verilator ended with a segmentation fault
and an empty data file.

======================================  ======================================
Bench                                   Data file
======================================  ======================================
subsystem testbench                     ``tb_<test>.dat``
decoder core bench                      ``core_<test>.dat``
check node, variable node lane,         ``unit_<suite>_<build>.dat``
symbol LLR generator, encoder
DMA                                     ``unit_dma_c<clients>.dat``
host                                    ``unit_host_b<build>.dat``
======================================  ======================================

``dv/scripts/run_tests.sh`` writes ``expected.txt`` in that folder, naming
the data file of every test it runs. The GF(64) checker and the model suite
hold no RTL and write none.

What is measured
~~~~~~~~~~~~~~~~

``dv/scripts/bal_coverage.py`` merges the data files with
``verilator_coverage --write`` into ``merged.dat``. It then keeps the points
of the measured RTL files and of the cover properties, names each file from
the project root and drops the instance name, and merges again into
``measured.dat``, so that every instance and bench of one statement adds to
one point. The figures are those of ``verilator_coverage --report summary``
on that file, which the script also counts file by file and checks against
the summary. ``measured.info`` holds the same data in lcov form, and
``annotate/`` holds the annotated sources from ``verilator_coverage
--annotate``, in which a line marked ``%`` has a point that was never hit.

==============  ===========================================================
Figure          Rule
==============  ===========================================================
line            every line point of Verilator (a block of statements, and
                each arm of a decision), hit when it ran in any instance
                and test
branch          every arm of an ``if``, the arm that an ``if`` without
                ``else`` skips, every ``case`` item and each side of a
                ``?:``, hit when it was taken in any instance and test
cover point     every labelled ``cover property`` of ``rtl/check``, with
                the sum of its hits over all instances and tests
==============  ===========================================================

Every file of ``rtl/bal.f`` is measured unless ``dv/coverage/exclusions.txt``
excludes it for the build, with its reason. Verilator places no point in a
generate branch that the build does not elaborate, so the lines that only
the large build elaborates are not part of the small build's figures, and
the large build's own wrappers are excluded below.

====================================  =====  ==================================================
Exclusion                             Build  Reason
====================================  =====  ==================================================
``rtl/check/*.sv``                    all    bound checkers are verification code. Their cover
                                             points are reported on their own
``rtl/macros/*.sv``                   all    behavioural models of the platform's SRAM macros,
                                             which are hard macros in the layout
``rtl/cnp/bal_cnp_large.sv``,         small  wrappers of the large build, not instantiated in
``rtl/core/bal_vnp_column_large.sv``         the small build
``rtl/cnp/bal_cnp_small.sv``,         large  wrappers of the small build, not instantiated in
``rtl/core/bal_vnp_column_small.sv``         the large build
``both_cores_take_jobs``              small  the small build has one core, so the cover
                                             property is not elaborated
packages other than                   all    types, constants and functions, in which
``bal_encoder_pkg.sv``                       Verilator 5.052 places no coverage points
``bal_cnp_small.sv``,                 small  wrappers that hold instances and no statements,
``bal_vnp_column_small.sv``                  so they have no coverage points
``rtl/core/bal_core.sv``              all    instances and continuous assignments only, which
                                             carry no coverage points
the constant functions of             all    called only in parameters and generate conditions,
``bal_cnp_network.sv`` (bubble               so they run at elaboration and never in simulation,
rows and columns, delays, stage              although Verilator places points in them
times), ``bal_ram_1r1w.sv`` and
``bal_ram_sp.sv`` (macro tiling)
a state machine's ``default`` arm     all    every named state has its own case item, and the
that returns its state register              state register is reset and written only with
to idle                                      named states, so the arm is reached only from an
                                             encoding that no state uses
====================================  =====  ==================================================

A function is excluded by name (``<file>:<name>,<name>``), and a construct
by a regular expression on the text of its line (``<files>@<regex>``). The
report fails when a named function is no longer in its file, or when a
construct's expression matches no point. The subsystem
testbench's own cover points are checked too, against the list in
``dv/coverage/testbench_covers.txt``. The counts of bursts with an unaligned
start address are left out of that list, because the DMA starts every burst
at a 32-byte aligned address (DMA chapter, section "Bursts and IDs").

The report fails when the line or branch figure of the whole design is
below 90 %, when a cover point was not hit, and when anything cannot be
read: a data file named in ``expected.txt`` that is missing or does not
parse, a measured file or a cover point of ``rtl/check`` without data, a
cover property without a label, a point in an ``rtl/`` file that is neither
in ``rtl/bal.f`` nor excluded, or a figure of the tool's summary that
differs from the script's own count. Files below 90 % are marked in the
report. A line ``<build> coverage <reason>`` in ``dv/tests/known_issues.txt``
turns figures below 90 % and cover points not hit into known issues, which
are reported but do not fail the run. Data that cannot be read fails the run
even then.

Cover properties
~~~~~~~~~~~~~~~~

The bound checkers carry these cover points, named ``<checker>.<label>`` in
the report. A cover point inside a generate loop counts the hits of all its
copies.

=====================================================  ==========================================
Cover point                                            Condition
=====================================================  ==========================================
``bal_iter_ctrl_chk.dc12_after_dc24``,                 a core starts a dc 12 frame right after a
``dc24_after_dc12``                                    dc 24 frame, and the reverse
``bal_iter_ctrl_chk.converged_first_iteration``        a frame ends OK after its first iteration
                                                       (already a codeword)
``bal_iter_ctrl_chk.early_stop``                       a frame ends OK after more than one
                                                       iteration and before its limit
``bal_iter_ctrl_chk.iteration_limit``                  a frame ends UNCORRECTABLE at its limit
``bal_iter_ctrl_chk.abort_mid_hard_decode``,           a decoding frame of one read, or of two or
``abort_mid_soft_decode``                              more reads, ends ABORTED
``bal_iter_ctrl_chk.both_frames_decoding``             both frames of the schedule decode at once
``bal_iter_ctrl_chk.abort_loaded_before_decode``       a loaded job is aborted while it waits for
                                                       a frame area behind two decoding frames
``bal_iter_ctrl_chk.abort_waiting_for_turn``           a decoding frame is aborted while it waits
                                                       for its row turn with no slot in flight
``bal_iter_ctrl_chk.four_jobs_held``                   a core holds four jobs
``bal_iter_ctrl_chk.soft_load_seven_reads``            a load command carries seven reads
``bal_iter_ctrl_chk.bank_conflict_slot``,              a slot leaves the address generator with
``four_phase_slot``                                    more than one phase (a bank conflict
                                                       stall), and with four
``bal_cnp_presort_chk.second_llr_tie``                 two inputs of a check share their second
                                                       LLR at the pre-sort
``bal_recovery_chk.all_entries_waiting``               all 32 waiting entries hold a ladder
``bal_recovery_chk.reread_error``,                     a re-read error is taken, and taken while
``reread_error_mid_soft_decode``                       a soft rung decodes
``bal_recovery_chk.stale_answer``,                     a stale re-read answer arrives, and
``stale_answer_mid_soft_decode``                       arrives while a soft rung decodes
``bal_recovery_chk.reread_timeout``                    a re-read times out
``bal_recovery_chk.next_rung``                         a ladder moves to its next rung
``bal_job_table_chk.table_full``                       64 jobs are in the job table
``bal_job_table_chk.recover_waits_for_entry``          a RECOVER job waits for a free waiting entry
``bal_job_table_chk.abort_of_queued_job``,             an abort finds a queued job, and reaches a
``abort_of_running_job``                               running unit
``bal_job_table_chk.abort_meets_descriptor``           an abort and a descriptor arrive in one
                                                       cycle
``bal_job_table_chk.both_cores_take_jobs``             both cores take a job in one cycle (large
                                                       build only)
``bal_regs_chk.submission_ring_wrap``,                 a submission ring's head, or the
``completion_ring_wrap``                               completion ring's tail, wraps to 0
``bal_regs_chk.completion_write_error``                a completion record write gets an error
                                                       response, after its job's data has landed
``bal_regs_chk.descriptor_fetch_error``                a descriptor fetch gets an error response
``bal_regs_chk.register_write_slverr``,                an AXI4-Lite write or read is answered
``register_read_slverr``                               with SLVERR
``bal_regs_chk.interrupt``                             the interrupt rises
``bal_top_chk.read_slverr``, ``write_slverr``          an AXI4 read beat or write response
                                                       carries SLVERR
``bal_top_chk.read_data_interleaved``                  a read burst is interrupted by a beat of
                                                       another ID
``bal_top_chk.reread_request``                         a re-read request is offered
``bal_dma_chk.all_reads_outstanding``,                 16 read or write bursts are outstanding
``all_writes_outstanding``
``bal_dma_chk.read_error_to_client``,                  a read or write error reaches a DMA client
``write_error_to_client``
``bal_dma_chk.halt_while_busy``                        the DMA is halted with bursts outstanding
``bal_encoder_chk.encode_job_accepted``,               the encoder takes a job, and drops one
``encode_job_dropped``                                 after a failed read
=====================================================  ==========================================

Cost
~~~~

The figures below are CPU time (user and system) of the small build with
seed 7, on one eight-core machine that other work kept at a load average of
24 to 30, so wall times were four to seven times the CPU times.

================================================  ==============  ============  ============
Run                                               Uninstrumented  Instrumented  Instrumented,
                                                                  everywhere    split
================================================  ==============  ============  ============
codeword, small subsystem bench                   13.9 s          35.4 s        11.97 s
================================================  ==============  ============  ============

The first two figures come from an earlier revision of the design and
benches, before ``bal_coverage.vlt`` and ``bal_coverage_split.vlt`` existed,
when line coverage was on in every file. The split figure was measured on
the bench that ``make coverage BUILD=small`` built at this revision. The
uninstrumented bench of that revision was not built, so the overhead that
remains at one revision is not known. The check node and variable node RTL
was changed for simulation speed at the same time, which may explain part of
the drop. The instrumented bench built in 1,038 s of wall time with two
jobs. The CPU time of the plain suite was not measured. An earlier
instrumented run of the full form, on a machine loaded to 24 to 30, took
4,517 CPU-seconds with its builds and did not end within the time available.
Builds with ``--coverage-line`` alone and ``--coverage-user`` alone were not
run, and the instrumented bench was not profiled.

Results
~~~~~~~

CI's own run (``ci-test-small`` and ``ci-coverage-small`` of ``make ci``,
seed 7, the short form, on two pinned cores) passed the report. Every test
passed and all 68 data files were read.

=========================================  ==========================
Figure, small build, CI's runs             Result
=========================================  ==========================
line points                                2,495 of 2,526, 98.8 %
branch points                              1,854 of 1,882, 98.5 %
cover properties of the bound checkers     46 of 46 hit
testbench cover points                     every one in the list hit
files below 90 % in lines or branches      ``bal_loader_sweep.sv`` (88.7 % of branches)
=========================================  ==========================

These points were not hit in that run and are not excluded:

==================================  ==========================================================
Where                               Why
==================================  ==========================================================
``bal_loader_sweep.sv``, the arms   the function's block is hit in every run, but none of its
of ``bank_slot``                    three returns is, and why Verilator counts no arm was not
                                    found
``bal_job_dispatch.sv``, the pick   the condition needs a second core, so only the large build
of the second core                  reaches it, and the large build's coverage has not been
                                    run
``bal_iter_ctrl.sv``, the empty     not analysed
``default`` of the frame state
``bal_encoder_control.sv``, the     the setup state register takes only its five named states
empty ``default`` of the setup      of eight codes, and it is reset
state
the bodies of ``bal_cnp``'s         constant functions, which run only at elaboration
inverse table function and of the
LLR generator's index mask
function
==================================  ==========================================================

A checker cover property for a valid descriptor held by a full job table
was never hit in an earlier instrumented run of the full form, and a host
bench test that placed 72 jobs behind a full completion ring did not reach
it either. It cannot be reached. The fetcher starts a burst only while the
table has a free entry and clips the burst to the free entries at its
start, and only the fetcher adds jobs, so the table cannot fill while one
of the burst's descriptors waits. It is now an assertion of
``bal_job_table_chk`` instead, which every host bench and subsystem test
runs.

The merged figures are counted over instances, so a point counts as hit
when any instance of its module took it in any bench. A module that is
instantiated several times with other parameters can therefore leave an
instance's own corner untested without a mark in the report.

Continuous integration
----------------------

``.ci/run`` installs the packages the checks use, ccache included, and runs
``make ci``. It is sized for a machine with two cores. The steps run in two
chains side by side, each step with every CPU (``CI_JOBS``). A step runs even
when an earlier step of its chain failed, and prints its time when it ends.
Tests listed in ``dv/tests/known_issues.txt`` are skipped.

The small build's tests run once, instrumented for coverage (``COVERAGE=1``)
and in their short form (``FORM=short``), and their verdicts are the ones
that count. The coverage report then reads their data, and the mutants take
their unmutated verdicts from the same results. The model and GF(64) checks
do not depend on the build, so they run with the small build only.

=======================  ==========================================================
Step                     What it runs
=======================  ==========================================================
``ci-test-small``        ``make test BUILD=small SEED=7 FORM=short COVERAGE=1``, every
                         unit suite, core bench test and subsystem test
``ci-coverage-small``    ``make coverage-report BUILD=small`` on the data of
                         ``ci-test-small``
``ci-mutants``           ``make mutants``, its unmutated verdicts from ``ci-test-small``
``ci-lint``              ``make lint``
``ci-elab``              ``make elab``, after ``ci-lint``
``ci-formal``            ``make formal``, after ``ci-elab``
``ci-test-large``        ``make test BUILD=large SEED=7 FORM=short`` for the subsystem
                         tests ``smoke_decode_hard``, ``dual_core``, ``decode_soft``
                         and ``recover_abort``, after ``ci-formal``
=======================  ==========================================================

The large build's unit suites, its core bench and its other 38 subsystem
tests run only under ``make test BUILD=large``, because two cores cannot
hold them within CI's hour. In a two-core run before the LLR generator was
recoded, with the other chain beside it, the large subsystem bench took
1,783 s to build and the large core bench 1,094 s, and ``recover_abort``
alone simulated for 306 CPU-seconds in its short form. The four tests
that CI runs cover both cores, the recovery ladder and DECODE_SOFT, and hold
every record and output to the model. The large build's check node, variable
node and LLR generator shapes therefore run in CI only inside those four
tests.

Short form
~~~~~~~~~~

``FORM=short`` (the plusarg ``+SHORT``) shortens the subsystem tests that
decode many frames. ``make test`` runs the full form. The CPU times are those
of the small build with seed 7, as the simulator reports them, measured
side by side on a loaded machine, before the check node speed changes of the
implementation chapter. The RECOVER code change runs every RECOVER test's
ladders on the nominal code with an iteration limit of 8 instead of 20, so
each failing rung decodes for fewer iterations.

=========================  ==========================================================  ========  ============
Test                       Short form                                                  Full      Short
=========================  ==========================================================  ========  ============
``decode_hard_random``     16 jobs instead of 48 (96 in the large build)               95 s      28 s
``decode_hard_nominal``    16 jobs instead of 48 (96)                                  78 s      22 s
``unaligned``              12 jobs instead of 32                                       44 s      18 s
``backpressure``           12 jobs instead of 28                                       50 s      20 s
``abort_decode``           one round of each abort instead of three                    66 s      26 s
``tag_reuse``              9 sequential and 6 shared-tag jobs instead of 24 and 12     74 s      39 s
``reset_traffic``          12 jobs before and 4 after each reset instead of 20 and 12  74 s      40 s
``invalid_desc``           one round of the invalid descriptors instead of two         45 s      23 s
``mixed_dc``               8 alternating jobs per partner code instead of 24           78 s      26 s
``parity_errors``          every parity position of the short code, and every eighth   226 s     73 s
                           and the last two of the nominal code
``shortened_errors``       4 jobs of multiple errors per code instead of 12            93 s      35 s
``iteration_time``         24 frames instead of 60 (48 instead of 120)                 99 s      51 s
``stats``                  12 decodes instead of 24 (48)                               97 s      not measured
``fer_rtl``                one frame of each point instead of three                    42 s      22 s
``decode_soft``            two of its three rounds of read counts                      57 s      28 s
``recover_ladder``         the RECOVER code change, and 2 late-answer ladders          377 s     153 s
                           instead of 4
``recover_stale``          the RECOVER code change, and 2 ladders after the reset      276 s     149 s
                           instead of 4
``recover_abort``          the RECOVER code change, and 2 random aborts instead        107 s     57 s
                           of 6
``recover_errors``         the RECOVER code change                                     86 s      52 s
``recover_many``           the RECOVER code change                                     285 s     219 s
``recover_mid_soft``       the RECOVER code change, and the first abort 1,000 to       not       not measured
                           2,000 cycles after the attempt's dispatch instead of        measured
                           2,500 to 4,000, because the large build's rung of eight
                           iterations had ended 3,576 cycles after its dispatch
other RECOVER tests        the RECOVER code change
``abort_slverr_encode``    one round of each abort point instead of two                5 s       not measured
``abort_load_overlap``     6 rounds instead of 12                                      32 s      15 s
``recover_abort_error``    one ladder after the four instead of two                    23 s      11 s
``abort_finish_sweep``     sweeps of 3 cycles each way instead of 6, and up to 6       12 s      7 s
                           more trials instead of 12
``abort_error_meet``       source errors from 9 cycles before to 3 after instead of    14 s      9 s
                           12 and 6, output errors 3 cycles each way instead of 6
``units_finish_together``  3 cycles each way instead of 6, and up to 6 more trials     10 s      8 s
                           instead of 12
=========================  ==========================================================  ========  ============

The rows of ``abort_load_overlap`` and ``recover_abort_error`` were measured
on this revision, beside a build. They take 47,649 and 41,525 cycles in the
full form and 23,960 and 20,718 in the short form. ``abort_slverr_encode``
with its three abort points takes 13,123 cycles in the full form, measured
beside the layout runs, and its short form has not been measured.
The last three rows were measured on this revision, two runs at a time on a
loaded machine, and their cycles are given in section Ordering rows and
their tests.

A RECOVER test draws each page through the ladder model and keeps it only
when the model's ladder ends at the wanted rung with the wanted status. The
first 64 draws take their drift from a range set for that rung. With
n_m = 16 and the short form's limit of 8 iterations a page that ends at
rung 6 OK is rare in its range (2 of 24 pages at a drift of 700 mV and 2
of 24 at 720 mV, in a run of the model outside the bench), and with seed 7
none of the 64 draws found one. Up to 192 further draws therefore take their drift from a window
around a centre, which moves up by a twentieth of the range after a ladder
that ended OK below the wanted rung and down after one that went past it.
The first 64 draws are unchanged, so every page that they found before
stays the same. A test still fails when no draw ends as wanted. With this
draw the short forms of ``recover_timeouts`` and ``recover_ladder`` pass on
the large build with seed 7
(``make test BUILD=large TEST=recover_timeouts,recover_ladder SEED=7 FORM=short``).

Mutants
-------

The mutants check that the unit testbenches notice a one-line fault in the
RTL. These are deliberate test bugs, each applied only to a copy of the
tree. The table ``dv/mutants/mutants.tsv`` holds 30 rows across the units,
half of them in control logic. Each row gives the unit, the kind (control or
data), the file and line, the old and new text, the test that must catch it,
the eqy proof of a row proved equivalent and, for a waived row, the reason.

``dv/mutants/bal_mutants.py draw`` draws the lines with ``shuf`` from the
files you name, with a fixed seed, and takes each line's fault from the first
operator of a fixed list that applies (``==`` to ``!=``, ``&&`` to ``||``,
``1'b0`` to ``1'b1``, ``+`` to ``-``, ``<`` to ``<=`` and so on). A line
counts as control logic when it names a valid, ready, state, enable, count,
start, done, abort, last, full, empty, credit or pending signal. A draw only
adds rows, and it keeps the whole table half in control logic. The table is
committed before any of its new rows is run.

Running the rows
~~~~~~~~~~~~~~~~

``make mutants`` runs every row of the units in ``MUTANT_UNITS`` with
``MUTANT_JOBS`` rows at a time. For each row the runner copies the tree
without ``build/``, applies the fault to the copy and runs the row's test
there. A row's test is the test step's own command for one test, such as
``make test BUILD=small SEED=7 TEST=host`` or ``TEST=core_nominal``, so the
row runs exactly the bench, build and seed that CI's
``make test BUILD=small SEED=7`` runs, and nothing else. Each copy builds
with one job (``JOBS=1``), because the runner already runs one row per CPU,
and because a parallel build of the core bench converts its check node
hierarchical block twice. A row always runs plain, in its own copy's build
folder, because the runner leaves the calling make's ``MAKEFLAGS``,
``COVERAGE`` and ``OUT`` out of the row's environment. So ``make mutants
COVERAGE=1`` runs exactly what ``make mutants`` runs. An instrumented row
would only run slower, since a row's verdict does not depend on
instrumentation and its coverage data would describe a faulty design.

A kill counts only where the test passes on the unmutated tree. The runner
takes that verdict from the test step's result file
(``build/test/small/<test>.result``) when all of the following hold, and
otherwise runs the test once unmutated before judging its rows:

* the row's test is the test step's command, character for character
* the result file says PASS
* the result file is newer than every file under ``rtl/``, ``dv/`` (other
  than ``dv/mutants/``) and ``include/`` and than the ``Makefile``
* the test's log in ``build/test/small/`` names the same seed.

In CI the test step runs just before the mutants on the same clone, so only
rows with another command run a baseline. Rows 26, 29 and 32 run the nominal
core test with ``CORE_SIM_ARGS=+max_cycles=100000``. The core bench's cycle
watchdog then fails the run after 100,000 cycles (the unmutated nominal test
takes 22,361 cycles with seed 7). That argument can fail a slow but correct
run, so the command differs from the test step's, and the runner runs it
unmutated first. The other core rows end on their own and run the plain
command. A standalone ``make mutants``, or one after a source change, runs
the baseline of every test.

A row's verdict is one of the following:

==============  ===================================================================
Verdict         Rule
==============  ===================================================================
killed          the test's log holds a checker assertion, the testbench's
                ``$fatal`` after a failed check, its watchdog message or a result
                line with failures
proved          the test passes and eqy proves the mutant equivalent to the
                unmutated RTL in every proof file of the row
survived        the test exits with status 0 and its result line shows no failure,
                and the row has no proof or eqy did not prove it
waived          a survivor whose row gives a reason
gone            the line is no longer in the file, or the run script reports
                BUILD FAILED with a Verilator error on a source line, so the row
                leaves the table
error           the test does not pass unmutated, the run passed the wall-clock
                limit (``MUTANT_TIMEOUT``, 3,600 s), a build failed without a
                Verilator error on a source line, or the run ended with no verdict
                from the testbench
==============  ===================================================================

A row whose old text is no longer on its line is followed to the line of
the same file that holds that text, if exactly one does, and the table is
updated. If no line or several lines hold it, the row is gone. The run fails
on a survivor, an error or a table with more than two waived rows. A
non-zero exit status alone is never taken as a kill, and a wall-clock
time-out is never a kill. The runner prints, for each row and baseline, the
evidence, the wall-clock time, the CPU time (user and system, of the test and
every process it waited for) and the compiler cache's hits and misses for
that build, and at the end the totals.

A proof file is an eqy configuration in ``dv/mutants`` that reads the
unmutated RTL as gold and the mutated file as gate. It names the project
root as ``@ROOT@`` and the mutated file as ``@MUTANT@``, and the runner
fills both in before it starts eqy. Only eqy's own PASS counts, so a
partition that eqy cannot prove, a failed read or a missing eqy leaves the
row unproved. You can run the rows of some units, or one row's proof alone.
Run the rows through make, which points every copy at the one compiler cache
in ``build/ccache``:

.. code-block:: text

   make mutants MUTANT_UNITS="encoder dma" MUTANT_JOBS=2
   python3 dv/mutants/bal_mutants.py equiv --id 13

At most two survivors may be waived, each with its reason. The ``prove``
command writes the mutated file under the module name ``<module>_mutant``
and proves a SymbiYosys harness by k-induction, which row 17 uses for its
unpacker half:

.. code-block:: text

   python3 dv/mutants/bal_mutants.py prove --id 17 --harness dv/mutants/bal_emit_formal.sv \
       --top bal_emit_unpack_formal --top bal_emit_accum_formal \
       rtl/pkg/bal_pkg.sv rtl/enc/bal_encoder_pkg.sv rtl/enc/bal_encoder_accum.sv \
       rtl/enc/bal_encoder_accum_row.sv

Mutant results
~~~~~~~~~~~~~~

The rows below are from the mutant step of the two-core CI run before the
one that the README measures (known issue 7 gives that later step's time):
``make mutants`` with two jobs on two cores pinned with ``taskset``, on a
clean clone with an empty compiler cache, after the test step had run the
small build's tests instrumented. Every test's unmutated verdict came from
that test step, except the nominal core test with the watchdog argument,
which ran unmutated and passed. The CPU time is the user and system time of
the row's build and test, and for row 13 also of its two eqy runs. The step
took 1,010 s and 1,724 CPU-seconds: 1,394 in the rows, 136 in the eqy proofs
of row 13 and 195 in the unmutated run and the baselines. The test of row 17
ran and passed, and its waiver sets the verdict.

===  ========  =======  ==============================  ========  ================================================  =====
Row  Unit      Kind     Line                            Verdict   Caught by, or reason                              CPU-s
===  ========  =======  ==============================  ========  ================================================  =====
1    cnp       control  bal_cnp.sv:340                  killed    bal_cnp_chk assertion                             63
6    dma       control  bal_dma_rd_align.sv:130         killed    DMA testbench checks                              56
7    dma       control  bal_dma_rd_split.sv:113         killed    DMA testbench checks                              27
8    dma       data     bal_dma_rd_align.sv:192         killed    DMA testbench checks                              14
9    dma       data     bal_dma_rd_align.sv:160         killed    DMA testbench checks                              23
10   host      control  bal_cpl_writer.sv:172           killed    host testbench global watchdog                    268
11   host      control  bal_ring_fetch.sv:163           killed    host testbench global watchdog                    222
12   host      control  bal_job_table.sv:528            killed    bal_job_table_chk assertion                       24
13   host      data     bal_regs_tables.sv:103          proved    eqy proof in both builds, see below               168
14   host      data     bal_regs.sv:416                 killed    host testbench checks (58 failures)               39
15   host      data     bal_regs.sv:430                 killed    host testbench checks (4,107 failures)            37
16   encoder   control  bal_encoder.sv:156              killed    bal_encoder_chk assertion                         22
17   encoder   control  bal_encoder_unpack.sv:199       waived    waived, see below                                 13
18   encoder   data     bal_encoder_output.sv:136       killed    encoder testbench checks                          12
19   encoder   data     bal_encoder_chain.sv:49         killed    bal_encoder_chk assertion                         8
21   vnp       data     bal_vnp.sv:461                  killed    bal_vnp_chk assertion                             14
23   core      control  bal_loader_fetch.sv:93          killed    core testbench checks                             40
24   core      control  bal_addr_gen.sv:104             killed    bal_core_chk assertion                            30
25   core      control  bal_loader_gather.sv:196        killed    core testbench checks                             39
26   core      data     bal_loader_gather.sv:211        killed    core testbench cycle watchdog                     53
27   core      data     bal_addr_gen.sv:122             killed    bal_core_chk assertion                            31
28   core      data     bal_loader_gather.sv:276        killed    core testbench checks                             44
29   core      data     bal_loader_gather.sv:278        killed    core testbench cycle watchdog                     57
30   core      data     bal_loader_gather.sv:245        killed    core testbench checks                             38
31   core      control  bal_loader_fetch.sv:132         killed    core testbench checks                             40
32   core      data     bal_loader_gather.sv:198        killed    core testbench cycle watchdog                     50
33   host      control  bal_recovery.sv:235             killed    bal_recovery_chk assertion                        22
34   host      control  bal_recovery.sv:462             killed    bal_job_table_chk assertion                       26
35   host      data     bal_recovery.sv:416             killed    bal_job_table_chk assertion                       23
36   llr_gen   control  bal_llr_gen.sv:69               killed    LLR generator testbench checks                    27
===  ========  =======  ==============================  ========  ================================================  =====

Before the runner took its unmutated verdicts from the test step, the same
rows with seed 1 and a separate unmutated run of every test took 5,110
CPU-seconds in CI, 1,704 of them in the unmutated runs.

Where the time goes
~~~~~~~~~~~~~~~~~~~

Three rows were run one at a time, each on its own copy and with the shared
compiler cache, under ``/usr/bin/time -v`` before the whole run. The
conversion time is Verilator's own CPU time from its report, and the
simulation time is the simulator's report of the unmutated test in the test
step where the row's run ended before its report (rows 6 and 23).

=====  ==========================  =====  ==========  =============  ===========  ==============
Row    Test                        Total  Conversion  C++ and link   Simulation   Cache
=====  ==========================  =====  ==========  =============  ===========  ==============
14     ``TEST=host``               97     75          about 9        13           43 hits, 1 miss
23     ``TEST=core_nominal``       70     32          about 26       about 12     138 hits, 4 misses
6      ``TEST=dma``                63     1.5         about 48       about 13     17 hits, 2 misses
=====  ==========================  =====  ==========  =============  ===========  ==============

Verilator's conversion cannot be cached and runs in full for every row. It
is most of a host row (40 to 75 CPU-seconds, depending on the load) and
about half of a core row, in which the check node block alone takes about
13 CPU-seconds. The unmutated tests simulate in 2 to 13 CPU-seconds (39 for
the check node bench), and a row that ends at a watchdog adds about 20 to
40. The rest is the C++ of the parts that the fault changed.

The compiler cache hits every unchanged object of a row in most benches,
because the run scripts name their sources relative to the root, so the
C++ that Verilator writes in a copy matches the C++ of the same sources in
the root build. Three things still cause misses:

* The host and DMA benches inline every module into the model's root
  class, which Verilator splits into chunks. A fault that changes the
  design's structure shifts every chunk, so row 11 missed 41 of 44 objects
  (387 CPU-seconds).
* Verilator gives each hierarchical block wrapper a new random hash on
  every build, also with a fixed ``--protect-key``. So every core row
  misses the two wrappers and the 3 MB start-up file of the top, which checks
  the hash, whatever the fault.
* A parallel build of the core bench converts the check node block twice
  (Verilator 5.052 gives the block's rule two targets). The runner builds
  each row with one job, which avoids that.

A core row cannot reuse the hierarchical blocks of the test step's build.
The block rules depend on every source file of the copy and on argument
files that Verilator writes anew, and the run script empties the build
folder first, because Verilator otherwise converts the design without end.

A kill needs only the first failing check. A checker assertion already
ends a run. The testbenches go on after a failed check, but their
simulation takes seconds, so stopping at the first failure would save an
estimated 100 to 150 CPU-seconds across the table, and no such option was
added.

In a run on its own, the small build's eqy proof of row 13 spent 107 of
its 125 seconds on the LLR table partition, which is the same in both
versions. A run at depth 1 instead of 2 took 118 CPU-seconds, so the depth
stays at 2.

The runner starts one run of each bench first, the core bench's baseline or
a row, and the bench's other rows only after it has ended. The first run
fills the compiler cache, so the others compile little more than their
mutated module. Rows of one bench that start together miss the cache
together (rows 10 and 11 each spent about 300 CPU-seconds compiling the host
bench in a run before this order). The test step's own objects are not
reused, because a row's copy of the tree misses every object of the test
step's build, a cause that was not found. The split of the step's time is
given with the rows (section Mutant results).

Rows that needed a new check or a proof
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Row 26 stops the gather stage from swapping its fill buffer. Without a
cycle watchdog its nominal test printed no result for over 15 minutes,
until the run was stopped by hand, because the bench waited on a handshake
that the drain's stall check does not watch. A run stopped by hand is no
kill, so the core bench has a cycle watchdog, which rows 26, 29 and 32 turn
on and which kills them.

Row 27 raises the threshold above which the address generator flags the
lanes of a shortened column as known zero, so no lane is flagged. The
shortened symbols then reach the variable nodes as certain-zero intrinsics
without the flag, and the nodes merge them with the check messages instead
of sending the certain-zero message. The decoded words of the nominal and
shortened tests stayed correct, so no output showed it. Every symbol has one
edge in each row, so the W slots of a row read each shortened symbol exactly
once. ``bal_core_chk`` therefore counts the known-zero lanes of each frame's
row and asserts that the count equals the slot's S when the row's last slot
leaves the address generator. The shortened test kills row 27 with that
assertion.

Row 30 resets the gather stage's drain as active. The stage then writes its
group RAM from reset until the first job starts. The nominal test's decoded
words stay correct, so the first job must write those words again before
they are read. The core bench now checks that the loader writes no group
RAM word between reset and the first job. The nominal test passes
unmutated with that check, and the check kills row 30.

Row 31 lets the fetch stage write its count RAM whenever the last merge was
kept, not only in the cycle after a beat. With one read, each extra write
repeats the last write, because the first read's counts do not add the
stored counts, so every hard decode passed. With two or more reads the
extra writes add the read data of the count RAM, which the gather stage
drives while it reads the finished counts, to the last beat's bits and store
the sum at the last beat's address. The core bench had no soft decode. Its
soft test now runs two to seven reads with soft LLR tables against the
model, and it kills row 31 with wrong statuses, iteration counts,
corrections and output bytes.

Row 17 changes the unpacker's emit condition from
``flush_q && !hold`` to ``flush_q || !hold``. The mutant then also emits a
group on every cycle in which the wait stage is empty, but such a group
carries no word, because no beat was taken and no partial word is pending,
and it never carries the frame end. A flush while the wait stage is full
cannot occur, because the last beat is not taken while it is full. The
accumulator adds only words that are flagged valid, so the sums, the
``end_done`` pulse and every encoder output are unchanged. The test of
partial last words sent while results are held drives exactly this
condition (over 1,100 held last beats) and passes on both versions. The
harness ``dv/mutants/bal_emit_formal.sv`` proves the first half by
k-induction at depth 4 (``bal_emit_unpack_formal``, 63 s with yices). The
second half, for the accumulator (``bal_emit_accum_formal``), is not proved.
Runs of it with yices at depth 1 (14 minutes) and, earlier, at depth 4 (40
minutes), with bitwuzla at depth 2 (14 minutes) and with abc pdr (27
minutes) were stopped without a verdict, on a machine loaded well beyond its
eight cores. So were runs of a variant that compares the sum updates in
place of the sums, with yices at depths 1 and 2 and with abc pdr (up to 20
minutes), and abc ``dprove`` returned UNDECIDED on that variant after
810 s. The two accumulators hold equal stage registers only while the
original's stage is valid, a conditional correspondence that none of these
engines established. eqy cannot prove the row either. The equivalence holds
only from reset, because it rests on the invariant that no flush is pending
while the wait stage is full, and eqy's sequential strategy starts the
unmatched registers of both designs from arbitrary states. A run of eqy on
the flattened encoder, with the differing registers unmatched, was stopped
in its partitioning step after ten minutes. No check of a stated invariant
and no test against the model can kill the row, because the extra groups
change no output, count or stated invariant. Row 17 is therefore waived
with that reason, and the encoder's rows run in ``make mutants``.

Row 13 runs the generate loop that connects the LLR table ports of the cores
one step too far, so its last iteration writes element ``CORES`` of the
port array, which does not exist. Verilator warns about the index, slang
stops on it as an error (``index-oob``), and the standard leaves a write to
a nonexistent element without effect. The proof files
``dv/mutants/bal_regs_tables_13_small.eqy`` and
``dv/mutants/bal_regs_tables_13_large.eqy`` read both versions with slang's
``index-oob`` error lowered to a warning. The unchanged staging and ladder
units are black boxes in both, which is sound because both sides hold the
same module. Each wide bus is kept in one partition, because one partition
per bit took a solver run each (about 3,000 partitions). eqy's ``sat``
strategy proves all 12 partitions of the small build in 126 CPU-seconds and
all 13 of the large build in 131 CPU-seconds (``make mutants``). As a check that the proof can
fail, the same small-build proof was run on the loop bound lowered by one,
which leaves the last port undriven. eqy reported the ``tables_core_table``
partition not equivalent and the run FAIL.

Row 22 was drawn on a line of the LLR generator's merge function, which
left the file when the generator was recoded as element networks, so the
row left the table. Row 36 was drawn in its place from the recoded file by
``dv/mutants/bal_mutants.py draw`` and inverts the reset of the valid
pipeline. The generator's unit bench kills it.

Not covered yet
---------------

* The frame error rate of the design against the floating-point decoder.
  fer_rtl holds the design to the fixed-point model, and ``make fer``
  compares that model with the floating-point decoder.
* Weighted round-robin order between rings, in the subsystem testbench.
  Weights are set and every ring is used, but the fetch order is not
  compared with the rule there. The host bench's ``weights`` test checks
  the visits and burst sizes.
* STAT_CLEAR while jobs run, in the subsystem testbench. dual_core checks
  STAT_CORE_BUSY only after a clear with no job in flight. The host bench's
  ``statistics`` test clears the counters in mid-traffic.
* A register read and write meeting on one register.
* The large build's subsystem tests under the ladder bound, other than the
  four that CI runs (section Ladder bound).
