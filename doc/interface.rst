Interface specification
=======================

Ballater-LDPC is seen by firmware as one AXI4-Lite register block, four
submission rings and one completion ring in memory, and one level
interrupt. You load codes and LLR tables through the registers, place 64-byte
descriptors in a submission ring and write its tail register. The subsystem
fetches the descriptors, runs the jobs, moves all data through its own AXI4
master and writes one 16-byte completion record per job into the completion
ring.

Ports
-----

All ports are synchronous to ``clk``. ``rst_n`` is asynchronous and active
low. The AXI4 master has 64-bit addresses, 256-bit data and 4-bit IDs. The
AXI4-Lite slave has 16-bit addresses and 32-bit data.

=====================  =========  =====  ===============================================
Port                   Direction  Width  Meaning
=====================  =========  =====  ===============================================
clk                    in         1      clock, 360 MHz
rst_n                  in         1      asynchronous reset, active low
s_axil_awvalid         in         1      AXI4-Lite write address valid
s_axil_awready         out        1      AXI4-Lite write address ready
s_axil_awaddr          in         16     AXI4-Lite write address
s_axil_awprot          in         3      ignored
s_axil_wvalid          in         1      AXI4-Lite write data valid
s_axil_wready          out        1      AXI4-Lite write data ready
s_axil_wdata           in         32     AXI4-Lite write data
s_axil_wstrb           in         4      AXI4-Lite write strobes
s_axil_bvalid          out        1      AXI4-Lite write response valid
s_axil_bready          in         1      AXI4-Lite write response ready
s_axil_bresp           out        2      OKAY or SLVERR
s_axil_arvalid         in         1      AXI4-Lite read address valid
s_axil_arready         out        1      AXI4-Lite read address ready
s_axil_araddr          in         16     AXI4-Lite read address
s_axil_arprot          in         3      ignored
s_axil_rvalid          out        1      AXI4-Lite read data valid
s_axil_rready          in         1      AXI4-Lite read data ready
s_axil_rdata           out        32     AXI4-Lite read data
s_axil_rresp           out        2      OKAY or SLVERR
m_axi_awvalid          out        1      write address valid
m_axi_awready          in         1      write address ready
m_axi_awid             out        4      write ID, one per write client
m_axi_awaddr           out        64     write address
m_axi_awlen            out        8      beats minus one, at most 15
m_axi_awsize           out        3      always 5 (32 bytes)
m_axi_awburst          out        2      always INCR
m_axi_awcache          out        4      always 0011
m_axi_awprot           out        3      always 000
m_axi_wvalid           out        1      write data valid
m_axi_wready           in         1      write data ready
m_axi_wdata            out        256    write data
m_axi_wstrb            out        32     write strobes
m_axi_wlast            out        1      last beat of a burst
m_axi_bvalid           in         1      write response valid
m_axi_bready           out        1      write response ready
m_axi_bid              in         4      write response ID
m_axi_bresp            in         2      write response
m_axi_arvalid          out        1      read address valid
m_axi_arready          in         1      read address ready
m_axi_arid             out        4      read ID, one per read client
m_axi_araddr           out        64     read address
m_axi_arlen            out        8      beats minus one, at most 15
m_axi_arsize           out        3      always 5 (32 bytes)
m_axi_arburst          out        2      always INCR
m_axi_arcache          out        4      always 0011
m_axi_arprot           out        3      always 000
m_axi_rvalid           in         1      read data valid
m_axi_rready           out        1      read data ready
m_axi_rid              in         4      read data ID
m_axi_rdata            in         256    read data
m_axi_rresp            in         2      read response
m_axi_rlast            in         1      last beat of a burst
rr_req_valid           out        1      re-read request valid
rr_req_ready           in         1      re-read request ready
rr_req_id              out        16     re-read id
rr_req_die             out        8      die
rr_req_block           out        16     block
rr_req_page            out        16     page
rr_req_thresh          out        8      threshold set
rr_rsp_valid           in         1      re-read response valid
rr_rsp_ready           out        1      re-read response ready
rr_rsp_id              in         16     id of the answered request
rr_rsp_error           in         1      the read failed
rr_rsp_addr            in         64     address of the read buffer
rr_rel_valid           out        1      buffer release valid
rr_rel_ready           in         1      buffer release ready
rr_rel_addr            out        64     address of the released buffer
irq                    out        1      interrupt, active high, level
=====================  =========  =====  ===============================================

The re-read port is described in section Recovery ladder.

Register access
---------------

Every register is 32 bits wide at a 4-byte aligned address. An address
whose bits 1:0 are not 00 is not in the map. A write must set all four
strobes. The subsystem answers:

* SLVERR to a write, which then changes nothing, when the address is not in
  the map below, when ``WSTRB`` is not 1111, or when the register refuses
  the value (each refusal is listed with its register)
* SLVERR with data 0 to a read of an address that is not in the map
* OKAY otherwise. Reads of write-only registers and of reserved fields
  return 0. Writes to read-only registers and reserved fields are ignored
  and answered OKAY.

A read and a write can be in progress together. When they meet on one
register, the read returns either the old or the new value. A read whose
address handshake comes after the write's response handshake returns the new
value, and a read whose data handshake comes before the write's address and
data handshake returns the old one. Writes take effect in the order their
responses are sent.

A write takes effect in the cycle after its address and data handshake, and
its response is offered from the cycle after that. This chapter calls that
cycle the write's effect cycle. A register holds the new value from the
cycle after the effect cycle. An ABORT write is applied over several cycles
(section Abort).

Register map
------------

Reset values are given in hexadecimal, and every field of a register
resets to its bits of that value. RW registers read back what was written,
within their fields. RO registers ignore writes, and WO registers read 0.
A W1C bit is cleared by writing 1 to it. An R/W1 register reads a status
bit, and writing 1 to that bit starts the action named in the table.

======================  ======  ======  ==========  ========================================================
Register                Offset  Access  Reset       Meaning
======================  ======  ======  ==========  ========================================================
ID                      0x0000  RO      0xBA1D0100  identifier (31:16), major (15:8), minor (7:0)
BUILD                   0x0004  RO      see below   build parameters
CTRL                    0x0008  RW      0x00000000  ENABLE (0), HALT (1)
STATUS                  0x000C  RO      0x00000000  state of the subsystem
ERR_STATUS              0x0010  W1C     0x00000000  error causes
IRQ_ENABLE              0x0014  RW      0x00000000  CPL (0), ERR (1)
IRQ_STATUS              0x0018  RO      0x00000000  CPL (0), ERR (1)
COAL_COUNT              0x001C  RW      0x00000001  record count threshold (15:0)
COAL_TIME               0x0020  RW      0x00000000  time threshold in cycles (31:0), 0 disables
ABORT                   0x0024  WO      0x00000000  tag to abort (15:0)
RR_EPOCH                0x0028  RW      0x00000000  re-read epoch (3:0)
RR_TIMEOUT              0x002C  RW      0x00000000  re-read timeout in cycles, 0 disables
RR_STALE                0x0030  RO      0x00000000  re-read responses dropped
LLR_BUSY                0x0034  RO      0x00000000  one bit per LLR table in use (31:0)
SQ_BASE_LO(n)           0x0100  RW      0x00000000  ring base address (31:6), bits 5:0 read 0
SQ_BASE_HI(n)           0x0104  RW      0x00000000  ring base address (63:32)
SQ_SIZE(n)              0x0108  RW      0x00000000  log2 of the entry count (4:0)
SQ_HEAD(n)              0x010C  RO      0x00000000  next entry to fetch (15:0)
SQ_TAIL(n)              0x0110  RW      0x00000000  doorbell, next entry to fill (15:0)
SQ_WEIGHT(n)            0x0114  RW      0x00000001  weight (7:0)
SQ_ERROR(n)             0x0118  R/W1    0x00000000  STOPPED (0), write 1 to restart
CQ_BASE_LO              0x0200  RW      0x00000000  ring base address (31:4), bits 3:0 read 0
CQ_BASE_HI              0x0204  RW      0x00000000  ring base address (63:32)
CQ_SIZE                 0x0208  RW      0x00000000  log2 of the entry count (4:0)
CQ_HEAD                 0x020C  RW      0x00000000  next record firmware reads (15:0)
CQ_TAIL                 0x0210  RO      0x00000000  next record to write (15:0)
CQ_ERROR                0x0214  R/W1    0x00000000  STALLED (0), write 1 to retry
STAT_OK                 0x0300  RO      0x00000000  records written with status OK
STAT_UNCORR             0x0304  RO      0x00000000  records written with UNCORRECTABLE
STAT_AXI_ERROR          0x0308  RO      0x00000000  records written with AXI_ERROR
STAT_ABORTED            0x030C  RO      0x00000000  records written with ABORTED
STAT_ZERO_TO_ONE_LO     0x0310  RO      0x00000000  sum of ZERO_TO_ONE over records written (31:0)
STAT_ZERO_TO_ONE_HI     0x0314  RO      0x00000000  sum of ZERO_TO_ONE over records written (47:32)
STAT_ONE_TO_ZERO_LO     0x0318  RO      0x00000000  sum of ONE_TO_ZERO over records written (31:0)
STAT_ONE_TO_ZERO_HI     0x031C  RO      0x00000000  sum of ONE_TO_ZERO over records written (47:32)
STAT_CORE_BUSY_LO(c)    0x0320  RO      0x00000000  cycles in which core c held a job (31:0)
STAT_CORE_BUSY_HI(c)    0x0324  RO      0x00000000  cycles in which core c held a job (47:32)
STAT_CLEAR              0x0330  WO      0x00000000  write 1 to bit 0 to clear every statistic
LADDER_STG_RUNG(k)      0x0400  RW      0x00000000  staged rung k, READS (3:0), LLR_TABLE (12:8)
LADDER_STG_TH(w)        0x0420  RW      0x00000000  staged threshold sets of four reads
LADDER_COMMIT           0x0428  WO      0x00000000  write to check and load the staged ladder
LADDER_STATUS           0x042C  RO      0x00000000  LENGTH (2:0), BUSY (4), ERROR (10:8), ERROR_RUNG (14:12)
LADDER_RUNG(k)          0x0440  RO      0x00000000  rung k of the active ladder, fields as staged
LADDER_TH(w)            0x0460  RO      0x00000000  threshold sets of the active ladder
STG_GEOMETRY            0x1000  RW      0x00000000  Z (7:0), DC (12:8), SHORTENING (26:16)
STG_DECODE              0x1004  RW      0x00000000  ITER_LIMIT (5:0), VNP_OFFSET (13:8), HARD_TABLE (20:16)
STG_SHIFT(r,w)          0x1040  RW      0x00000000  four information-column shifts
STG_COEF(r,w)           0x1080  RW      0x00000000  four coefficients
SLOT_COMMIT             0x1100  WO      0x00000000  SLOT (3:0), CLEAR (8)
SLOT_VALID              0x1104  RO      0x00000000  one bit per slot (15:0)
SLOT_BUSY               0x1108  RO      0x00000000  one bit per slot (15:0)
LLR_TABLE(t,w)          0x2000  RW      0x00000000  four entries of LLR table t
STAT_HIST(c,b)          0x3000  RO      0x00000000  decode results of core c in iteration bin b
======================  ======  ======  ==========  ========================================================

The indexed registers repeat at these addresses:

* ``SQ_*(n)`` at 0x0100 + 0x20 n for ring n = 0 to 3
* ``STAT_CORE_BUSY_LO(c)`` at 0x0320 + 8c and ``STAT_CORE_BUSY_HI(c)`` at
  0x0324 + 8c for core c = 0, 1 (core 1 reads 0 in the small build)
* ``STAT_HIST(c, b)`` at 0x3000 + 0x100 c + 4b for core c = 0, 1 and bin
  b = 0 to 63 (core 1 reads 0 in the small build)
* ``STG_SHIFT(r, w)`` at 0x1040 + 0x20 r + 4w and ``STG_COEF(r, w)`` at
  0x1080 + 0x20 r + 4w, for row r = 0, 1 and word w = 0 to 5
* ``LLR_TABLE(t, w)`` at 0x2000 + 8t + 4w, for table t = 0 to 31 and
  word w = 0, 1
* ``LADDER_STG_RUNG(k)`` at 0x0400 + 4k and ``LADDER_RUNG(k)`` at
  0x0440 + 4k for rung k = 0 to 6
* ``LADDER_STG_TH(w)`` at 0x0420 + 4w and ``LADDER_TH(w)`` at 0x0460 + 4w
  for word w = 0, 1.

The statistics registers and RR_STALE are described in section Statistics.

BUILD
~~~~~

=====  ==========  ===========  ===========
Bits   Field       Large        Small
=====  ==========  ===========  ===========
3:0    CORES       2            1
12:8   CNPS        16           4
20:16  NM          16           12
24     LARGE       1            0
=====  ==========  ===========  ===========

CTRL, STATUS and ERR_STATUS
~~~~~~~~~~~~~~~~~~~~~~~~~~~

===========  =====  ==========  =======================================================
Register     Bits   Name        Meaning
===========  =====  ==========  =======================================================
CTRL         0      ENABLE      the fetcher may start descriptor fetches
CTRL         1      HALT        no new AXI burst is started by any unit
STATUS       0      IDLE        HALT is set, no AXI burst is outstanding and no re-read
                                request is offered
STATUS       1      BUSY        the job table holds at least one job
STATUS       2      CQ_STALLED  the completion writer is stopped by an error
STATUS       7:4    SQ_STOPPED  one bit per submission ring stopped by an error
STATUS       22:16  JOBS        number of jobs in the job table (0 to 64)
ERR_STATUS   0      FETCH       a descriptor fetch had an error response
ERR_STATUS   1      CPL         a completion write had an error response
===========  =====  ==========  =======================================================

STATUS.JOBS, STATUS.BUSY and LADDER_STATUS.BUSY do not count a job whose
record waits for the completion writer (section Fetching).

Clearing ENABLE stops new descriptor fetches, and jobs already fetched still
run and complete. One fetch can still be read after the write (section
Clearing ENABLE).

Setting HALT freezes the AXI master at a burst boundary. An address valid
(``m_axi_arvalid`` or ``m_axi_awvalid``) or ``rr_req_valid`` can still rise
in the cycle after the effect cycle of the write, and none rises later while
HALT is set. An address or re-read request already offered stays offered
until it is accepted, and every burst whose address was offered completes
with all its data and responses. Jobs are not lost, and they continue when
you clear HALT.

An ERR_STATUS bit is cleared by writing 1 to it. A new error of the same
cause in the effect cycle of the clear is kept, so the bit reads 1 after the
write and IRQ_STATUS.ERR stays set. An error in an earlier cycle is cleared
with the bit. Clearing FETCH does not restart the ring, and clearing CPL
does not retry the record. At the ports, an error response whose handshake
comes after the clear's write response sets the bit again. One whose
handshake comes before the clear's address and data handshake can be cleared
or kept, because this chapter gives no cycle in which an error response
reaches ERR_STATUS.

Clearing ENABLE
~~~~~~~~~~~~~~~

The fetch in progress when the write takes effect is completed. At the AXI
port, every descriptor read (``m_axi_arid`` 0) whose AR handshake or read
beat comes after the effect cycle of the write belongs to one fetch of at
most 8 consecutive descriptors of one ring. Its descriptors are handed to
the job table like any others and SQ_HEAD moves past them. Once the last
beat of that fetch has been taken, no AR handshake with ID 0 follows while
ENABLE is clear. That fetch can be one that the fetcher starts in the
effect cycle itself, and its first AR handshake can then come several cycles
after the write response.

Interrupt
---------

``irq`` is high while any bit of IRQ_STATUS AND IRQ_ENABLE is set. It is a
registered level and follows a change of its cause within four cycles.

* IRQ_STATUS.ERR is set while ERR_STATUS is not zero.
* IRQ_STATUS.CPL is the coalescing condition on the completion ring.

A record is unacknowledged from the time it is written until you move
CQ_HEAD past it. With P unacknowledged records (CQ_TAIL minus CQ_HEAD,
modulo the ring size), CPL is set when P is at least COAL_COUNT (a count of
0 acts as 1), or when P is at least 1 and the coalescing timer has reached
COAL_TIME (COAL_TIME not 0). The timer holds 0 while P is 0 and counts
cycles while P is not 0. Every write to CQ_HEAD restarts it at 0, and
writes to COAL_COUNT and COAL_TIME do not restart it. The condition uses the
new COAL_COUNT or COAL_TIME from the cycle after the write's effect cycle,
also for records already written. With the
reset values every record raises the interrupt. Because CPL is a level
computed from CQ_HEAD, a record written while you are draining the ring
keeps it set, and no record can go unannounced.

Submission rings
----------------

A ring is an array of 2\ :sup:`SQ_SIZE` descriptors at SQ_BASE, which must
be 64-byte aligned. SQ_SIZE is from 1 to 16, and 0 (the reset value) means
the ring is not configured and is never fetched. HEAD and TAIL count
entries. The ring is empty when HEAD equals TAIL and full when TAIL + 1
equals HEAD modulo the size, so a ring holds at most 2\ :sup:`SQ_SIZE` - 1
descriptors.

To submit, write the descriptors at entries TAIL onward, then write the new
tail to SQ_TAIL (the doorbell). The subsystem fetches every descriptor from
HEAD up to the last tail written, in ring order, and moves HEAD past each
fetch once all of its data has arrived without error. You may overwrite an
entry as soon as HEAD has moved past it.

Move SQ_TAIL only forward. While the ring is stopped, or while ENABLE is
clear and no fetch from it is in flight, you can write SQ_HEAD's value to
SQ_TAIL to take back the descriptors that have not been fetched.

Refusals with SLVERR:

* SQ_TAIL with a value not below 2\ :sup:`SQ_SIZE`, or while SQ_SIZE is 0
* SQ_BASE_LO, SQ_BASE_HI or SQ_SIZE while the ring is not empty or a fetch
  from it is in flight
* SQ_SIZE with a value above 16.

A fetch is in flight from its start, which comes before the address
handshake of its first descriptor read (``m_axi_arid`` 0), up to and
including the cycle in which HEAD moves past its descriptors. HEAD moves
once the last descriptor beat of the fetch has come through the DMA, in the
sixth cycle after the handshake of the R beat with ``m_axi_rlast`` of its
last burst, and SQ_HEAD reads the new value from the next cycle. The hand-over of the fetched descriptors to the
job table comes later and is not part of the fetch. So a SQ_BASE or SQ_SIZE
write whose effect cycle is the cycle of the move is refused, and one whose
effect cycle comes later is taken when HEAD then equals TAIL, also while
those descriptors still wait for the job table. A fetch that ends with an
error leaves HEAD in place, so the ring stays non-empty.

A write to SQ_SIZE sets HEAD and TAIL to 0. A doorbell on a stopped ring
is accepted, and its descriptors are fetched after the ring is restarted
(section Errors).

Fetching
~~~~~~~~

While ENABLE is set and HALT is clear, the fetcher reads descriptors in
fetches of up to 8 consecutive descriptors through DMA read client 0
(``m_axi_arid`` 0). A fetch is read in one AXI burst, or in two when it
crosses a 512-byte boundary. A fetch starts only after every descriptor of
the previous fetch has been handed to the job table, and it never crosses
the end of the ring or a 4 KiB boundary.

The fetcher does not wait for room for a whole fetch. A fetch starts as soon
as the job table has one free entry (64 less STATUS.JOBS) and the ring being
visited holds a descriptor. It reads the smallest of these counts: the
descriptors in the ring, the entries free at its start, the rest of the
visit's SQ_WEIGHT count and 8, cut at the end of the ring and at a 4 KiB
boundary. So a fetch never reads more descriptors than the table has room
for, and descriptors that wait on a full table are fetched as entries are
freed.

A job leaves the job table when its terminal status is set. Its record then
waits, with up to 15 others, for the completion writer (8 in a queue and 8
in the writer, which takes none while CQ_SIZE is 0). An invalid descriptor
is handed to the job table only when its record can join them, so fetching
also stops while 16 records wait, or 8 while CQ_SIZE is 0. A job aborted
while it waits for dispatch or for a waiting entry is the exception. It
stays in the job table until its record has joined the others and it has
reached the head of the queue it waited in.

The rings are served in weighted round-robin order. The fetcher visits the
rings in the order 0, 1, 2, 3, 0 and so on, skipping rings that are empty,
stopped, unconfigured or have weight 0. On each visit a ring may have up to
SQ_WEIGHT descriptors fetched, in one or more fetches, and the fetcher moves
to the next ring when that count is spent or the ring has run empty. A ring
with weight 0 is never fetched. A write to SQ_WEIGHT sets the count of the
ring's next visit, and a visit in progress keeps its count. Weight 0 ends
the visit, and no fetch from that ring starts after the effect cycle. A
visit also ends when its ring is stopped or unconfigured, while clearing
ENABLE or setting HALT leaves it as it is. When no ring can be visited,
the fetcher keeps its place in the order, and the next visit goes to the
first ring after the last one visited that can be.

The job table holds up to 64 accepted jobs. Decode jobs are handed to the
cores oldest first, and ENCODE jobs to the encoder oldest first.

A tail write in the same cycle as a fetch decision on that ring is seen by
the next decision. So a fetch whose first descriptor read handshake comes at
or before the tail write's handshake reads none of the new descriptors, and a
later fetch can read them or not. Every descriptor up to the last tail
written is fetched exactly once and in ring order, whichever fetch reads it.

Descriptor
~~~~~~~~~~

A descriptor is 64 bytes, little endian. Fields not used by the opcode and
reserved fields are ignored.

======  =====  ==========  ========================================================
Offset  Bits   Field       Meaning
======  =====  ==========  ========================================================
0x00    2:0    OPCODE      ENCODE 1, DECODE_HARD 2, DECODE_SOFT 3, RECOVER 4
0x00    11:8   CODE_SLOT   code slot 0 to 15
0x00    15:12  READS       DECODE_SOFT: number of reads, 1 to 7
0x00    31:16  TAG         returned in the completion record
0x04    4:0    LLR_TABLE   DECODE_SOFT: LLR table 0 to 31
0x04    10:8   LADDER      RECOVER: last rung
0x04    23:16  DIE         RECOVER: die
0x08    15:0   BLOCK       RECOVER: block
0x08    31:16  PAGE        RECOVER: page
0x0C    31:0   STRIDE      DECODE_SOFT: bytes from one read buffer to the next
0x10    63:0   SRC         source buffer
0x18    63:0   DST         destination buffer
0x20           reserved
======  =====  ==========  ========================================================

=============  ===========================  =============================
Opcode         SRC                          DST
=============  ===========================  =============================
ENCODE         user data, K-S symbols       frame, N-S symbols
DECODE_HARD    frame                        user data
DECODE_SOFT    read r at SRC + r x STRIDE   user data
RECOVER        re-read buffers              user data
=============  ===========================  =============================

Buffers may start at any byte. Packing and sizes are given in Decoding and
encoding algorithm, section Packing. The subsystem does not compare
addresses, and the DMA issues the read and write bursts of different jobs
without ordering them against each other. So when one job in flight writes
bytes that another job in flight reads, the order is free for each byte.
Every byte read returns the value that the memory held before or after the
write, and a read that meets a write of several bursts can see any mix of
old and new bytes, across bursts and within one burst, as the memory serves
them. The reading job works on the bytes it read and completes once, as it
would on any other data. Keep the buffers of jobs in flight apart.

Validation
~~~~~~~~~~

A descriptor is invalid when any of these holds:

* OPCODE is not ENCODE, DECODE_HARD, DECODE_SOFT or RECOVER
* CODE_SLOT names a slot whose SLOT_VALID bit is clear
* the opcode is DECODE_SOFT and READS is 0 or above 7
* the opcode is RECOVER and LADDER is not below LADDER_STATUS.LENGTH (with
  no ladder loaded every RECOVER is invalid).

An invalid descriptor reads and writes no data and completes ABORTED with
INVALID set and all counts 0. An ENCODE job on a slot whose staircase is
singular also completes ABORTED with INVALID set and writes nothing.

Completion ring
---------------

The completion ring is an array of 2\ :sup:`CQ_SIZE` records of 16 bytes
at CQ_BASE, which must be 16-byte aligned. CQ_SIZE is from 1 to 16. While
it is 0 (the reset value) the writer takes no record, and records wait for
it (section Fetching). Jobs that finish before you configure the ring
therefore complete into it once CQ_SIZE is written, so write CQ_BASE_LO and
CQ_BASE_HI first.

The writer writes up to eight records at CQ_TAIL in one DMA request, which
the DMA splits at a 512-byte boundary. CQ_TAIL moves past them one a cycle
once every burst of the request has had its write response, and CQ_TAIL
reads the first new value from the fourth cycle after the handshake of the
last response. You read records at CQ_HEAD and write CQ_HEAD to hand
entries back. The ring is full when CQ_TAIL + 1 equals CQ_HEAD modulo the
size. The writer then waits, so records are delayed and never dropped.

Refusals with SLVERR:

* CQ_HEAD with a value not below 2\ :sup:`CQ_SIZE`
* CQ_BASE_LO, CQ_BASE_HI or CQ_SIZE while CQ_HEAD differs from CQ_TAIL or
  the writer holds a record
* CQ_SIZE with a value above 16.

A write to CQ_SIZE sets CQ_HEAD and CQ_TAIL to 0 and the phase to 1. All
three change together, from the cycle after the write's effect cycle, for
every reader of them (register reads, P and the coalescing timer, the
refusals above and the writer). So P stays 0 across the write when every
record has been acknowledged.

Move CQ_HEAD only forward, from its current value up to CQ_TAIL at most.
The subsystem cannot tell such a value from another one below the ring
size, so it accepts any of them and uses it as written. The writer then
treats the entries from CQ_TAIL up to two before the new CQ_HEAD as free.
These entries were already free before the write, so no record that you
have not read is overwritten. P is CQ_TAIL minus CQ_HEAD modulo the ring
size for every value (section Interrupt), so a value past CQ_TAIL counts
entries that hold no new record and can set IRQ_STATUS.CPL. With CQ_HEAD
equal to CQ_TAIL + 1 the ring is full, and the writer waits until you write
CQ_HEAD again.

Completion record
~~~~~~~~~~~~~~~~~

A record is 16 bytes, little endian, written in one AXI beat.

======  =====  ===========  ==========================================================
Offset  Bits   Field        Meaning
======  =====  ===========  ==========================================================
0x00    15:0   TAG          the descriptor's tag
0x00    17:16  STATUS       OK 0, UNCORRECTABLE 1, AXI_ERROR 2, ABORTED 3
0x00    18     INVALID      ABORTED because the descriptor or slot was invalid
0x00    19     RR_ERROR     RECOVER ended by a re-read error response
0x00    20     RR_TIMEOUT   RECOVER ended by a re-read timeout
0x00    31     PHASE        written as 1 on the first pass through the ring
0x04    5:0    ITERATIONS   decoder iterations
0x04    10:8   RUNG         rung of the last RECOVER attempt, 0 for other opcodes
0x04    26:16  CORRECTED    corrected symbols
0x08    13:0   ZERO_TO_ONE  bits corrected from 0 to 1
0x08    29:16  ONE_TO_ZERO  bits corrected from 1 to 0
0x0C    1:0    RING         submission ring of the descriptor
======  =====  ===========  ==========================================================

Other bits are written as 0. ITERATIONS, CORRECTED and the two counts are
defined in Decoding and encoding algorithm, sections Convergence and
iteration count and Correction counts. They are reported for decode jobs with
status OK or UNCORRECTABLE and are 0 in every other record. A RECOVER record
carries the counts of its last attempt, and a RECOVER that ended on a
re-read error or timeout reports them as 0.

The writer puts PHASE = 1 in every record of its first pass through the
ring, PHASE = 0 in the second pass, and so on, flipping each time CQ_TAIL
wraps to 0. To find new records, clear the ring memory to zero before you
write CQ_SIZE, start with an expected phase of 1 and your head at 0. The
record at your head is new when its PHASE equals the expected phase. After
reading it, advance your head, flip the expected phase when the head wraps
to 0, and write CQ_HEAD when you are ready to hand entries back. You can
also read CQ_TAIL, which moves only after the record's write response.

Records come back in any order and are matched by TAG. Every accepted
descriptor produces exactly one record. A record is written only after
every data write of its job has had its write response, so a record never
passes its data.

Code slots
----------

A code slot holds the parameters of one code, defined in Decoding and
encoding algorithm, section Codes. You fill the staging registers and then
write SLOT_COMMIT, which copies the staging registers into the slot and sets
its SLOT_VALID bit. Writing SLOT_COMMIT with CLEAR set empties the slot
instead. The staging registers keep their values, so you can commit the same
code to several slots.

=================  ========  ===========  ================================================
Register           Bits      Field        Meaning
=================  ========  ===========  ================================================
STG_GEOMETRY       7:0       Z            lifting size
STG_GEOMETRY       12:8      DC           block columns
STG_GEOMETRY       26:16     SHORTENING   S, shortened information symbols
STG_DECODE         5:0       ITER_LIMIT   iteration limit L
STG_DECODE         13:8      VNP_OFFSET   variable node offset
STG_DECODE         20:16     HARD_TABLE   LLR table used by DECODE_HARD
STG_SHIFT(r, w)    8i+6:8i   SHIFT        s(r, 4w+i), i = 0 to 3, columns 0 to 21
STG_COEF(r, w)     8i+5:8i   COEF         h(r, 4w+i), i = 0 to 3, columns 0 to 23
=================  ========  ===========  ================================================

Coefficients of columns DC-2 and DC-1 are those of the staircase columns A
and B. STG_SHIFT(r, 5) holds columns 20 and 21 in its low two bytes, and
its high two bytes are reserved.

A SLOT_COMMIT write is refused with SLVERR, and the slot is unchanged, when:

* the slot is busy (its SLOT_BUSY bit is set), for a commit or a clear
* for a commit, Z is not a multiple of 16 from 16 to 128, DC is not from
  12 to 24, DC x Z exceeds 1,536, SHORTENING is not below (DC-2) x Z,
  ITER_LIMIT is 0, a coefficient of a column below DC is 0, or a shift of a
  column below DC-2 is not below Z.

A slot is busy from the time a descriptor naming it is accepted into the job
table until that job's terminal status is set. Accepting a descriptor and
writing a slot never happen in the same cycle, so a write either is refused
or completes before the descriptor is validated against the new contents.

LLR tables
----------

Each of the 32 tables has eight entries, signed 6-bit values. Entry 4w+i of
table t is in bits 8i+5 to 8i of LLR_TABLE(t, w), and reads return it sign
extended to bits 8i+7 to 8i. All entries reset to 0.

A table is in use from the time a job that names it is accepted until that
job's terminal status is set. A DECODE_SOFT job names its LLR_TABLE. A
DECODE_HARD job names its slot's HARD_TABLE as it was at acceptance. A
RECOVER job names its slot's HARD_TABLE and the LLR_TABLE of every rung from
1 to its LADDER. LLR_BUSY shows one bit per table in use. A write to
LLR_TABLE(t, w) while table t is in use is refused with SLVERR and changes
nothing. As with code slots, acceptance and a table write never happen in
the same cycle.

Recovery ladder
---------------

A RECOVER job reads its page again through the flash sequencer, first once
and then at more thresholds, until a decode succeeds or the descriptor's
last rung has been tried. The rungs are given by one ladder table that all
RECOVER jobs share.

Ladder table
~~~~~~~~~~~~

Rung k gives the cumulative number of reads that its attempt combines and,
from rung 1 on, the LLR table for that combination. Read r is requested with
its own threshold set, whichever rung first needs it.

=====================  ========  ===========  ===============================================
Register               Bits      Field        Meaning
=====================  ========  ===========  ===============================================
LADDER_STG_RUNG(k)     3:0       READS        reads 0 to READS-1 make up rung k's attempt
LADDER_STG_RUNG(k)     12:8      LLR_TABLE    table of rung k, ignored for rung 0
LADDER_STG_TH(w)       8i+7:8i   THRESH       threshold set of read 4w+i, i = 0 to 3
LADDER_STATUS          2:0       LENGTH       rungs in the active ladder, 0 if none
LADDER_STATUS          4         BUSY         a RECOVER job is in the job table
LADDER_STATUS          10:8      ERROR        why the last refused commit was refused
LADDER_STATUS          14:12     ERROR_RUNG   first rung that failed the check
=====================  ========  ===========  ===============================================

LADDER_STG_TH(1) holds reads 4 to 6 in its low three bytes, and its high
byte is reserved. You fill the staging registers, which are never refused,
and then write LADDER_COMMIT with any value. At that write the staged rungs
are checked in order from rung 0, and the first that fails gives ERROR and
ERROR_RUNG:

=====  ==========================================================================
ERROR  Cause
=====  ==========================================================================
0      no commit has been refused since reset or since the last accepted commit
1      rung 0 has READS other than 1
2      rung k (k from 1 to 6) has READS not 0, and it is not above rung k-1's
       READS or rung k-1's READS is 0
3      rung k has READS above 7
4      a RECOVER job is in the job table (ERROR_RUNG is 0)
=====  ==========================================================================

Cause 4 is checked first, and at one rung, cause 3 is checked before
cause 2. No descriptor is accepted in the effect cycle of a commit, so a
RECOVER job accepted before that cycle and still in the table
refuses the commit with cause 4, and a descriptor accepted after it is
validated against the new ladder. A refused commit is answered with SLVERR
and leaves the active ladder unchanged. An accepted commit copies the
staging registers into the active ladder, sets LENGTH to the number of rungs
before the first rung whose READS is 0 (7 when there is none), and clears
ERROR and ERROR_RUNG. LADDER_RUNG(k) and LADDER_TH(w) read the active ladder
back with the same fields. After reset the active ladder is empty (LENGTH
0), so every RECOVER descriptor is invalid until you commit one.

For example, rungs with READS 1, 3, 5, 7 and then 0 give LENGTH 4. Reads 1
and 2 are added at rung 1, reads 3 and 4 at rung 2 and reads 5 and 6 at
rung 3.

Running a ladder
~~~~~~~~~~~~~~~~

A RECOVER job with LADDER = L runs these attempts, rung by rung from 0:

#. It requests the reads that rung k adds (rung 0 requests read 0), in read
   order, each with its threshold set.
#. Once every read of rung k has a buffer, the attempt joins the dispatch
   queue behind the jobs already in it. It is decoded like DECODE_SOFT with
   the rung's READS reads, read r taken from the buffer of read r, and the
   rung's LLR_TABLE. Rung 0 is decoded like DECODE_HARD, with the code
   slot's HARD_TABLE.
#. The ladder ends when the attempt's status is OK, when k equals L, when
   the status is AXI_ERROR or ABORTED, or when an abort has reached the job
   (section Abort). Otherwise the job goes on with rung k+1.

An attempt writes its user data to DST only when its decode ends OK or it
is the attempt of rung L. An attempt that ends UNCORRECTABLE below rung L
writes nothing. What DST holds after an attempt that ends AXI_ERROR is given
in section Data after an AXI error. The record gives the status of the last
attempt, its rung in RUNG and its ITERATIONS, CORRECTED and counts.

A re-read error response or a timeout ends the ladder at once with status
UNCORRECTABLE, RUNG set to the rung whose reads were requested, RR_ERROR or
RR_TIMEOUT set, counts 0, and no data written. When an error and a timeout
of one job are seen in the same cycle, the record has RR_ERROR.

Re-read port
~~~~~~~~~~~~

The three channels use valid/ready handshakes. A transfer happens in a cycle
in which both valid and ready are high, and valid, once raised, stays high
with its fields unchanged until then.

==============  ======================================================================
Channel         Transfer
==============  ======================================================================
request         ``rr_req_id``, die, block and page from the descriptor, and the
                threshold set of the read
response        ``rr_rsp_id`` of the request it answers, ``rr_rsp_error``, and
                ``rr_rsp_addr``, the buffer holding the page as it was read
release         ``rr_rel_addr``, a buffer that the subsystem no longer reads
==============  ======================================================================

The buffer holds the stored symbols of one read in the layout of a frame
(section Packing of Decoding and encoding algorithm). It must stay unchanged
until it is released. A response with ``rr_rsp_error`` set carries no buffer,
and its address is ignored and never released.

A request's id has four fields:

=====  ==========  ===============================================================
Bits   Field       Meaning
=====  ==========  ===============================================================
15:12  EPOCH       RR_EPOCH when the request was made
11:7   ENTRY       waiting entry of the job, 0 to 31
6:4    READ        read 0 to 6
3:0    GEN         generation of the waiting entry
=====  ==========  ===============================================================

A RECOVER job takes one of 32 waiting entries before its first request and
holds it until its terminal status is set, through all its attempts. Jobs
take entries in acceptance order. A RECOVER job that finds every entry held
stays in the job table without requesting and without a timeout until one is
free. Each time an entry is taken it gets the next generation (modulo 16), and
every request of that job carries it. Requests of different jobs are offered
in any order.

The sequencer answers each request at most once, in any order. A response is
taken when its EPOCH equals RR_EPOCH, its ENTRY is held by a job with that
GEN, and that job has a request outstanding for READ. A job whose ladder has
ended on an error, a timeout or an abort has no request outstanding. Every
other response is stale. A stale response is accepted, dropped and counted
in RR_STALE, and its buffer, if it has one, is released at once.

When a job's ladder ends on an error, a timeout or an abort while it has
requests outstanding, those ids stay reserved. A request still offered on
``rr_req_*`` when its job's ladder ends counts as outstanding. It stays
offered until it is accepted, and its answer is stale. An entry is not taken
again while its next generation has a request that can still be answered,
and it becomes free once every such request has been answered or RR_EPOCH
has been written. A request that is never answered therefore holds its
entry until you write RR_EPOCH.

``rr_rsp_ready`` is low while the release queue (section Buffer release),
the address offered on ``rr_rel_*`` included, holds 14 or more addresses,
and while no port accepts a transfer after a reset (section Reset). It is
high otherwise. The buffer of an accepted response joins the queue in the
next cycle. At most 64 requests can wait in the timeout
queue. A request joins it when accepted and leaves it when answered and
every earlier request has left, or when it times out. A request accepted
while RR_TIMEOUT is 0 does not join the queue. No request is offered while
the queue is full.

Timeout
~~~~~~~

RR_TIMEOUT gives the cycles from a request's acceptance to its response's
acceptance, using the value when the request was accepted. RR_TIMEOUT = 0
turns timeouts off. A write of 2\ :sup:`31` or more is refused with SLVERR
and leaves RR_TIMEOUT unchanged. A response accepted less than RR_TIMEOUT
cycles after its request is taken. A request that has had no response for
RR_TIMEOUT + 8 cycles after its acceptance has timed out. In between either
can happen, exactly one of them. Timeouts are detected in acceptance order,
so after you shorten RR_TIMEOUT a request can time out as late as the
requests accepted before it.

A request accepted on ``rr_req_*`` in the effect cycle of an RR_TIMEOUT write
or before it uses the old value, and a request accepted later uses the new
value. This also decides whether the request can time out at all when one
of the two values is 0.

When one read of a job times out in the cycle in which the job takes an
answer to another of its reads, the answer goes first. It is taken, not
counted in RR_STALE, and its buffer is held by the job and released with
its other buffers. The timeout then applies in a later cycle, and the job
completes UNCORRECTABLE with RR_TIMEOUT unless the answer of the timed-out
read itself is taken first, within the window given above. An error answer
in that cycle ends the ladder with RR_ERROR instead (section Running a
ladder).

Ladder bound
~~~~~~~~~~~~

Every accepted descriptor completes exactly once. A RECOVER job with
LADDER = L writes its record within

::

   B = E + W + sum over k = 0 to L of (P_k + n_k + T + 8 + S + Q_k + D_k)

cycles of its acceptance into the job table, provided RR_TIMEOUT is not 0
from its acceptance to its record. The terms are:

=====  ========================================================================
Term   Meaning
=====  ========================================================================
T      the largest of the values that RR_TIMEOUT holds from the job's acceptance
       to its record and of the values that the requests still waiting in the
       timeout queue at the job's acceptance were accepted with
n_k    the reads that rung k adds (READS of rung k minus READS of rung k-1,
       with n_0 = 1), requested one per cycle
S      32 cycles, the sequencer's own share of one rung: from the result of
       rung k-1 to the first request of rung k, and from the last answer
       taken or the timeout to the attempt joining the dispatch queue
E      the wait for a waiting entry, 0 while fewer than 32 entries are held
P_k    the cycles in which rung k still has a read to request and none of
       its requests is accepted (``rr_req_ready`` low, the port carrying
       another job's request, the timeout queue full, HALT set)
Q_k    the wait of rung k's attempt in the dispatch queue, behind the jobs
       ahead of it (at most 63, each waiting no longer than its own decode)
D_k    the time a core holds rung k's attempt, from the job handshake to its
       result: the frame load, at most the slot's ITER_LIMIT iterations and
       the output
W      the record path, from the terminal status to CQ_TAIL moving past the
       record (records queued ahead, a full completion ring, the write
       response)
=====  ========================================================================

A rung that ends on an error or a timeout ends the sum there, and an abort
ends it at once, so every record arrives within B. E, P_k and Q_k are
set by the environment and are 0 for a lone job whose sequencer accepts
every request at once. W is set by the environment too, and a lone
record's W is given below. E is unbounded while every entry is held by a job
whose requests are never answered, and with RR_TIMEOUT = 0 there is no
bound, because a request that is never answered waits for good.

For a lone job, D_k is the frame load, the iterations and the output. The
load ends 2 + k I cycles before the verdict of k iterations, where I is
the iteration time. W of a lone record is the record path's own share,
from the cycle of the terminal status to the cycle in which CQ_TAIL moves
past the record, plus the memory's time from the record's W beat to its
write response. The table gives the largest figures of ten lone hard
attempts on the nominal code (1,536 symbols, dc 24), with every ready high
and a memory that answers each burst 8 to 24 cycles after its address or
last W beat. A slower memory adds its extra latency once to the load and
once to the output. A soft attempt's load also fetches its further reads,
one 256-bit beat a cycle.

=========================================  =====  =====
Part                                       Large  Small
=========================================  =====  =====
Frame load, job handshake to load end      450    935
Iteration time I                           298    650
Output, verdict to result handshake        273    536
Record path's own share of W               16     16
=========================================  =====  =====

No other code has more groups, columns or user symbols than the nominal
code, so the table bounds the load and output of every code slot with two
additions. A code whose K - S user symbols leave a remainder r modulo 16
loads up to 2r + 1 cycles longer, because each of its two parity columns is
shifted by r before its first group. A code whose user data ends inside a
256-bit beat writes that beat after its last column has been read, so its
output can take up to the memory's time from that W beat to its write
response longer, which the nominal code spends reading its two parity
columns. In every code measured, I was 2 cycles more than the lone frame's
iteration time that Decoder core, section Slot timing, gives.

Buffer release
~~~~~~~~~~~~~~

Every buffer address taken with a response is released exactly once on
``rr_rel_*``:

* a stale response's buffer at once. It joins the release queue in the
  cycle after the response's handshake.
* a job's buffers once the job's terminal status is set, which happens after
  its last DMA read of them (a job in a core is released after its result
  returns, also when it was aborted there).

Releases wait in a queue of 16 addresses while ``rr_rel_ready`` is low. The
buffers of a job that ends while the queue is full stay with the job's
waiting entry, which is not free until they have joined the queue.
Releases come in any order, and releases and records are not ordered with
each other. A reset ends any
release offer on ``rr_rel_*`` without a transfer, and no buffer handed out
before the reset is released after it. When the sequencer sees the
subsystem reset it must take back every buffer that it has sent with a
response and not seen released, whether a job held it or it was waiting in
the release queue.

Epoch
~~~~~

Write RR_EPOCH after every reset of the subsystem. Every value you write to
RR_EPOCH must be one that the sequencer holds in no request or response,
because an accepted write frees every reserved id and a late answer that
carries the new value would be taken as current. A write to RR_EPOCH is
refused with SLVERR while a RECOVER job is in the job table
(LADDER_STATUS.BUSY), and a write of the current value is refused with
SLVERR at any time. As with a ladder commit, no descriptor is accepted in
the effect cycle of the write, so a RECOVER job accepted before that cycle
and still in the table refuses the write. RR_STALE is cleared by STAT_CLEAR
with the other statistics, and a response dropped in the cycle the clear
takes effect is counted after it.

Abort
-----

Writing a tag to ABORT aborts every job in the job table with that tag. The
write response is offered once the abort has been applied to every matching
job. A tag that matches no job is ignored. Which descriptors the abort
reaches is given in section Abort and descriptor acceptance.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - State of the job
     - Effect
   * - waiting for dispatch
     - completes ABORTED at once, reads and writes nothing
   * - RECOVER waiting for an entry
     - completes ABORTED at once
   * - RECOVER waiting on re-reads, or its attempt waiting for dispatch
     - completes ABORTED at once, its outstanding requests become stale and its
       buffers are released
   * - loading, decoding or encoding
     - dropped at its next slot or beat boundary, then completes after its
       issued DMA transfers have drained (a RECOVER then releases its
       buffers). The status is AXI_ERROR when one of those transfers had an
       error response and ABORTED otherwise
   * - RECOVER ended by a re-read error or timeout, record waiting
     - ignored, the job completes UNCORRECTABLE with RR_ERROR or RR_TIMEOUT
   * - RECOVER attempt below LADDER that ends UNCORRECTABLE after the abort
       reaches it
     - completes ABORTED when the attempt returns, requests no further read
       and releases its buffers
   * - writing output
     - ignored, the job completes normally
   * - finished, record waiting
     - ignored, the record is written as it stands

An aborted RECOVER record has all counts 0. RUNG is the rung whose reads
the job was requesting or whose attempt it was running when the abort
reached it, which is k + 1 once attempt k has ended UNCORRECTABLE below
LADDER. The first event to reach the job decides its terminal status,
which is set exactly once. An error response is the exception, because an
abort never hides one. A job that returns its result in the same cycle as
the abort reaches it keeps that result, and so does a RECOVER whose re-read
error or timeout is seen in the same cycle. A re-read response taken before
the abort reaches the job, or in the same cycle, is released with the job's
other buffers, and one that arrives later is stale.

Abort at the ports
~~~~~~~~~~~~~~~~~~

The states above are inside the subsystem. What you see of an abort at the
ports, and what the record then holds, is given below in terms of these
events, for every opcode alike.

==========================  ======================================================================
Event                       Cycle at the ports
==========================  ======================================================================
abort handshake             the address and data handshake of the ABORT write on ``s_axil_*``
abort response              the first cycle in which ``s_axil_bvalid`` is high for that write
source beat                 a read data beat (``m_axi_rvalid`` and ``m_axi_rready`` high) of a
                            burst that reads the job's source. The source is SRC for ENCODE and
                            DECODE_HARD, the reads of a DECODE_SOFT job and the re-read buffers
                            of a RECOVER job's attempt
last source beat            the source beat after which the job, or for a RECOVER job the attempt
                            it is running or waiting to run, has read every byte of its source
first output write          the first write address handshake (``m_axi_awvalid`` and
                            ``m_axi_awready`` high) of a burst in the job's DST
==========================  ======================================================================

Every burst issued for a job is answered in full before its record is
written, also when the job is aborted. An error response is ``m_axi_rresp``
or ``m_axi_bresp`` other than OKAY.

#. A job completes AXI_ERROR when one of its source beats, or one write
   response of its output, has an error response. This holds whether the
   error response comes before the abort handshake, between the abort
   handshake and the abort response, or after the abort response while the
   job's issued reads drain.
#. Without an error response, a job completes ABORTED when the abort response
   comes before its last source beat. A job that has not read its source yet
   (waiting for dispatch, or a RECOVER job waiting for an entry or on
   re-reads) is aborted in this way.
#. A job whose first output write comes before the abort handshake ignores
   the abort and completes as it would have without it, AXI_ERROR included.
#. Between these points, from an abort response at or after the last source
   beat up to an abort handshake at or before the first output write, the
   job completes either ABORTED or as it would have without the abort. A
   job that completes ABORTED has made no output write.

Rule 1 covers every burst issued for the job, also one issued after the
abort response. So you can tell the status of an aborted job from the bursts
of its source and destination alone, except in the window of rule 4.

A RECOVER job also meets the abort on its re-reads. No re-read request of
the job is offered on ``rr_req_*`` for the first time after the abort
response, also when the attempt that it was running ends UNCORRECTABLE
below LADDER. A re-read response whose handshake on ``rr_rsp_*`` comes
after the abort response is stale. It is counted in RR_STALE, its buffer is
released, and the job completes ABORTED.
While the job has requests that were accepted on ``rr_req_*`` and not
answered, and RR_TIMEOUT is unchanged since their acceptance, it completes
ABORTED when the abort response comes fewer than RR_TIMEOUT cycles after the
acceptance of each of them. It completes UNCORRECTABLE with RR_TIMEOUT when
the abort handshake comes RR_TIMEOUT + 8 or more cycles after the acceptance
of one of them (section Timeout). Between the two, either status can occur.
An error answer ends the ladder with RR_ERROR when it reaches the job before
the abort or in the same cycle, and this chapter gives no cycle in which an
answer accepted on ``rr_rsp_*`` reaches its job. So for an error answer
accepted before the abort response, either status can occur.

Abort and descriptor acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The abort reaches the jobs with its tag that were accepted into the job
table up to and including the cycle of the write's address and data
handshake. No descriptor is accepted from the effect cycle up to the cycle
before ``s_axil_bvalid`` rises. From the cycle in which the response is
first offered, descriptors are accepted again, also before the response
handshake, and a descriptor accepted then runs normally even when it
carries the aborted tag.

The response is offered four cycles after the handshake at the earliest.
It comes later while a job is being handed to a core or the encoder, and by
one cycle for each matching job after the first.

Acceptance is not seen at the ports. A descriptor whose fetch has its last
read beat at or after the abort response is accepted after the response is
offered, so it runs normally. A descriptor fetched earlier can be accepted
before the abort handshake or after the response, so the abort may or may
not reach it.

Errors
------

===================================  ==========================================================
Error response on                    Effect
===================================  ==========================================================
a descriptor fetch                   the fetch is discarded and HEAD stays put, the ring stops
                                     (SQ_ERROR.STOPPED), ERR_STATUS.FETCH is set. Writing 1 to
                                     SQ_ERROR restarts the ring at HEAD
a data read or write of a job        the job completes AXI_ERROR once its transfers have drained,
                                     also when it was aborted (section Abort at the ports)
a completion write                   the writer stops with the records of the request held,
                                     CQ_ERROR.STALLED and ERR_STATUS.CPL are set. Writing 1 to
                                     CQ_ERROR writes every record of the request again at the
                                     same entries
===================================  ==========================================================

Other rings keep running while one is stopped. While the completion writer is
stopped, jobs keep finishing and their records wait, so fetching stops once
the job table is full or 16 records wait (section Fetching), until you
retry. A record is never lost or written twice to two entries.

The restart or retry acts in the cycle after the effect cycle of the write.
Writing 1 to SQ_ERROR while the ring is not stopped, or to CQ_ERROR while
the writer is not stalled, is answered OKAY and changes nothing. An error
that is seen in the effect cycle of such a write or before it is restarted
or retried by the write, and an error seen later leaves the ring stopped or
the writer stalled. In every case ERR_STATUS keeps the cause, a restarted
ring fetches again from HEAD, and a retried record is written at the entry
it was held for. At the ports, an error response whose handshake comes after
the write response of SQ_ERROR or CQ_ERROR leaves the ring stopped or the
writer stalled. For one whose handshake comes before the write's address and
data handshake, either can occur, because this chapter gives no cycle in
which an error response stops the ring or the writer.

Data after an AXI error
~~~~~~~~~~~~~~~~~~~~~~~

A job that completes AXI_ERROR has written to its destination only what the
table below gives. The DMA neither retries nor stops a request after an
error response, and it never writes outside the destination's bytes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Error response on
     - Destination after the job
   * - a read of the frame load or of the encoder input
     - nothing written, because the job is dropped before its output stage
   * - a write of the output
     - every burst of the output was issued. Bursts answered OKAY hold the
       output that the job would have written without the error, and the bytes
       of a burst answered with an error response may or may not have been
       written

The output of a decode job is the user data of its stored decisions, whether
the decode converged or stopped at the iteration limit. An ENCODE job's
output is its frame. For a RECOVER job the table applies to the attempt
that ended AXI_ERROR, and the attempts before it wrote nothing, because each
of them ended UNCORRECTABLE below rung L. So a RECOVER job that ends
AXI_ERROR on a read has written nothing to DST, and one that ends AXI_ERROR
on a write of rung L's attempt (or of an attempt whose decode ended OK)
leaves that attempt's output as the table gives.

Statistics
----------

The statistics unit counts completion records, corrected bits, busy cycles
and decoder iterations. Every counter is 0 after reset, counts up and
saturates at its largest value instead of wrapping. Writing 1 to bit 0 of
STAT_CLEAR sets every counter in the table below to 0, RR_STALE included.
Writes to STAT_CLEAR with bit 0 clear change nothing.

=======================  ======  =====  ==============================================================
Counter                  Offset  Width  Adds
=======================  ======  =====  ==============================================================
STAT_OK                  0x0300  32     1 for each record written with status OK
STAT_UNCORR              0x0304  32     1 for each record written with UNCORRECTABLE
STAT_AXI_ERROR           0x0308  32     1 for each record written with AXI_ERROR
STAT_ABORTED             0x030C  32     1 for each record written with ABORTED
STAT_ZERO_TO_ONE         0x0310  48     the ZERO_TO_ONE field of each record written
STAT_ONE_TO_ZERO         0x0318  48     the ONE_TO_ZERO field of each record written
STAT_CORE_BUSY(c)        0x0320  48     1 in each cycle in which core c holds at least one job
STAT_HIST(c, 0)          0x3000  32     1 for each decode result of core c with status UNCORRECTABLE
STAT_HIST(c, b), b > 0   0x3000  32     1 for each decode result of core c with status OK and
                                        ITERATIONS equal to b
RR_STALE                 0x0030  32     1 for each stale re-read response
=======================  ======  =====  ==============================================================

A record is counted when CQ_TAIL moves past it, so a record held by a
stopped completion writer is not yet counted. A decode result is what a core
returns for one decode, which is every DECODE_HARD and DECODE_SOFT job and
every attempt of a RECOVER job, including attempts below the last rung that
write no record. Decode results with status AXI_ERROR or ABORTED, ENCODE
jobs and invalid descriptors are not in the histogram. Bins 1 to 63 cover
every iteration limit that a code slot can hold, and the sum over all 64
bins of core c is the number of its decode results with status OK or
UNCORRECTABLE.

A 48-bit counter is read as two words. The LO word holds bits 31:0 and the
HI word holds bits 47:32 in its bits 15:0. A read of a LO word latches bits
47:32 of the same counter. A read of a HI word returns the latched bits when
the last LO word read was of the same counter, and the current bits 47:32
otherwise. To read a consistent value, read LO and then HI. At 360 MHz a
48-bit busy count saturates after nine days of continuous work, and a
32-bit record count after more than an hour at the highest record rate, so
you should read and clear the counters well within that.

Timing of updates, reads and clears:

* An event updates its counter within four cycles (the move of CQ_TAIL, the
  result handshake of the core, the handshake of a stale response on
  ``rr_rsp_*``, or the busy cycle). A read whose address handshake is four
  or more cycles after an event sees it.
* A read samples its counter in the cycle after its address handshake. An
  update made in that cycle is not seen, so the read returns the old value.
* A clear takes effect in one cycle, at the latest in the cycle in which its
  write response is sent, and a read whose address handshake follows that
  response sees the cleared counters. An update made in the same cycle as
  the clear is counted after it, so the counter is left at 1 (or at the record's ZERO_TO_ONE or
  ONE_TO_ZERO for the sums) instead of 0. Every event made before the
  clear cycle is cleared, also when its update is still in flight.
* The LO latch is not cleared by STAT_CLEAR. A HI read after a clear returns
  the bits latched by the LO read before it.

Reset
-----

``rst_n`` resets the whole subsystem. There is one clock domain and one
reset, so no part of the subsystem can be reset alone. Every register
returns to its reset value, every code slot is emptied, every LLR table is
zeroed and every job in flight is discarded without a record. No port
accepts a transfer while ``rst_n`` is low or at the first three rising edges
of ``clk`` at which ``rst_n`` is high, and no output is valid during that
time. ``m_axi_rready`` and ``m_axi_bready`` are high at every rising edge
from the fifth at which ``rst_n`` is high until the next reset. An AXI4-Lite
access that has not had its response when ``rst_n`` falls gets none, so your
master must drop it.

A response to an AXI transfer issued before a reset must never arrive after
it. Reset the subsystem only through this sequence:

#. Write CTRL.HALT = 1.
#. Read STATUS until IDLE is 1. HALT keeps new bursts from starting, so IDLE
   stays set once it is reached.
#. Assert ``rst_n``.

After the reset, set up the rings, code slots, LLR tables and ladder again,
write a new RR_EPOCH and set CTRL.ENABLE. Re-read requests that were
outstanding at the reset are forgotten, and their responses arrive with the
old epoch and are dropped as stale.

Ordering
--------

Where two requests meet on one register, table, job or port in one cycle,
or overlap in time, the outcome is given below with the section that states
the rule. Where the outcome is "either order", you must not rely on one.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Requests that meet
     - Outcome
     - Section
   * - register read and write
     - the read returns the old or the new value, the new one when its address
       handshake follows the write response
     - Register access
   * - two register writes
     - they take effect in the order of their responses
     - Register access
   * - ERR_STATUS clear and a new error of that cause in the effect cycle
     - the new error is kept, and the bit reads 1 after the write. An error
       response after the write response always sets it again
     - CTRL, STATUS and ERR_STATUS
   * - ENABLE cleared and a descriptor fetch
     - descriptor reads after the effect cycle belong to one fetch, which
       completes, and no read with ID 0 follows it
     - Clearing ENABLE
   * - HALT set and a new burst or re-read request
     - an address valid or ``rr_req_valid`` can rise up to the cycle after the
       effect cycle, and offered ones complete
     - CTRL, STATUS and ERR_STATUS
   * - doorbell and a fetch decision on one ring
     - the fetch uses the tail it saw and the next decision the new one, so no
       descriptor is skipped or fetched twice. A fetch that starts at or before
       the doorbell's handshake reads none of the new descriptors
     - Fetching
   * - doorbell on a stopped ring
     - accepted, and fetched after the SQ_ERROR restart
     - Submission rings
   * - SQ_WEIGHT write and a visit of that ring
     - the visit keeps its count, and weight 0 ends it after the effect cycle
     - Fetching
   * - SQ_ERROR write while the ring is not stopped
     - changes nothing, and a fetch error seen in the effect cycle or before is
       restarted by the write. One answered after the write response leaves
       the ring stopped
     - Errors
   * - SQ_BASE or SQ_SIZE and a fetch
     - refused while the ring is not empty or a fetch from it is in flight, up
       to the cycle in which HEAD moves past the fetch's descriptors
     - Submission rings
   * - descriptors and a full job table
     - a fetch starts once one entry is free and reads no more descriptors
       than the entries free at its start
     - Fetching
   * - slot write and a job naming the slot
     - refused while the slot is busy, never in the cycle of an acceptance
     - Code slots
   * - LLR table write and a job naming it
     - refused while the table is in use, never in the cycle of an acceptance
     - LLR tables
   * - ladder commit and a RECOVER job
     - refused (cause 4) while a RECOVER job is in the table, never in the
       cycle of an acceptance
     - Ladder table
   * - RR_EPOCH write and a RECOVER job
     - refused while a RECOVER job is in the table, never in the cycle of an
       acceptance
     - Epoch
   * - abort and a descriptor acceptance
     - a descriptor accepted up to the cycle of the ABORT write's handshake is
       aborted, none is accepted from the effect cycle until the response is
       offered, and one accepted from then on runs normally. One whose fetch
       ends at or after the abort response runs normally
     - Abort and descriptor acceptance
   * - abort and a job finishing
     - ABORTED when the abort response comes before the job's last source
       beat, ignored when the first output write comes before the abort
       handshake, and either in between
     - Abort at the ports
   * - abort and an AXI error of one job
     - AXI_ERROR for every opcode when a source beat or output write response
       of the job has an error response, before or after the abort
     - Abort at the ports
   * - abort and a re-read response
     - a response accepted after the abort response is stale, and one taken
       before the abort reaches the job is released with its buffers
     - Abort at the ports
   * - abort and a re-read error or timeout
     - ABORTED when the abort response comes fewer than RR_TIMEOUT cycles after
       each unanswered request's acceptance, RR_TIMEOUT when the abort
       handshake comes RR_TIMEOUT + 8 or more cycles after one, and either in
       between. ABORTED when an error answer is accepted after the abort
       response, and either status when it is accepted before
     - Abort at the ports
   * - re-read response and its timeout
     - taken below RR_TIMEOUT cycles, timed out from RR_TIMEOUT + 8, either in
       between, never both
     - Timeout
   * - re-read error and timeout of one job in one cycle
     - the record has RR_ERROR
     - Running a ladder
   * - ladder end and a request offered on ``rr_req_*``
     - the request stays offered, counts as outstanding and its answer is stale
     - Re-read port
   * - good answer to one read and a timeout of another read of one job in one
       cycle
     - the answer is taken and its buffer held, and the timeout applies in a
       later cycle
     - Timeout
   * - RR_TIMEOUT write and a re-read request
     - a request accepted in the effect cycle or before uses the old value, a
       later one the new value
     - Timeout
   * - RECOVER job and 32 held entries
     - the job waits without a timeout until an entry is free
     - Re-read port
   * - re-read requests of two jobs
     - either order
     - Re-read port
   * - re-read responses in another order than their requests
     - each is matched by its id, and the order is free
     - Re-read port
   * - release and ``rr_rel_ready`` low
     - releases queue, then responses wait, and none is lost
     - Buffer release
   * - two buffer releases, or a release and a record
     - either order
     - Buffer release
   * - two units finishing together
     - records in either order, each exactly once
     - Completion record
   * - completion ring full
     - the writer waits, and no record is dropped
     - Completion ring
   * - record and its job's data
     - the record is written after the data write responses
     - Completion record
   * - AXI error response and a job's output
     - nothing is written after a read error, and every output burst is issued
       after a write error
     - Data after an AXI error
   * - completion write error and later records
     - the held records are written again at the same entries by the retry,
       and later records wait
     - Errors
   * - CQ_ERROR write while the writer is not stalled
     - changes nothing, and a completion write error seen in the effect cycle
       or before is retried by the write. One answered after the write
       response leaves the writer stalled
     - Errors
   * - CQ_HEAD write past CQ_TAIL
     - used as written, the writer fills only entries that were free before the
       write, and P counts from the new value
     - Completion ring
   * - CQ_HEAD write and a record landing
     - CPL follows CQ_TAIL minus CQ_HEAD, so no record goes unannounced
     - Interrupt
   * - COAL_COUNT or COAL_TIME write and unacknowledged records
     - the condition uses the new value, and the timer keeps counting
     - Interrupt
   * - a job's data write and another job's read of the same bytes
     - either order for each byte, so the read can see any mix of old and new
       bytes
     - Descriptor
   * - STAT_CLEAR and a counter update
     - the update is counted after the clear
     - Statistics
   * - counter read and a counter update
     - an update in the cycle after the address handshake is not seen
     - Statistics
   * - reset and traffic
     - every job is discarded without a record, and no port accepts a transfer
       at the first three rising edges of ``clk`` at which ``rst_n`` is high
     - Reset
   * - reset and a register access in progress
     - the access gets no response
     - Reset
