Interface specification
=======================

Wakefield-FEC is seen by software through an AXI4-Lite register port and
through data structures in system memory: four descriptor rings, four
completion rings, the data buffers that descriptors point to, and the HARQ
soft-buffer records. This page defines all of them, fully enough to write
firmware and tests without the RTL. The coding rules (block sizes, CRC,
interleaver, rate matching, fixed point) are in the code definition.

Ports
-----

The block has one clock and one synchronous reset.

.. list-table::
   :header-rows: 1
   :widths: 18 10 24 48

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - the only clock, 400 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_axil_*``
     - slave
     - 16-bit address, 32-bit data
     - AXI4-Lite register port (AW, W, B, AR, R channels with ``awprot``
       and ``arprot``)
   * - ``m_axi_*``
     - master
     - 48-bit address, 256-bit data, 4-bit ID
     - AXI4 memory port (AW, W, B, AR, R with ID, LEN, SIZE, BURST, LOCK,
       CACHE, PROT)
   * - ``irq``
     - out
     - 4
     - one level interrupt per queue

While ``rst_n`` is low, and in the cycle in which it is sampled low, the block
asserts no ``valid`` or ``ready`` output, so no transfer takes place on either
port. The first cycle after ``rst_n`` is sampled high can already carry a
transfer on both ports. Reset returns every register to its reset value and
drops every job. Because the block may have AXI transactions in flight when
reset is asserted, the memory system must be reset with the block, as AXI
requires. The same holds for the AXI4-Lite master, because a register access
in progress at reset gets no response.

The master issues INCR bursts of one to four beats of 32 bytes
(``m_axi_arsize`` = ``m_axi_awsize`` = 5), never crossing a 128-byte
boundary, with ``awlock`` = ``arlock`` = 0, ``awcache`` = ``arcache`` = 0011
and ``awprot`` = ``arprot`` = 000. Write strobes mark the bytes written in
the first and last beat of an unaligned transfer. Up to 16 read and 8 write
bursts are outstanding, of which one write burst is kept for completion
records and one read burst for descriptor fetches (AXI IDs and held
responses). The block accepts R and B responses in any order across IDs and
in order within an ID, and always keeps ``m_axi_rready`` and ``m_axi_bready``
high after reset.

Register access
---------------

Registers are 32 bits at 4-byte aligned addresses. The write address and
write data may arrive in either order, and the write takes effect when both
have arrived. Writes take effect one at a time in the order in which they
arrive, so of two writes to one register the later one stands. Byte strobes
are honoured, also for W1C and W1S bits, and a write whose strobes leave out
a bit does not change that bit. A read and a write may be in progress at once.
A read that is issued after the write's B response returns the value from
after the write, and when both reach the same register in the same cycle, the
read returns the value from before the write. Every access gets a
response: OKAY for a mapped register, and SLVERR with read data 0 for an
address that maps to nothing. Writes to read-only registers and read-only
bits are ignored with an OKAY response. Reserved bits read as 0.

Access types in the tables: RO read-only, RW read-write, W1C write 1 to
clear, WO write-only (reads as 0), W1S write 1 to start.

Global registers
~~~~~~~~~~~~~~~~

=======  =============  ======  ==========  ==================================================
offset   name           access  reset       fields
=======  =============  ======  ==========  ==================================================
0x000    ID             RO      0x57464543  block identifier ("WFEC")
0x004    CAPS           RO      see text    [7:0] number of decoders, [11:8] number of
                                            queues (4), [12] LOG_MAP: decode jobs take
                                            the log-MAP option, [13] SOFT_OUT: decode
                                            jobs take the soft-output export, [15:14]
                                            zero, [23:16] K_MAX/64 (128), [27:24] minor
                                            version (3), [31:28] major version (1)
0x008    CTRL           RW      0           [0] ENABLE: descriptors are fetched only while set
0x00C    STATUS         RO      0x1         [0] IDLE: no job and no unwritten record
                                            anywhere in the block, [1] TBL_BUSY: a table
                                            commit is being validated
0x010    WDOG_LIMIT     RW      2000        [15:0] watchdog window in cycles, 0 disables
0x014    SB_BASE_LO     RW      0           [31:0] soft-buffer base address, bits 4:0 ignored
                                            (read back as written)
0x018    SB_BASE_HI     RW      0           [15:0] soft-buffer base address bits 47:32
0x01C    SB_STRIDE      RW      0           [31:0] bytes between HARQ records, bits 4:0
                                            ignored (read back as written)
0x020    TBL_INDEX      RW      0           [6:0] table entry for staging and read-back,
                                            [7] BANK: 0 binary, 1 double-binary
0x024    TBL_P          RW      0           [12:0] staged P
0x028    TBL_Q01        RW      0           [12:0] staged Q[0], [28:16] staged Q[1]
0x02C    TBL_Q23        RW      0           [12:0] staged Q[2], [28:16] staged Q[3]
0x030    TBL_COMMIT     W1S/RO  0           write [0]=1: commit the staged entry to entry
                                            TBL_INDEX. Read: [0] BUSY, [1] OK and [2] CF of
                                            the last commit
0x034    TBL_RD_P       RO      \-          entry TBL_INDEX: [12:0] P, [16] OK (bijection),
                                            [17] CF (contention-free)
0x038    TBL_RD_Q01     RO      \-          entry TBL_INDEX: [12:0] Q[0], [28:16] Q[1]
0x03C    TBL_RD_Q23     RO      \-          entry TBL_INDEX: [12:0] Q[2], [28:16] Q[3]
0x040    WR_DRAIN       RO      0           [3:0] write bursts of stopped jobs still waiting
                                            for their B response
=======  =============  ======  ==========  ==================================================

The version field names release 1.3, so CAPS reads 0x13803408 in the full
build and 0x13803402 in the two-decoder build. Up to release 1.1 the queue
count took [15:8], whose upper four bits were zero. From release 1.2 software
reads the count from [11:8] and LOG_MAP from [12], and from release 1.3
SOFT_OUT from [13]. IDLE does not wait for WR_DRAIN.

The interleaver table resets to the default table. A commit copies the staged
P and Q into the validator, which sets BUSY for up to 40 cycles while it
checks the bijection and contention-free conditions of the code definition
for K = 64 x (TBL_INDEX + 1), and then writes the entry with its OK and CF
bits. TBL_INDEX.BANK selects the bank that a commit writes and that the
read-back registers show. An entry of the double-binary bank is checked for
N = K/2 couples, and its CF bit equals its OK bit (code definition,
Double-binary tail-biting code). Both banks reset to their default tables. In
the double-binary bank, entries 0 to 2 reset to zero (not a bijection) like
those of the binary bank, and the entries of the K that are multiples of 448
reset to valid bijections, although no job uses them. A
commit to one bank while jobs of either bank are queued or running changes no
accepted job, as below. A commit written while BUSY is ignored. The staging registers can be
rewritten at once, because the validator has its own copy. A job copies its
entry when it is validated, so a later commit never changes a job that was
already accepted, and a job validated in the cycle in which a commit writes
the table uses the old entry. An entry with OK clear makes every job of that K
end with TABLE_INVALID. Entries 0 to 2 are never used by a job.

CTRL.ENABLE and WDOG_LIMIT reach the queues and the watchdogs one cycle after
the write. A new WDOG_LIMIT applies to the windows that are counting, and a
window that has already counted past a lowered limit expires as soon as the
new value reaches it. Firmware must write SB_BASE and SB_STRIDE only while
STATUS.IDLE is set. A job reads SB_STRIDE when it is validated and SB_BASE and
SB_STRIDE again when its record read or write-back starts, so a change with
jobs in flight can send a record to another address.

Queue registers
~~~~~~~~~~~~~~~

Queue q (0 to 3) has a page at 0x100 x (q + 1).

=======  =============  ======  ======  =====================================================
offset   name           access  reset   fields
=======  =============  ======  ======  =====================================================
0x00     DQ_BASE_LO     RW      0       [31:0] descriptor ring base, bits 5:0 ignored
                                        (read back as written)
0x04     DQ_BASE_HI     RW      0       [15:0] descriptor ring base bits 47:32
0x08     DQ_SIZE        RW      0       [12:0] ring entries, 2 to 4096
0x0C     DQ_HEAD        RO      0       [11:0] next entry the block fetches
0x10     DQ_TAIL        RW      0       [11:0] entry after the last one firmware posted
0x14     CQ_BASE_LO     RW      0       [31:0] completion ring base, bits 4:0 ignored
                                        (read back as written)
0x18     CQ_BASE_HI     RW      0       [15:0] completion ring base bits 47:32
0x1C     CQ_SIZE        RW      0       [12:0] ring entries, 2 to 4096
0x20     CQ_PROD        RO      0       [11:0] entry the block writes next
0x24     CQ_CONS        RW      0       [11:0] entry firmware reads next
0x28     PRIO           RW      0x100   [0] STRICT, [15:8] WEIGHT (0 counts as 1)
0x2C     COAL_COUNT     RW      1       [15:0] completions per interrupt (0 counts as 1)
0x30     COAL_TIMER     RW      0       [23:0] cycles from the first pending completion to
                                        the interrupt, 0 disables the timer
0x34     CTRL           RW/W1S  0       [0] ENABLE (RW), [1] RESET (W1S, reads 1 while the
                                        queue reset runs)
0x38     STATUS         RO/W1C  0       [0] ACTIVE: enabled and not in reset or error,
                                        [1] ERROR, [2] RESET_DONE (W1C), [3] RESET_BUSY,
                                        [15:8] jobs of this queue in flight or
                                        with an unwritten record
0x3C     INT_CAUSE      W1C     0       [0] COUNT, [1] TIMER, [2] ERROR, [3] RESET_DONE
0x40     INT_MASK       RW      0xF     [3:0] a set bit masks the same bit of INT_CAUSE
=======  =============  ======  ======  =====================================================

``irq[q]`` is high while INT_CAUSE & ~INT_MASK of queue q is not zero.

DQ_BASE, DQ_SIZE, CQ_BASE and CQ_SIZE can be written only while the queue is
not enabled, and writes to them while it is enabled are ignored. A size
outside 2 to 4096 makes the queue stay inactive when enabled. A write of
DQ_TAIL or CQ_CONS with a value not below the ring size is ignored. Bits 31:12
are ignored, and bits 11:0 are compared with DQ_SIZE or CQ_SIZE as written,
even outside 2 to 4096.

ACTIVE is set while ENABLE is set, both sizes are valid and the queue is
neither in reset nor in ERROR. The ring registers take effect at once for
every later fetch and record write, also for jobs already in flight, so
firmware moves or resizes a ring only after a queue reset, or while the queue
is disabled and STATUS[15:8] reads 0.

PRIO, COAL_COUNT and COAL_TIMER may be written at any time. A new WEIGHT
applies from the next fetch. A COAL_COUNT at or below the running count fires
at the next record. A COAL_TIMER at or below the running timer fires in the
next cycle, and a COAL_TIMER of 0 stops a running timer.

Rings
-----

The descriptor ring of queue q holds DQ_SIZE descriptors of 64 bytes at
DQ_BASE. Firmware writes descriptors at DQ_TAIL and onward, then writes the
new DQ_TAIL (modulo DQ_SIZE). The ring is empty when DQ_HEAD equals DQ_TAIL,
so at most DQ_SIZE - 1 descriptors are posted at once. The block reads each
descriptor exactly once and advances DQ_HEAD once the descriptor's bytes have
arrived (or its read has failed). Firmware must not change a descriptor
between posting it and seeing DQ_HEAD pass it. Firmware only moves DQ_TAIL
forward, because a DQ_TAIL moved back behind the block's fetch position makes
the block fetch the stale entries all around the ring up to it. Clearing
ENABLE (of the queue or of the block) stops every fetch that has not started.
A descriptor whose read had already started at the write is still read, and so
is one that the arbiter picked before the write reached it (in the cycle of
the write, and for the block's ENABLE also in the cycle after). DQ_HEAD passes
it when its bytes are in.

The completion ring holds CQ_SIZE records of 32 bytes at CQ_BASE. The block
writes the record of every descriptor at CQ_PROD, in descriptor order within
the queue, and advances CQ_PROD (modulo CQ_SIZE) after the record's own B
response. It writes only while (CQ_PROD + 1) mod CQ_SIZE differs from
CQ_CONS, so a full ring stalls that queue alone. Firmware reads records up to
CQ_PROD and then writes CQ_CONS, never past CQ_PROD, because the block takes
every entry from CQ_PROD up to CQ_CONS as free.

Every descriptor yields exactly one completion record, unless its queue is
reset first. Records of one queue appear in descriptor order. Queues are
independent, so records of different queues are ordered freely.

A queue is eligible for the next fetch when the block and the queue are
enabled, the queue is not in reset or error, DQ_HEAD differs from DQ_TAIL, and
the queue has fewer than four jobs in flight and fewer than DQ_SIZE, so that
the ring entries of its jobs in flight are all different. Among eligible
queues the arbiter takes STRICT queues first, lowest index first, and shares
the rest by weighted round robin. After reset queue 0 holds the turn. The turn
passes to the next eligible queue when its holder has had WEIGHT fetches or is
not eligible at a pick, and the queue that takes it, the same queue when it is
the only eligible one, counts from one. Strict fetches leave the turn and its
count alone, and a new WEIGHT is compared with the running count. The block
reads one descriptor at a time, so a descriptor read that waits for its
response holds the fetches of every queue until its data arrive, it fails or
its watchdog expires.

Descriptor
----------

A descriptor is 64 bytes, read as sixteen little-endian 32-bit words.

=====  =======  ===========  ===================================================
word   bits     field        meaning
=====  =======  ===========  ===================================================
0      7:0      OPCODE       1 decode, 2 encode
0      8        COMBINE      decode: combine with the stored HARQ record
0      9        HARQ         decode: write the record back if the decode fails
0      10       NDI          new-data flag of the packet, kept in the record
0      11       EARLY_TERM   decode: early termination on
0      12       CODE         0 binary code, 1 double-binary tail-biting code
0      13       LOG_MAP      decode: 0 max-log-MAP, 1 log-MAP correction
0      14       EXPORT       decode: write the soft output to SOFT_ADDR
0      20:16    MAX_ITER     decode: iteration limit, 1 to 16
0      27:24    RV           redundancy version, 0 to 3
1      13:0     K            block size in bits, 256 to 8192, multiple of 64
1      31:16    TAG          returned in the completion
2      14:0     E            burst length in positions, ceil(6K/5) to Ncb
3      7:0      PID          HARQ process, 0 to 255
3      31:16    SEQ          packet sequence number, kept in the record
4      31:0     IN_ADDR      input buffer, bits 31:0 (any byte alignment)
5      15:0     IN_ADDR      bits 47:32
6      31:0     OUT_ADDR     output buffer, bits 31:0 (any byte alignment)
7      15:0     OUT_ADDR     bits 47:32
8      31:0     SOFT_ADDR    decode with EXPORT: soft output, bits 31:0 (any byte
                             alignment)
9      15:0     SOFT_ADDR    bits 47:32
=====  =======  ===========  ===================================================

All other bits, including words 10 to 15, are reserved and must be zero.
Words 8 and 9 are SOFT_ADDR only in a decode job with EXPORT set, and are
reserved otherwise, so a descriptor written for release 1.2 is checked exactly
as before. An encode job ignores NDI, EARLY_TERM, MAX_ITER, PID and SEQ, which
may hold any value, while its COMBINE and HARQ must be clear (field code 6),
and so must its LOG_MAP (field code 10) and its EXPORT (field code 11). A
decode job reads E signed LLR bytes from IN_ADDR and writes (K-24)/8 payload
bytes to OUT_ADDR, and with EXPORT set also E signed bytes to SOFT_ADDR
(Soft-output export). An encode job reads (K-24)/8 payload bytes from IN_ADDR
and writes ceil(E/8) bytes of rate-matched bits to OUT_ADDR.

Validation checks the fields in the order of the field codes below and reports
the first one that fails. A job that fails validation moves no data. Only a
descriptor that passes every check has its table entry looked up, so
DESC_INVALID takes precedence over TABLE_INVALID.

====  ===========  ===================================================================
code  field        fails when
====  ===========  ===================================================================
1     OPCODE       not 1 or 2
2     K            below 256, above 8192 or not a multiple of 64
3     E            below ceil(6K/5) or above Ncb (3K+12 binary, 3K double-binary)
4     RV           above 3
5     MAX_ITER     decode job with 0 or above 16
6     HARQ         COMBINE or HARQ set on an encode job, or set on a decode job while
                   SB_STRIDE is below 32768
7     RESERVED     a reserved bit is set
8     ADDRESS      an input or output buffer runs past 2^48 - 1, or the soft output
                   of a decode job with EXPORT (SOFT_ADDR + E - 1) does
9     CIRCULATION  double-binary job whose K is a multiple of 448, which has no
                   circulation state
10    LOG_MAP      LOG_MAP set on an encode job
11    EXPORT       EXPORT set on an encode job
====  ===========  ===================================================================

LOG_MAP selects the max operation of one decode job's decoders (code
definition, Log-MAP mode), for either code. It changes no format, no clock
count and no rule of this page. A log-MAP job differs from a max-log job only
in its payload bytes, HALF_ITERS, CRC_REM and CRC_PASS, and so in whether a
HARQ record is written back, never in what the block does with them. Jobs
of both modes may be queued and decoded back to back on the same decoders in
any order. The correction table of log-MAP mode assumes burst LLRs
at 4 units per nat (LLR byte = round(4 ln P(0)/P(1)) before the saturation to
[-31, 31] on entry). At another scale the table no longer matches the true
correction (at 2 units per nat it overshoots it at every gap, so log-MAP then
decodes worse than max-log), and bursts at another scale should be decoded in
max-log mode.

The CODE bit applies to encode and decode jobs alike. A double-binary job
takes its table entry from the double-binary bank, and its circular buffer,
HARQ record and encoded output use Ncb = 3K (code definition, Double-binary
tail-biting code). Everything else in this page holds for both codes.

Completion record
-----------------

A completion record is 32 bytes, eight little-endian words. Words 3 to 7 are
zero.

=====  =======  ==========  ==========================================================
word   bits     field       meaning
=====  =======  ==========  ==========================================================
0      7:0      STATUS      job status, table below
0      15:8     FLAGS       [0] SB_DISCARDED, [1] IL_CONFLICT, [2] CRC_PASS,
                            [3] WRITES_PENDING
0      23:16    DETAIL      field code of DESC_INVALID, or the phase of a DMA error or
                            TIMEOUT
0      31:24    HALF_ITERS  half-iterations that the reported decisions count
1      15:0     TAG         the descriptor's TAG
1      27:16    INDEX       the descriptor's ring entry
2      23:0     CRC_REM     CRC-24 remainder of the delivered block, 0 when it passes
=====  =======  ==========  ==========================================================

====  ==================  ==========================================================
code  status              meaning
====  ==================  ==========================================================
0     OK                  decoded and the CRC passes, or encoded
1     CRC_FAIL            decoded and the CRC fails, payload written all the same
2     DESC_INVALID        a field failed validation, DETAIL has its code
3     TABLE_INVALID       the table entry for K is not a bijection
4     DMA_READ_ERROR      SLVERR or DECERR on a read, DETAIL has the phase
5     DMA_WRITE_ERROR     SLVERR or DECERR on a data write, DETAIL has the phase
6     TIMEOUT             the watchdog expired, DETAIL has the phase
====  ==================  ==========================================================

=====  ==================  =====  ==================
phase  name                phase  name
=====  ==================  =====  ==================
1      descriptor read     6      record write
2      record read         7      encoded output
3      LLR read            8      decode
4      payload read        9      encode
5      decoded output      10     soft output
=====  ==================  =====  ==================

A descriptor whose read fails or times out ends with DMA_READ_ERROR or
TIMEOUT, phase 1, and TAG 0, since its TAG was never read. Every other record
carries the descriptor's TAG. DETAIL is zero for OK, CRC_FAIL and
TABLE_INVALID. HALF_ITERS and CRC_REM are zero for jobs that did not decode.
For a DMA error or a timeout in the decoded-output, record-write or
soft-output phase, or in the LLR read of an export's read-out, the record
still carries the decode's HALF_ITERS, CRC_REM, CRC_PASS and IL_CONFLICT. Apart from WRITES_PENDING, FLAGS are zero for encode jobs and for
decode jobs that ended before their decode started. SB_DISCARDED is reported
only by a job whose load completed, and WRITES_PENDING only with TIMEOUT.

Decode results
--------------

The payload bytes, HALF_ITERS, CRC_REM, CRC_PASS and IL_CONFLICT of a decode
job are those of the code definition's fixed-point decoder for the job's K,
table entry, burst LLRs, MAX_ITER and EARLY_TERM. IL_CONFLICT is set when the
entry is not contention-free. SB_DISCARDED is set when COMBINE was requested
and the stored record was refused, in which case the job decodes from the
burst alone.

HARQ records
------------

The record of process p lives at SB_BASE + p x SB_STRIDE, computed modulo
2^48 and not checked, so firmware must place all 256 records below 2^48. It
holds a 32-byte header followed by Ncb LLR bytes (3K+12, or 3K for the
double-binary code) in circular-buffer
order.

=======  =====  ========  =========================================================
offset   bytes  field     meaning
=======  =====  ========  =========================================================
0        4      MAGIC     0x31425357 (bytes "WSB1")
4        1      PID       process
5        1      FLAGS     [0] NDI, [1] CODE (1 for a double-binary record)
6        2      K         block size
8        2      SEQ       packet sequence number
10       18     \-        zero
28       4      CRC32     CRC-32 over bytes 0 to 27 and then the Ncb LLR bytes
=======  =====  ========  =========================================================

Multi-byte fields are little-endian. CRC-32 is the common reflected CRC with
polynomial 0x04C11DB7, initial value and final XOR 0xFFFFFFFF. The block
writes the zero bytes and the upper FLAGS bits as zero, and on reading checks
them only through the CRC-32.

A decode job with COMBINE set reads the header first. When MAGIC, PID, K, NDI,
CODE or SEQ differ from the job's, the record is refused at once. Otherwise the
LLRs are combined and the CRC-32 is checked at the end of the walk, and a
mismatch makes the job walk again with the burst alone. A refused record gives
SB_DISCARDED. An error response on the record read is no refusal. It ends the
job with DMA_READ_ERROR, phase 2. When the LLR read of the same job fails as
well, DETAIL is 2 or 3, and which one is free, because the two streams return
through their own queues. When a decode with HARQ set
fails its CRC, the combined LLRs are written back, payload first and header
last, so a write-back that is cut short leaves a header whose CRC no longer
matches once any payload burst has landed. When not one payload burst landed
(an error on the first burst), the record in memory is still the earlier,
intact one, and the next job combines with it and simply lacks the failed
job's burst. A successful decode never writes its record. Two jobs of one
process that use its record never overlap. A decode job with COMBINE or HARQ
set waits before taking an input buffer until every older job (in fetch order,
of any queue) of the same PID with COMBINE or HARQ set has finished, including
its write-back. A job that writes no record back has finished for this rule
once its decode has ended, and a job that exports and writes back once the
record part of its read-out is over (Soft-output export). A job with neither flag reads and writes no record, so it
neither waits nor holds others back. A job that was stopped holds this
interlock until every record write it issued has its response. Firmware must
not write a record while a job of its process is queued.

Because SEQ is part of the check, a record left by an older packet of the
same process is refused even when PID, K and NDI happen to match.

The write-back of a failed decode runs beside the writes of its decoded
output. The completion waits for both. The write-back reads the combined LLRs
out of the job's input buffer before that buffer takes another load, so the
next job that loads into it may start its reads while the record writes are
still on AXI. That job is never one of the same process with COMBINE or HARQ
set, because the interlock holds it until the record writes have their
responses. When a record write fails, the write-back stops at that first
error response and issues no further record burst, and the job ends with
DMA_WRITE_ERROR, phase 6, once its decoded output is complete and the record
bursts already issued have their responses, unless the decoded output fails
as well, in which case DETAIL is 5 whichever failed first. When the decoded
output fails, the write-back is stopped and the job ends with
DMA_WRITE_ERROR, phase 5, once its record writes have their responses. A job
that also exports follows the same rules for its soft output (Soft-output
export).

Soft-output export
------------------

A decode job with EXPORT set hands the demapper its soft knowledge of every
position of its burst, so that a receiver with a higher-order constellation
can iterate between its demapper and the decoder. After the decode, the job
writes E signed bytes to SOFT_ADDR in burst order. Byte j belongs to the
burst's LLR byte j, which lies at circular-buffer position
p = (k0 + j) mod Ncb (code definition, Rate matching), and it holds the
extrinsic LLR of that coded bit: its a-posteriori LLR less the burst's own
LLR at that position, saturated to [-31, 31]. The byte is in the units of the
burst's LLRs, so the demapper can take it back as its a-priori input without
rescaling. EXPORT works for both codes and in both decoder modes, and the
soft output is written whatever the CRC result, also when the job writes its
HARQ record back.

Exactly, with B[j] the burst byte j after the saturation on entry, C[p] the
LLR that the decoder read at p (the combined LLR when the job combines,
otherwise B[j]) and X[p] the code extrinsic of position p from the code
definition (Soft-output export), byte j is

    S[j] = sat31(X[p] + C[p] - B[j])

and S[j] = 0 at the twelve tail positions of the binary code
(p >= 3K). X[p] is itself saturated to [-31, 31]: it is the a-posteriori LLR
less C[p], taken from decoder 1's last half-iteration for systematic and
parity-1 positions and from decoder 2's last half-iteration for parity-2
positions. Without combining, C[p] = B[j] and S[j] = X[p].

The definition against the burst's own LLR matters when the job combines. A
position with a stored LLR of 12 and a burst LLR of 4 decodes from C = 16.
With X = 6 its a-posteriori LLR is 22, and the byte is sat31(6 + 16 - 4) =
18, the information that the other transmissions and the code give about the
bit, not 6. With a stored LLR of 25 and a burst LLR of 20 the combined LLR
saturates at 31, so software could not add the stored value back exactly.
With X = 9 the byte is sat31(9 + 31 - 20) = 20. A job whose record is refused
(SB_DISCARDED), or whose walk is repeated after a CRC-32 mismatch, decodes
from the burst alone, so there C = B and S = X.

The early stop does not mix half-iterations. Every half-iteration runs to its
end, including the natural half-iteration h+1 after which a stop on decoder 2
at h is taken, so after such a stop systematic and parity-1 bytes come from
h+1 and parity-2 bytes from h. After a stop on decoder 1 at h they come from
h and h-1, and at the limit from the last two half-iterations.

The soft output is written by a read-out of the job's input buffer after its
output pass, which walks the circular buffer from position 0 once, as a
write-back does (HARQ records), and serves a write-back of the same job in
the same walk. The walk writes the burst in two pieces, in this order: the
wrapped piece (bytes Ncb - k0 to E - 1, positions 0 to k0 + E - Ncb - 1) when
the burst wraps, and then the unwrapped piece (bytes 0 to Ncb - k0 - 1, or 0
to E - 1 when the burst does not wrap). Within a piece the bursts go out in
address order. For example, a binary job with K=256 (Ncb=780), rv=3 (k0=585)
and E=308 first writes bytes 195 to 307 at SOFT_ADDR + 195 from positions 0
to 112, and then bytes 0 to 194 at SOFT_ADDR from positions 585 to 779, of
which bytes 183 to 194 are the tail positions 768 to 779 and are 0. A job
that combines and exports reads its burst again during the read-out, through
the LLR read client and in the same two pieces as its load, because the
buffer holds only C. It does so whenever COMBINE is set, also after a refused
record, where the bytes come out the same.

The completion record of an export job is written only after every B
response of its decoded output and of its soft output, and changes in
nothing else. A job without EXPORT writes and reads exactly what it did
before. The HARQ interlock does not wait for a soft output, so a job that writes
its record back releases the interlock when the record writes have their
responses, as before. The job's input buffer takes the next load once the
read-out has ended.

Errors and stops in the read-out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every write client, the soft output and the record write-back among them,
reports an error to its job at the first error response of its request. No
address of a further burst of that request is sent after the cycle that
follows the error response's handshake, and the request ends once every burst
already issued has its response. The read-out stops at the first error of
either write client or of the burst's read. After an error response on a
record payload or soft-output burst, the other writer sends no burst address
after the fourth cycle that follows the error response's handshake, apart from
a record payload that the record writer had already taken whole, which
finishes and takes its header (below). An error response on the record header
comes after the walk has ended, and the soft output still writes the bytes it
holds. The read-out takes the beats of its burst read in order, up to 64 bytes
ahead of its walk, and sees an error response when it takes the failed beat.
It takes a beat only while no more than 32 bytes before it wait for the walk,
and the DMA holds up to 32 more for realignment, which are lost at the error.
Both writers send no burst address after the second cycle that follows the one
in which the read-out takes the failed beat. Until then the read-out writes
the soft output and the record of positions that its walk has passed, except
for the bytes still queued in it when it stops. These positions lie before the
failed beat and can include positions outside the burst, which the walk passes
at eight positions per clock (two in the two-decoder build), however early the
error response came. A job that exports, writes back, or both, ends within a
few hundred cycles of a write error, or of the cycle in which the read-out
takes a failed read beat. An error on the decoded output is reported once the
decoded output's request has ended. That is at the response of its last burst,
or at the last byte of the output when the decoder hands it over later,
because the request takes and drops the rest of the output after an error. The
scheduler then stops the read-out, and its writers send no burst address after
the ninth cycle that follows that response (the eighth that follows a last
byte), a record payload taken whole again excepted.

=========================================  =====================================
fault in the read-out                      job ends with
=========================================  =====================================
error response on a record write           DMA_WRITE_ERROR, phase 6
error response on a soft-output write      DMA_WRITE_ERROR, phase 10
error response on the burst read           DMA_READ_ERROR, phase 3
error on the decoded output                DMA_WRITE_ERROR, phase 5
watchdog expiry                            TIMEOUT, phase of the wait (below)
=========================================  =====================================

When several of these meet in one job, the first row of the table that
applies gives the status, except that an error on the decoded output always
gives phase 5 (HARQ records). A job stopped by an error waits for the
responses of its writes under its watchdog, so when they stay out for
WDOG_LIMIT cycles it ends with TIMEOUT in the phase of that wait instead, and
its record no longer waits for them. Each of them stops the soft output and the
write-back together, and the record of an error is written once every write
of the job has its response. A write-back whose record payload has been
issued whole when the read-out stops still writes its header, so the stored
record stays intact. A TIMEOUT reports phase 6 when the job waited on
a record write in the last counted cycle, otherwise phase 10 when it waited
on a soft-output write, otherwise phase 3. A TIMEOUT in phase 10 carries
WRITES_PENDING, and so does a TIMEOUT in phase 3 or 6 once the job's
read-out has begun, whether or not a soft-output burst is out yet.

A watchdog expiry, a queue reset and a global reset stop the read-out like
any other phase. No further soft-output or record burst starts once the stop
has taken hold (for a queue reset, Queue reset gives the cycle), the
soft-output bursts already on AXI are completed or drained and counted in
WR_DRAIN, and a record torn by the stop is refused by the next job of the
process. Firmware must not reuse the soft-output buffer of a stopped job
until WR_DRAIN reads 0.

Errors, watchdog and fault timing
---------------------------------

A job that stops on an error writes no more data, releases its input buffer,
its completion slot and its HARQ interlock, and its DMA transfers already on
AXI are completed or drained. Other jobs are not affected.

The watchdog of a job counts only while the job waits on its own AXI responses
(a transfer of its own outstanding and no beat of it arriving) or on a
handshake with a unit. It restarts at every beat. It does not count while the
job waits for a decoder, an input buffer, the HARQ interlock, an encoder
engine that serves the other encode job, or its turn in the completion order,
because the job holding that resource has its own watchdog. For the same
reason it does not count while the job's request waits for a DMA client that
is busy with the request of another job that is still live (AXI IDs and held
responses). When it has counted WDOG_LIMIT cycles in a row the job ends with
TIMEOUT. The decode and
encode phases wait on nothing outside the decoder and the encoder, so they
have no watchdog window, and phases 8 and 9 never appear in a record.

A TIMEOUT record does not wait for the job's outstanding write responses. A
TIMEOUT in the decoded-output or encoded-output phase carries WRITES_PENDING,
and so does a TIMEOUT in the record-write phase that cuts the decoded output
short, and so does a TIMEOUT of the read-out as the soft-output export
gives it. Firmware must then not reuse any buffer of that job until WR_DRAIN
reads 0. Records of other errors are written only after every write of the
job has its response.

Every job-stopping fault (an error response, a rejected descriptor, the last
cycle of a watchdog window) ends its job within 4,000 cycles, counted from the
fault at the ports to the cycle in which CQ_PROD moves past its record, when
no older job of its queue is pending. When older jobs are pending, the record
is complete in its slot within 4,000 cycles and is written as soon as they
are. The encoder returns a failed encode job as soon as its own transfers are
over, while an older encode job of any queue is still being encoded or
written. A fault that the job survives (a refused record, a serialized table
entry) adds at most 4,000 cycles to the job.

These cycle figures hold for the full build of eight decoders. The reduced
build of two decoders, which exists for layout, walks a circular buffer at two
positions per clock instead of eight, so its loads, repeated walks and
write-back read-outs take four times as long and can exceed them. A fault on a
soft-output or record write stops the read-out at its first error response, so
it ends its job within 4,000 cycles in both builds. An error on the burst read
of an export's read-out takes effect only when the read-out takes the failed
beat, no more than 64 bytes ahead of its walk, so in the two-decoder build it
can end its job later.

An error response to a completion write puts the queue in ERROR, and so does
a completion write whose response is held (below). The queue
then stops fetching, raises INT_CAUSE.ERROR, writes no further records and
keeps its jobs' results until it is reset. Other queues run on.

AXI IDs and held responses
--------------------------

The DMA has four read clients and five write clients, and each client owns
two AXI IDs, 2c and 2c + 1, of which it uses one at a time. Read and write
IDs are separate, so the soft-output client's IDs 8 and 9 fit the 4-bit ID.

======  ===================  =====  ======================  =====
client  read                 phase  write                   phase
======  ===================  =====  ======================  =====
0       descriptor fetch     1      completion records      \-
1       record read          2      decoded output          5
2       LLR read             3      record write-back       6
3       payload read         4      encoded output          7
4       \-                   \-     soft output             10
======  ===================  =====  ======================  =====

The LLR read client serves both the load of a job and the burst read of an
export's read-out.

A client serves one request at a time, so the requests of two jobs never
share an ID at once, and the responses of one ID always belong to one
request. A request that is aborted (watchdog expiry, queue reset), and a
read stopped by an error response while bursts of it are still outstanding,
retire their ID. A write that gets an error response issues no further
burst of its request, waits for the responses of the bursts already issued,
and retires nothing.
Late responses on a retired ID are dropped, and the client's next request
goes out on its other ID. A retired ID is used again once its last
outstanding burst has its response. While both IDs of a client are retired,
the client takes no request.

Memory may hold a response for a long time, and because responses of one ID
come back in order, a held response also holds every later response on its
ID. The block confines such a response to the job it belongs to:

- One of the 8 outstanding write bursts is kept for completion records and
  one of the 16 outstanding read bursts for descriptor fetches. The other
  write clients together never have more than 7 bursts outstanding, and the
  other read clients together never more than 15, so bursts that retired
  IDs still hold never stop a completion record or a descriptor fetch.
- A job whose request waits for a client that is busy with the request of
  another live job does not count that wait in its watchdog, because the
  other job has its own. When that job has ended, normally or by its
  watchdog, the waiting request starts on the free ID and the window counts
  as usual from then on.
- A request that finds both IDs of its client retired does count the wait.
  So a second held response on one client ends the next job that needs the
  client with TIMEOUT, in the phase of that client, WDOG_LIMIT cycles after
  the second held job ended, instead of holding it for as long as memory
  holds the responses. Once a retired ID has its responses, the client takes
  requests again.

Each client has one user in the block, which serves one job at a time, so a
job that needs a busy client waits in that unit (the output drain, the
loader, the write-back, an encoder engine or the descriptor fetch), and that
wait is one for an engine. The waiting job's window starts from zero in the
first cycle in which its request is refused or a burst of it is out with no
response. A request is refused only while both IDs of the client are
retired. When a job ends while its request has not been taken, the request
is withdrawn and never reaches AXI, so the job behind it gets its own turn,
and with both IDs still retired it ends with TIMEOUT WDOG_LIMIT cycles
later, and so on for every job behind it. A load that waits on both the
record read and the LLR read ends with phase 2 or 3, and which one is free.

A held response therefore delays the jobs queued behind it on the same client
by at most the held job's watchdog window (WDOG_LIMIT cycles) and the few
cycles of its ending, and delays no job on another client, with two
exceptions. The descriptor fetch serves all queues (Rings). Rate recovery
both loads jobs and reads buffers out for write-back and export, so a
read-out that stalls behind held record or soft-output writes delays the next
load by at most the read-out's window. A read-out whose responses keep
arriving, however slowly, holds the next load until it ends. Every other job completes with its own status and
output, and the 4,000-cycle rule above holds for the held job, counted from
the last cycle of its window.

A write-back that is stopped ends once the record client has retired its ID,
so the write-back of the next failed decode, of another process, goes out on
the other ID. The stopped job keeps the interlock of its own process until
every record write it issued has its response (HARQ records), and the next
job of that process waits there, which is a wait for the interlock. The
block tells only whether some ID of the record client is retired, so after
two stopped write-backs both processes wait until neither ID is.

The bursts of retired IDs still count against the outstanding budget until
their responses arrive, because memory may return them at any time. One ID
carries at most 12 reads or 4 writes, so one held response leaves room for
every other client, but several held at once can fill the 15 shared reads or
the 7 shared writes. A job whose burst is then held back waits, without
counting, until the first of those responses arrives, and completes with its
own status and output. Its delay is bounded by how long memory holds the
responses and not by WDOG_LIMIT, so memory must return every response in
the end, as AXI requires (known issues).

A completion write has no job left to time out, so the completion writer
keeps a window of its own. It counts the cycles in a row in which the
current record's request is refused because both completion IDs are retired,
or its burst is on AXI, from the first cycle of its ``m_axi_awvalid`` through
the cycle of its B handshake. Any other cycle, such as a wait for the
previous record, clears the count. The B response reaches the writer one
cycle after its handshake, so a handshake in the last counted cycle is
already too late. In the cycle after the WDOG_LIMIT-th counted cycle the
writer gives the record up, and STATUS.ERROR, INT_CAUSE.ERROR and the
interrupt follow one cycle later. The record's queue goes to ERROR as on an
error response, and CQ_PROD does not count the record. A burst already on
AXI is aborted and its ID retired, and a request that was still refused is
withdrawn and never written. The records of the other queues then go on,
after a wait of at most WDOG_LIMIT + 3 cycles. The retired burst is counted
in WR_DRAIN until its response arrives. That late response is dropped,
whatever its RESP, and changes neither CQ_PROD nor STATUS nor INT_CAUSE,
although the record may already stand in the ring entry at CQ_PROD. The
window compares its count with WDOG_LIMIT every cycle, so a limit lowered
below the count gives up at once. A queue reset of the queue does not cut
the window short, and the reset completes after the give-up or the
response.

The kept write burst serves both completion IDs. When a given-up completion
write still holds it and the other write clients hold all 7 of theirs on
retired IDs, the next record waits until one of those responses arrives, and
no window counts that wait (known issues).

WDOG_LIMIT = 0 turns every window off, the completion writer's included. A
held response then holds its job, and every later request of its client,
until the response arrives or the block is reset. A held completion write
stops the records of every queue for as long. Because of the kept bursts,
descriptor fetches and completion records still go on while a response of
another client is held, and jobs that need no held client run as usual.

Queue reset
-----------

Writing CTRL.RESET of queue q starts a reset of that queue alone. The queue
stops fetching at once. A descriptor read that the arbiter picked before the
write takes effect still goes out, and its job writes no record. Its jobs in
flight are stopped and write no completion record, and their AXI transfers are
completed or drained. Records of finished jobs that wait for their turn or for
room in the ring are dropped as well. The reset takes hold within eight cycles
of the write's handshake (the later of its address and data handshakes). The
completion writer takes no record of the queue after the cycle that follows
the handshake, and the queue's read-out sends no record or soft-output burst
address after the eighth cycle. A completion record, record or soft-output
burst that starts before then completes, but CQ_PROD does not count a
completion record once the reset ends. When nothing of the queue is left in
the block, DQ_HEAD, DQ_TAIL, CQ_PROD, CQ_CONS, ENABLE and ERROR are cleared,
RESET_BUSY falls and RESET_DONE is set in STATUS and INT_CAUSE. The ring
bases, sizes, PRIO, coalescing settings, INT_MASK and the other INT_CAUSE bits
keep their values, and the coalescing count and timer start again from zero.
While RESET_BUSY is set, writes to DQ_TAIL, CQ_CONS and CTRL.ENABLE are
ignored and a new RESET write has no effect. The other queues keep running
throughout.

A stopped job's record writes have their responses before RESET_DONE, but
output writes of its decoded or encoded data can still be on AXI. They are
counted in WR_DRAIN, so firmware must not reuse the output buffers of the
reset queue until WR_DRAIN reads 0.

Interrupts
----------

Each queue counts the completion records it has written since its last
COUNT or TIMER event. When the count reaches COAL_COUNT, INT_CAUSE.COUNT is
set and the count restarts. When COAL_TIMER is not zero, a timer starts with
the first record counted and sets INT_CAUSE.TIMER when it reaches COAL_TIMER
cycles, which also restarts the count. ERROR and RESET_DONE set their cause
bits at once.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - case
     - outcome
   * - W1C of an INT_CAUSE or STATUS bit in the cycle the block sets it
     - the bit stays set
   * - two writes to one register
     - applied one at a time in arrival order, the later one stands
   * - register read and write to one register in one cycle
     - the read returns the old value
   * - register access in the first cycle after reset
     - accepted and carried out
   * - TBL_RD_P, TBL_RD_Q01 or TBL_RD_Q23 read right after a TBL_INDEX write or
       a commit
     - the read waits one cycle and returns the entry at the new TBL_INDEX
   * - TBL_COMMIT written while BUSY
     - ignored
   * - job validated in the cycle a commit writes its entry
     - the job uses the old entry
   * - DQ_TAIL written in the cycle the arbiter reads it
     - the new value is used from the next cycle
   * - CQ_CONS written in the cycle a record is checked for room
     - the ring-full check uses the old value
   * - records of two queues ready in the same cycle
     - written one after the other, the order between queues is free
   * - CTRL.ENABLE (queue or block) cleared with jobs in flight
     - no new fetch, a descriptor read already started or picked in that cycle
       completes, jobs in flight complete normally
   * - CTRL.RESET written while RESET_BUSY
     - ignored
   * - queue reset during a descriptor read of that queue
     - the read completes or is drained, and the job writes no record
   * - queue reset in the cycle a job of the queue faults or times out
     - the reset wins and the job writes no record
   * - queue reset meeting a completion record write of that queue
     - the write completes, and CQ_PROD is cleared when the reset ends
   * - queue reset while the queue is in ERROR
     - ERROR is cleared and the kept records are dropped
   * - queue reset of a job that holds the HARQ interlock
     - the next job of the process waits for the stopped job's record writes,
       and refuses a record torn by the stop with SB_DISCARDED
   * - global reset with AXI or AXI4-Lite transfers in flight
     - the transfers are dropped, so the memory system and the register master
       must be reset with the block
   * - a younger encode job fails while an older one, of any queue, is encoded
       or written
     - the younger job's record is complete without waiting for the older
       job, and is written at once unless the older job is of its own queue
   * - write-back and the next load of one input buffer
     - the load starts once the read-out has ended (HARQ records)
   * - two jobs of one HARQ process that use its record
     - the younger waits for the older one's write-back (HARQ records)
   * - record write error and decoded output error of one job
     - see HARQ records
   * - soft-output write error, record write error or burst read error in
       one read-out
     - the read-out stops at the first, the status follows the table of
       Soft-output export
   * - export read-out and the next load of one input buffer
     - the load starts once the read-out has ended
   * - two jobs of one HARQ process, the older one exporting
     - the younger waits for the older one's record writes only, never for
       its soft output
   * - soft-output buffer that overlaps another buffer of a job in flight
     - the order of the writes is free, firmware must not do this
   * - WDOG_LIMIT written while a watchdog window counts
     - the new limit applies to that window (Global registers)
   * - SB_BASE or SB_STRIDE written with jobs in flight
     - firmware must not do this (Global registers)
   * - ring base or size written while the disabled queue has jobs in flight
     - the new value applies to the records still to come, firmware must not do
       this
   * - COAL_COUNT or COAL_TIMER written while a count runs
     - the new value applies at once (Queue registers)
   * - two jobs whose output buffers overlap, of one queue or of two
     - the order of their writes is free
   * - an output buffer that overlaps an input buffer, a ring or a HARQ record
       in use
     - the bytes read are old or new, firmware must not do this
   * - a job's request and another live job's request in one DMA client
     - served one after the other, and the later one's watchdog does not
       count the wait (AXI IDs and held responses)
   * - a response held on one ID while other IDs return
     - the other IDs are served, and their responses can overtake the held
       one
   * - a late response on a retired ID
     - dropped, and counted out of WR_DRAIN for a write
   * - firmware writes a posted descriptor
     - the block reads old or new bytes, firmware must not do this
