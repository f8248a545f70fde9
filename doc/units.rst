Units and their interfaces
==========================

The block is split into the units below. Each one is a module of its own under
``rtl/``, and units meet only through the SystemVerilog interfaces of
``rtl/if``, which share the constants and formats of ``wk_pkg``. This page
states the handshake rules of those interfaces. The formats seen by software
are in the interface specification, and the code and fixed-point rules in the
code definition.

============================  ===========================================
unit                          job
============================  ===========================================
``wk_regs_queues``            AXI4-Lite slave, rings, arbitration,
                              completion slots and writes, interrupts,
                              queue reset
``wk_dma``                    AXI4 master, one read or write stream per
                              client (four read, five write), error
                              routing, drain after abort
``wk_sched``                  descriptor fetch and validation, job
                              contexts, buffer ownership, watchdog
``wk_rate_recovery``          circular-buffer walk into the LLR banks,
                              combining with the stored record,
                              read-out of a buffer for write-back and
                              soft output
``wk_softbuf``                HARQ record address, header build and
                              check, CRC-32, record read and
                              read-out sequencing
``wk_il_agen``                interleaver table, entry validation,
                              per-step bank routing, conflict detector
``wk_siso_array``             eight radix-4 decoders (max-log-MAP or log-MAP), tail
                              metrics, boundary metric storage,
                              code extrinsics for the soft output
``wk_llr_mem``                channel LLR ping-pong buffers with their
                              export areas, extrinsic copies, crossbars
``wk_iter_ctrl``              half-iteration sequencing, CRC lanes,
                              stopping, output pass, output reorder store
``wk_encoder``                two payload buffers, CRC attach, two RSCs
                              at 8 bits or 4 couples per clock,
                              interleaved read, rate matching, bit
                              packing
============================  ===========================================

Boundary metric storage sits inside the SISO array next to the recursions
that read and write it, and the output reorder store sits in iteration
control next to the output DMA stream. Both are placement choices inside the
decoder core and do not change the memories of the architecture.

General rules
-------------

A valid/ready pair transfers in every cycle in which both are high. Valid
never depends on ready in the same cycle, and once valid is high it stays high
with stable payload until the transfer. A signal called a pulse is high for
exactly one cycle per event. Every unit clears its control state on the
synchronous reset and drives no valid, ready or pulse while reset is low.

DMA clients
-----------

``wk_dma_rd_if`` carries one read request at a time. A request names a byte
address and a length of 1 to 2^24-1 bytes at any alignment. The data comes
back in order as a byte stream: byte 0 of the stream in bits 7:0 of
``dat_data``, every beat full (``dat_count`` = 32) except the last, which
carries the remainder and ``dat_last``. When a burst of the request gets
SLVERR or DECERR, the DMA ends the stream with one beat that has
``dat_error`` and ``dat_last`` set and no valid bytes, and drains the rest of
the request's bursts internally. A new request can be accepted once the last
beat of the previous one has been taken.

``abort`` is a pulse from the client. After it, no further beat of the current
request reaches the client, the DMA finishes or drains every burst already
issued, and ``req_ready`` may return at once because the DMA moves the
retired bursts to a spare AXI ID. ``busy`` is high from the accepted request
until its last beat has been taken or it has been aborted. ``axi_pending`` is
high while the client has bursts on AXI whose data has not fully returned,
and ``axi_beat`` is high in each cycle that a beat of the client arrives from
AXI (for a write client, a B response). Both cover the current request only.
The watchdog uses the last two.

Each client has two AXI IDs per direction, 2c and 2c+1 for client c, and
serves its one request on the current ID. An abort, or a read error with
bursts still out, retires that ID: late beats and responses on it are dropped
on arrival, and the client's next request goes out on the other ID. A retired
ID returns to use once its last burst has its response, and while both IDs
of a client are retired the client takes no request. A write error does not
retire the ID, because the request ends only when every burst has its
response.

One of the 16 read bursts is kept for the descriptor fetch and one of the 8
write bursts for the completion writes. The other clients together never
have more than 15 reads or 7 writes outstanding, so bursts held on retired
IDs of ended jobs never stop a descriptor fetch or a completion record. The
DMA counts all bursts and the shared ones of each direction, from the grant
to the last read beat or the B response, and registers a room flag for each
count, so the AR and AW arbiters see only flops. Note that the kept burst is
shared by the reserved client's own two IDs. A descriptor read or completion
write that was retired with its burst held keeps that burst until the
response comes, and while it does, the client's next burst waits whenever
the other clients hold all 15 or 7 of theirs.

One ID of the other clients carries at most 12 reads or 4 writes at once. A
retired ID at that limit still leaves 3 of the shared bursts, one for the
spare ID of its client and one for each of the two other clients of its
direction. Read bursts of 128 bytes take about 88 cycles for a round trip at
80 cycles of memory latency. One client on one ID then reaches about 0.54
beats per clock, and the 15 shared bursts give about 0.68 to two streaming
clients side by side, under the 0.8 that the architecture's budget assumed
(``make test-dma`` measured 0.542 and 0.682 to 0.686 over its three seeds).
Loading a K=6144 rate-1/3 burst needs about 580 beats, well inside one
decode.

``wk_dma_wr_if`` is the same for writes. The client pushes the byte stream of
its request (every beat full except the last). ``error`` rises two cycles
after the B handshake of the request's first SLVERR or DECERR response and
stays high through ``done``. From then on the DMA issues no further burst of
the request, drops the bursts it has queued and takes and drops any data
offered, so the client can always finish its stream. The client can end its
request early in the same way with ``stop``. ``done`` is a pulse once every
burst already issued has its B response and the client has either stopped
or handed over its last beat, with ``done_error`` when any response was an
error. After ``abort`` the DMA sends the data of bursts whose address was
already issued, drops the rest, and counts the bursts whose B response is
still outstanding in the abandoned-write count that the register block
shows. ``abandoned`` is high while such bursts of the client are still
outstanding.

Every write client of the block stops at ``error``, so a job never waits for
the rest of a long write after its first error response. For example, a
soft-output write of a K=8192 job that gets SLVERR on its third burst ends
once the few bursts already issued have their responses, instead of after
all of its bursts. Note that ``stop`` is only seen while the client is busy
and past the cycle that accepts the request, so a one-cycle stop must come
while ``busy`` is high. ``stop`` and ``abort`` also reach the AW arbiter
without a register, which makes them part of the arbiter's timing path.
The completion writer ties its ``stop`` low.

Client numbers in ``wk_pkg`` give each client its own return FIFO and AXI
IDs: reads are descriptor (0), HARQ record (1), channel LLRs (2) and encoder
payload (3), writes are completion (0), decoded output (1), HARQ record (2),
encoder output (3) and soft output (4). The soft output therefore writes on
IDs 8 and 9, which fit the 4-bit ID because read and write IDs are separate.
It follows every rule above, and its bursts count in the 7 shared writes.
The AW arbiter and its index selects are padded to eight entries, with the
three unused ones tied off, which the equivalence proof of mutant M06 needs
(dv/mutants/README.rst). The arbitration order of the other clients is
unchanged.

Job path
--------

``wk_fetch_if``: the register block offers the descriptor address of the
queue that won arbitration, with its ring index, and only while the
scheduler's ``ready`` is high, which stays high until it takes an offer. The
transfer moves the queue's fetch pointer and reserves the next in-order
completion slot of that queue. ``done`` pulses, with the queue, once the
descriptor's bytes are in or its read was given up, and only then does the
DQ_HEAD that firmware reads move. A queue is offered only when it is enabled,
not in reset or error, has a descriptor pending and has a free completion
slot.

``wk_cpl_if``: the scheduler hands over the finished record of a job, keyed by
queue and ring index. The register block holds it in its slot and writes
records of one queue to the completion ring in ring order.

The completion writer takes the head records of the queues in turn and puts
one 32-byte request per record on the completion client. The DMA client
serves one request at a time, so the done pulses come back in the order in
which the queues were served. A record whose write response is held is given
up after a window of WDOG_LIMIT cycles (the global watchdog register). The
window counts each cycle in which one of these holds, and starts again from
zero in a cycle in which neither does:

- the client shows the record's burst outstanding without its response
  (``axi_pending`` high, ``axi_beat`` low), which it does from the first cycle
  of the burst's AWVALID up to and including the cycle of its B handshake;
- the writer's request is refused because both completion IDs are retired
  (``req_valid`` high, ``req_ready`` and ``busy`` low).

A request that waits while the client is busy with the record ahead of it is
not counted, because that record has its own window. In the cycle after the
WDOG_LIMIT-th counted cycle the writer aborts the request in the client, or
withdraws the refused request, and reports the record to its queue as
failed. The queue then goes to ERROR exactly as after an error response: it
stops fetching, raises INT_CAUSE.ERROR, writes no further record and keeps
its jobs' results until it is reset, and CQ_PROD does not count the record.
The abort retires the completion ID, so the records of the other queues go
on on the spare ID, and a reset of the queue completes once the record is
given up. The withdrawal is the only place where a valid request is dropped
without a transfer, and the client keeps no state of a request it has not
taken. A late response on the retired ID, OK or not, is dropped in the DMA,
although the record's bytes may already be in the ring entry that CQ_PROD
names.

With WDOG_LIMIT at 0 the window is off, and a held completion write stops
the records of every queue until its response arrives or a global reset.
The kept completion burst still lets the records go on while a held
response of another write client stands (DMA clients above).

``wk_qctl_if``: ``qreset_req[q]`` is high from the firmware's reset request
until the flush is done. The scheduler stops every job of queue q (staged jobs
are dropped, running ones are aborted through their units) and raises
``qreset_done[q]`` once none of them owns a buffer, a unit or a DMA stream.
Jobs of queue q produce no completion record.

``wk_tbl_if``: a commit writes the staging entry into the table after
validation, which takes some cycles while ``commit_busy`` is high. A commit is
not issued while busy. Read-back and lookup return the entry, its bijection
bit (``ok``) and its contention-free bit (``cf``) one cycle after the index.
A lookup in the same cycle as the table write that ends a commit returns the
old entry. Each access names its bank with its index: ``commit_bank`` and
``rb_bank`` carry TBL_INDEX.BANK from the register block (the commit's own bank
while it borrows the read-back port), and ``lk_bank`` the code of the job that
the scheduler validates. Bank 0 is the binary bank and bank 1 the
double-binary bank. A double-binary commit is checked over N = K/2 couples and
its ``cf`` equals its ``ok``.

``wk_load_if``: the scheduler starts a load of one job into input buffer
``buf_sel``. ``done`` is a pulse with ``StatusOk`` or ``StatusDmaReadError``.
After ``abort`` the unit stops, lets its DMA stream drain and pulses ``done``
once idle (the status is then ignored). ``waiting`` is high while the unit
waits on its DMA stream with bursts outstanding, or while the client refuses
its request (see the watchdog below).

The load also reads and combines the HARQ record when the job has COMBINE
set. ``done_phase`` names the phase of a read error (record read or LLR
read), and ``waiting_phase`` the stream that the unit waits on while
``waiting`` is high. ``done_discarded`` is high with ``done`` when the record
was refused.

``wk_wb_if``: the scheduler starts the write-back of a job whose decode with
HARQ set failed its CRC, from input buffer ``buf_sel``. ``released`` is a
pulse once the read-out of the buffer has ended, after which the buffer is
free for the next load. ``done`` is a pulse once the header write has its
response, with ``StatusOk`` or ``StatusDmaWriteError``. ``stop`` is a pulse
from the scheduler when the job fails outside the read-out (its decoded
output). The unit then stops its read-out as it does at an error of its own
(below), withdraws a record write request that the client has not taken,
stops one that it has and pulses ``done`` only once every record and
soft-output burst it issued has its response. After ``abort`` (a watchdog
expiry, a queue reset or a decoder abort) the
unit writes no header, stops its read-out, withdraws a record write request
that the client has not taken and aborts one that it has. It pulses ``done``
as soon as the read-out has ended and the record write client is idle, even
when bursts of the aborted request still wait for their responses on a
retired AXI ID. ``issued`` goes high once the client has taken a record write
request of the running write-back and stays high until its ``done``.
``retired`` is high while the record write client has a retired ID. The
scheduler uses both to keep the process interlock of the stopped job held
(see the scheduler below). ``waiting`` is high while the
unit waits on its record writes with bursts outstanding, or while the client
refuses its request because both IDs are retired.

The read-out is offered to rate recovery only once the record write client
can take the request. In normal operation the client is idle and ready, so
the read-out is offered as soon as the record address is known. When both
record write IDs are retired, the read-out waits until the request is taken,
so a write-back that is refused never holds rate recovery, and its window
ends it while the next load runs.

The same interface starts the read-out of a job with EXPORT set, and one
read-out serves a job that exports and writes back. ``record`` comes with the
start and says whether the read-out writes the HARQ record, and
``job.export_soft`` whether it writes the soft output, so an export job whose
decode passed its CRC, or that has no HARQ, starts a read-out with ``record``
low. Such an export-only read-out writes no record payload and no header, and
``issued`` stays low. ``record_done`` pulses once the record part of the
read-out is over (the scheduler below). ``done`` waits for the soft output's
last response as well as the record's, and ``done_phase`` gives the phase of
a failed read-out with ``done_status``. ``pending`` is high while the soft
output has a request open or bursts without a response, and for an export
from the cycle in which rate recovery takes the read-out until ``done``, and
``waiting_phase`` names the stream that
the read-out waits on while ``waiting`` is high:

=========================================  =====  ==========================
read-out waits on                          phase  precedence
=========================================  =====  ==========================
a record write                             6      first
a soft-output write                        10     second
the burst read of a combining export       3      last
=========================================  =====  ==========================

The first error of either write or of the burst read stops the whole
read-out (Rate recovery below), and so does ``stop``. ``done_status`` then
follows the table of the interface specification (Soft-output export, Errors
and stops in the read-out). The record's header is written only if the
record payload was issued whole when the read-out stopped, which for the
unit means that the record write client had taken the payload's last beat.
The client then issues the bursts it holds, the unit waits for their
responses and writes the header, and ``done`` follows the header's response.
An error of the record write itself never leads to a header.

An ``abort`` is taken in every state of a read-out, also once the walk and
the record part are over and only the soft output still waits for its
responses. The unit then pulses ``so_abort``, the soft output aborts its
request and its client retires the ID, so ``done`` follows as soon as the
client is idle, 5 cycles after the abort in the soft-buffer testbench
(``make test-sb``), while the late responses are dropped on the retired ID.
A record part that was over stays as written, header included, and its
writes leave no retired ID. Only an abort in the cycle that gives ``done`` is
ignored, because nothing is outstanding by then.

``wk_sb_if``: rate recovery starts the record read of a combining load with
``rd_start`` and the job's PID, K, NDI, SEQ and code (``rd_code``). The
soft-buffer manager pulses ``hdr_valid`` once the header is in, with ``hdr_ok``
when MAGIC, PID, K, NDI, CODE and SEQ all match. Ncb is that of the job's
code, 3K+12 or 3K. After an accepted header the Ncb LLR bytes follow as beats
on ``rd_valid`` and ``rd_ready``, every beat full except the last, and
``rd_done`` pulses once the CRC-32 has covered the last byte, with
``rd_crc_ok``. A read error ends the read at any point with ``rd_done`` and
``rd_error``. A refused header gets no ``rd_done``, because the manager aborts
the read itself. ``rd_abort`` stops the read wherever it is, and ``rd_busy``
stays high until the manager is idle again. ``rd_pending``, ``rd_beat`` and
``rd_refused`` show the record stream to the load's watchdog, the last one
while the record read client refuses the request.

For a write-back the manager raises ``ro_valid`` with the buffer, K and the
code (``ro_code``), and
rate recovery takes it with ``ro_ready`` when it is idle, ahead of any load
that has not started. An abort of the write-back withdraws a request that has
not been taken, so that it does not wait for a load to finish. The buffer
comes back in circular-buffer order as words of eight bytes on ``wb_valid``
and ``wb_ready``. Every word is full except the last (``wb_last``) of a
binary job, which holds the four bytes left over from Ncb = 3K+12. The last
word of a double-binary job is full. ``ro_done`` pulses once per read-out,
after the last word or once ``ro_abort`` has stopped it, and the buffer is no
longer read from then on.

For an export job the manager also gives the read-out what the soft output
needs: ``ro_record`` and ``ro_export`` (what the walk writes), ``ro_combine``,
E, the redundancy version, the burst's address for the re-read
(``ro_in_addr``) and SOFT_ADDR (``ro_soft_addr``). Rate recovery writes the
soft output on its own DMA client, and reports it back on ``so_pending``,
``so_waiting`` and ``so_error``, and the re-read of the burst on
``rb_waiting`` and ``rb_error``. ``ro_beat`` is high in a cycle in which any
client of the read-out gets a beat, which restarts the read-out's watchdog
window. ``ro_stop`` stops the walk and the soft output at the first error of
the record write, and ``so_abort`` aborts the soft output when the job is
aborted. An export-only read-out sends no word on ``wb_valid``.

``wk_llr_rb_if``: rate recovery reads one word of an input buffer per cycle,
addressed like a write on ``wk_llr_wr_if`` (``buf_sel``, ``stream``, ``pair``,
``odd``), and the word returns two cycles later with ``data_valid``. ``tail``
shows the twelve tail LLRs of buffer ``buf_sel``. A double-binary load
writes no tail LLR, so the tail of its buffer keeps what an earlier binary
load wrote, and its read-out does not read it. The port never stalls. It is
only used on a buffer that no decode or load uses, and a decoder read of the
same array would take precedence. Every read also returns the word of the
buffer's export area at the same address on ``exp_data``, with the same
latency, and tail positions have no export word.

``wk_enc_if``: the scheduler starts an encode job, and the encoder holds up to
two at once, one per payload buffer. Each payload buffer offers ``result_*``
as soon as its job ends, once the job's encoded bytes have all been written
(or a transfer failed), so the results of the two buffers can come in either
order. A result is keyed by the job context, with ``StatusOk``,
``StatusDmaReadError`` or ``StatusDmaWriteError`` and the phase in
``result_detail``. When both buffers have a result, the older job's goes first
and the other follows in the cycle after it is taken. An offer stays on the
port until it is taken, unless an abort of its job takes it back.
``slot_busy``,
``slot_ctx``, ``slot_waiting`` and ``slot_phase`` show for each payload buffer
the job it holds, whether that job waits on its own DMA stream (payload read
or encoded output), and its phase, for the scheduler's watchdog. A job in the
encode phase never waits. ``abort_valid`` stops the job of context
``abort_ctx`` wherever it is, and ``abort_done`` pulses once the encoder no
longer holds anything of it.

``wk_dec_if``: the scheduler starts a decode of a job whose LLRs are in
buffer ``buf_sel``. ``released`` is a pulse once the decode no longer reads the
buffer, with the CRC result for the HARQ write-back decision. ``result_*``
is offered once the job's output bytes have all been written (or a write
failed), keyed by the job context. ``abort_valid`` stops the job of context
``abort_ctx`` wherever it is, and ``abort_done`` pulses once the unit no
longer holds anything of it. ``waiting`` is high while the job in the output
drain waits on its own output writes, and ``waiting_ctx`` names that job.

When several contexts could start a load or a decode, the scheduler starts the
one whose descriptor was fetched first.

Scheduler
---------

The scheduler holds eight job contexts. A context is reserved by the fetch and
freed once its record has been handed to the register block and no unit holds
anything of the job. Eight contexts cover a decode running, the next one
loaded, the previous one draining its output or writing its record back, two
encode jobs in the encoder, one staged and a fetch. With four, two encode jobs
could take the contexts that the next decode needs for its load.

Each input buffer has one owner at a time and moves through these states:

===========  ========================================  ==================================
state        entered when                              left when
===========  ========================================  ==================================
FREE         reset, or the owner lets it go            a load is started into it
LOADING      a load is started into it                 the load ends (READY), or fails
                                                       or is stopped (FREE)
READY        the load ends                             the decode takes it (DECODING),
                                                       or the job is reset (FREE)
DECODING     the decode takes it                       the decoder releases it or is
                                                       stopped (FREE), or the job needs
                                                       a read-out (WRITEBACK)
WRITEBACK    the decoder releases a job with EXPORT    ``wb.released`` or ``wb.done``,
             set, or a decode with HARQ set fails its  or the read-out is skipped
             CRC                                       because the job stopped (FREE)
===========  ========================================  ==================================

WRITEBACK is the read-out state of both features. At the decoder's release
the scheduler keeps the buffer when the job exports or writes back, and sets
the context's record bit (``ctx_wb_record``) only for a failed HARQ decode.
The bit goes to the soft-buffer manager as ``record`` with the read-out's
start, so one read-out serves the record, the soft output or both.

Read-outs run one at a time, oldest first, as soon as the soft-buffer
manager takes one. The decoded output of the same job drains meanwhile, and
the record is handed over once both are over. The completion of a job with
a read-out takes its status and phase from ``wb.done_status`` and
``wb.done_phase``, except that an error of the decoded output stops the job
and keeps phase 5. A job stopped by an error or a
reset skips a write-back that has not started. One that has started is
stopped (``wb.stop``) when the job's decoded output failed, so the record
waits for every write the read-out issued, and aborted when the job's
watchdog expired, its queue is reset or its decoder is aborted. The
aborted write-back ends as soon as the record write client is idle, so the
next write-back, of any process, starts on the client's other AXI ID. When
``wb.issued`` and ``wb.retired`` are both high when the aborted write-back
reports the end of its record part (``wb.record_done``), some of its record
writes may still wait for their responses, and
the scheduler sets the context's record-write hold (``ctx_rec_hold``). The
context then stays in use, holding the process interlock and its queue's
reset, until ``wb.retired`` falls. A write-back that ends normally sets no
hold, and neither does a stopped one whose requests the client never took,
because it put no record write on AXI.

The record write client shows only whether any of its two IDs is retired,
not which one. When two write-backs are aborted in turn with responses held
on both IDs, we cannot tell which of the two gets its responses first, so
both holds clear together once neither ID is retired. The next job of either
process may then wait for the other process's held responses as well. This
is an interlock wait, which no window counts, as for any job behind the
interlock. Jobs of other processes are not held, and the next write-back
is refused while both IDs are retired, so its window counts and ends it with
TIMEOUT WDOG_LIMIT cycles later. That write-back issued nothing, so the next
job of its process does not wait for the held responses.

The process interlock is checked in staging. A decode job with COMBINE or
HARQ set is not offered to the loader while an older context (in fetch
order) of the same PID with either flag is staged, loading, decoding,
draining, writing back, still waiting on an aborted unit or holding its
record writes. The check uses
the age matrix that orders every pick, so a retransmission never loads
before the packet it retransmits. A job whose decode has ended and whose
read-out writes the soft output alone (record bit clear) no longer holds its
process. A job that exports and writes back holds it only until the record
part of its read-out is over. The soft-buffer manager pulses
``wb.record_done`` when no record write is left to issue and every one it
issued has its response, the header included, and for a read-out without a
record at its start. The scheduler clears the context's record bit there,
so held soft-output responses never hold the next job of the process, while
the completion still waits for ``wb.done``. A stopped read-out reports the
end of its record part when the record write client is idle, and takes its
hold on retired record IDs (``ctx_rec_hold``) in that cycle.

Once its decode result is in, a context holds its process only through the
record part of its read-out or its record-write hold, so ``CtxWriteback``
is left out of the in-flight states of the interlock. The context stays in
``CtxWriteback`` for one cycle after ``wb.done`` before it moves to
``CtxRecord``. Counting that cycle would hold a process again for one cycle
after the end of the record part had released it, and a load of the next
job that was picked at the release would start into that held cycle.

Validation in ``wk_sched_fetch`` takes EXPORT (word 0 bit 14) and SOFT_ADDR
(words 8 and 9) into the checks of the field codes 1 to 11. Words 8 and 9 are
reserved bits (field code 7) unless the job is a decode with EXPORT set, and
bits 31:16 of word 9 are always reserved. The address check (field code 8)
also covers SOFT_ADDR + E - 1, from a register ``soft_end`` beside
``in_end`` and ``out_end``, and EXPORT on an encode job fails with field code
11, after every lower code. The job context carries both fields to the
loader, the decoder and the read-out.

Encode jobs go to the encoder from staging, oldest first, whenever it takes a
job, so an encode passes a decode that waits for a buffer or for the
interlock. The encoder returns each result as its job ends, so a failed
encode does not wait for an older one in the other payload buffer, and the
completion slots put the records of one queue back in descriptor order.

Each wait below has its own watchdog window, and a window restarts whenever
its wait ends:

=========================  ======================================================
phase                      counts while
=========================  ======================================================
descriptor read            the fetch waits on the descriptor's beats
record read, LLR read      the load waits (``waiting``), phase from
                           ``waiting_phase``
decoded output             the job in the output drain waits on its output
                           writes (``waiting``, ``waiting_ctx``)
read-out                   the started read-out waits on its record writes,
                           its soft-output writes or the burst read, or on a
                           refused request, phase from ``wb.waiting_phase``
payload read, encoded      per payload buffer of the encoder, ``slot_waiting``,
output                     phase from ``slot_phase``
=========================  ======================================================

A job waits on its own DMA stream when it has bursts outstanding and no beat
or response arrives, or when the client refuses its request while idle. The
DMA client refuses an idle request only while both of its AXI IDs are retired,
that is, after two requests were stopped with responses still due. The window
of the refused job then counts and ends it with TIMEOUT instead of holding it
until a late response comes back. The descriptor fetch withdraws its refused
request when the window expires, because nothing of it went out, and so do
the encoder's engines when their job is stopped. A fetch whose queue is being
reset is not timed, and its request is aborted once the client takes it. Rate
recovery (the LLR read), the record read, the output drain and the write-back
withdraw a request that the client has not taken when its job is aborted,
and abort one that it has. So after two held responses on one client, each
job that needs the client ends in turn with TIMEOUT, WDOG_LIMIT cycles
after the one before, and once an ID has its late responses the client takes
requests again. The checkers assert that a request stays on offer until it
is taken unless its job is aborted (or, for the LLR read, its record read
failed).

A job is never timed while it waits behind another job on the same client,
because that job has a window of its own. Each client has exactly one user
that serves one job at a time, and the user offers a request only once the
client has finished or aborted the one before (the checkers assert that every
request meets an idle client). A job behind a held response therefore waits
in its unit, not at the client, and its window starts only once its own
request is offered:

================  ===================================  ==========================
client            where the next job waits             its window starts
================  ===================================  ==========================
descriptor read   in its queue, one fetch at a time    at its own request
record read,      staged, one load at a time           when its load starts
LLR read
payload read      in its payload buffer, for the       when the load engine
                  load engine                          takes its buffer
decoded output    in the decoder or the filled slot    when it enters the drain
                  of the drain
record write,     staged for the read-out, one at a    when its read-out starts
soft output,      time
burst re-read
encoded output    in its payload buffer, for the       when the output engine
                  output engine                        takes its buffer
================  ===================================  ==========================

Say job A holds the decoded output with a B response that the memory keeps
back. The drain holds A, the output window counts for A, and job B waits in
the filled slot without counting. When A's window expires, A ends with
TIMEOUT in phase 5, and the decoder abort reaches the drain a few cycles
later. The drain aborts A's request, the client retires A's AXI ID, and B
enters the drain with its window at zero. B's request goes out on the
client's other ID. An aborted write-back works the same way: it ends once
the record write client is idle, and the process interlock, not the next
write-back, waits for the held response.

A read-out has one window for all of its clients, the record write, the soft
output and the re-read of the burst, and a cycle counts only when none of
them gets a beat, so a shared read-out is not timed out on a wait of one
client while the writes of the other still stream. When the window expires the job ends with TIMEOUT in the phase
of ``wb.waiting_phase`` at that cycle (6 before 10 before 3). The record
carries WRITES_PENDING in phase 10, and in phase 3 or 6 when ``wb.pending``
is high, that is for an export whose read-out rate recovery has taken,
whether or not a soft-output burst is out yet, because the soft-output
bursts already on AXI are not waited for. Note that this rule is literal: a
read-out that times out behind two held soft-output responses on both IDs
never issued a soft-output burst, yet its record has WRITES_PENDING.

The read-out holds rate recovery for its whole walk, so a read-out that
stalls behind held record or soft-output writes delays the next load by at
most its own window, as a write-back did before.

The scheduler is made of the modules below. ``wk_sched`` is the top of the
unit, and the pickers sit inside ``wk_sched_select``.

=====================  ==========================================================
module                 contains
=====================  ==========================================================
``wk_sched``           context and buffer state, start, result and abort
                       handshakes with the units, the record hand-over, the
                       read-out's status
``wk_sched_select``    free-context search, queue-reset flush, process
                       interlock, the candidates of every unit and their picks
``wk_sched_pick``      oldest candidate in fetch order, from the age matrix
``wk_sched_fetch``     descriptor fetch and validation
``wk_sched_enc``       encode dispatch, encoder results and aborts, the
                       watchdogs of the payload buffers
``wk_sched_wb``        read-out start and abort, its watchdog, the
                       record-write holds of stopped write-backs
``wk_sched_wdog``      one watchdog window
=====================  ==========================================================

The selection is combinational, so every pick follows the context table in the
same cycle. ``wk_sched.sv`` has grown to about 720 lines with the read-out,
past the split guideline of about 600, and should be split.

Rate recovery
-------------

Rate recovery walks the whole circular buffer of a job in column order,
cutting at most one chunk of up to eight positions per clock, and writes the
chunks into an input buffer through a double-buffered column store. A read-out,
for a write-back or a soft output, runs the same walk over the store filled
from the buffer. The unit is made of the modules below, and
``wk_rate_recovery`` is its top.

=====================  ==========================================================
module                 contains
=====================  ==========================================================
``wk_rate_recovery``   job set-up, load and read-out sequencing, the burst
                       requests (also the re-read of a read-out), the record
                       read and its verdicts, store-half claims, the walk's
                       stall, the soft-output bytes and the status to the
                       scheduler
``wk_rr_walk``         circular-buffer walk, cutting chunks
``wk_rr_combine``      byte queues of the burst and the record, and the two
                       stages that saturate and sum the LLRs of each chunk
``wk_rr_bytes``        one byte queue
``wk_rr_store``        column store with its export banks, and the LLR buffer
                       ports
``wk_rr_pack``         read-out packer into words of eight bytes
``wk_rr_soft``         soft-output writer on the soft-output DMA client
=====================  ==========================================================

A chunk of a load reaches the store two clocks after the walk cut it, and a
chunk of a read-out goes to the store in the clock it was cut.

At small K a segment holds only a few elements of each column, so a chunk
that stays in one segment is short. An export read-out at K = 256, 512 or
1024 with eight decoders therefore cuts its chunks over whole segments, eight
positions of one column per clock. The store then places element q of
segment s in bank s + 8q/E, where E is the number of the segment's elements
in the column (2 for a systematic column and 4 for a parity column at
K = 512), so a word of the buffer and an aligned chunk both fall in eight
different banks. Loads and read-outs without export keep their chunks in one
segment and the rotation s + q, and their clock counts are unchanged.

The read-out of an export job walks the circular buffer from position 0 once,
exactly like a write-back, and one walk feeds the record stream, the soft
output or both. Each read of the buffer also returns the export word at the
same address, which the store keeps in eight export banks beside its eight
LLR banks, so the store holds twice the bits it held before. For every
position of the chunk that lies in the burst the walk forms the byte

    S = sat31(X + C - B)

from the export word X, the buffer's LLR C and the burst byte B, or S = X
when the job does not combine, and S = 0 at the twelve binary tail
positions. Because the walk starts at position 0, the bytes come in the
order of the load: the wrapped piece first when the burst wraps, then the
unwrapped piece. The walk stalls when either the record stream or the soft
output backs up.

The buffer holds only C, so a job that combines and exports reads its burst
again during the read-out, through the LLR read client and in the same two
pieces as its load. The burst byte queue of ``wk_rr_combine`` merges the
bytes into the walk by position, as in a load, and hands them to the
subtraction instead of the sum. The re-read runs whenever COMBINE is set,
also after a refused record, where C = B and the bytes come out the same.
A job that does not combine reads nothing.

``wk_rr_soft`` compacts the walk's bytes, up to eight a cycle, into a 64-byte
queue and writes them in 32-byte beats as two requests, the wrapped piece
first. The client serves one request at a time, so when a burst wraps the
second request waits for the responses of the first, and the walk stalls
for about one write latency there, once per job. The writer stays pending
until its last response.

The read-out stops at the first error of any of its streams: an error
response on a soft-output write (the writer stops itself), on the burst
re-read, or on a record write (``ro_stop`` from the soft-buffer manager).
No further soft-output or record byte is then written, and the job ends
once the bursts already issued have their responses, 9 to 110 cycles after
the error response at K=8192 in the rate-recovery and soft-buffer benches
(``make test-sched``, ``make test-sb``). An abort stops the walk, aborts
the writer's request or withdraws it if the client has not taken it.
The buffer is released (``wb.released``) once every byte has been handed to
the writers, before the soft output's responses come back, so the next load
can start while they are outstanding.

The unit serves one load or one read-out at a time. A read-out follows the
record writes of its write-back and the soft output, so it stalls when their
bursts back up behind a held response on the job's own AXI ID. The next load then
waits in the unit, and no window counts that wait. The write-back's window
does count, so the delay of that load is bounded by one WDOG_LIMIT window
plus the few cycles in which the aborted read-out stops. We keep this bound
rather than buffer a whole record (up to 24,588 bytes) to free the unit
early. A read-out never starts while the record write client refuses the
request, so a write-back behind two held responses does not stall the
unit at all.

Encoder
-------

The encoder has two payload buffers and three engines, and a job passes
through the engines in start order. The load engine reads the payload and
takes one byte per clock. Each byte updates the CRC-24 and runs encoder 1 for
eight steps, then the three CRC bytes follow the same path and encoder 1 runs
its tail. Encoder 2 then reads the block in interleaved order, eight bits per
clock, and runs its own tail. Rate matching walks the circular buffer from the
start of the redundancy version and hands its pieces to a packer, which fills
32-byte beats most significant bit first for the encoder output stream. Each
engine serves one payload buffer at a time, so the next job loads while the
current one is encoded and written. Results do not keep start order. A buffer
whose job ends offers its result at once and can take the next job while the
older job in the other buffer is still encoded or written. The output engine
serves the buffers in start order, so a younger job's output writes begin only
after the older job's output is over. In the unit testbench a payload read
error on a younger job reaches the result port 7 cycles after its error
response, while an older K=8192 job whose output writes are accepted on one
clock in fifty returns some 6,000 cycles later (``make test-enc``).

The stores below hold both payload buffers, and the buffer number is the top
address bit of each:

=====================  ======================================  ==========================
store                  arrays                                  written by
=====================  ======================================  ==========================
block bits             8 x 2,048 x 1 bit, array i mod 8 for    load, one byte per clock
                       block bit i
systematic and first   2 x 128 x 128 bits, even and odd row    load, one word per group
parity                 groups                                  row
second parity          2 x 128 x 64 bits, even and odd row     encoder 2, the same way
                       groups
=====================  ======================================  ==========================

The interleaved read needs no routing of its own. Because pi(8j + t) - pi(t)
is a multiple of 8, lane t of every read uses block array pi(t) mod 8, and
the eight lanes use eight different arrays for any entry that is a
bijection. Eight set-up clocks compute pi(0) to pi(7) and 8P mod K by
additions modulo K, and every lane address then steps by 8P mod K.

A stream store word holds one column byte (eight columns) of a group of
eight sub-block rows. Eight consecutive rows lie in one group and the next,
which sit in different arrays, so a column read fetches eight rows in one
clock. The writer stages a group in a register and writes each word when
its last row arrives, at most one word per clock.

Rate matching takes up to 8 systematic positions of one column per clock,
up to 16 interlaced parity positions of one column pair, or the 12 tail
bits. A piece never crosses a column, so a K whose row count R = K/32 is
not a multiple of 8 takes up to one extra clock per column. The start of
each redundancy version falls on a fixed column and row for every K,
because R is at least 8:

==  ==============  ======  ===
rv  region          column  row
==  ==============  ======  ===
0   systematic      0       0
1   systematic      24      3
2   parity, first   8       3
3   parity, second  20      4
==  ==============  ======  ===

A result is offered once the write request has its ``done``, with
``StatusDmaWriteError`` when ``done_error`` was set. After a write error the
packer still sends the rest of the stream, which the DMA drops, so the
result follows the error after at most the rest of the walk. The whole walk
takes about K/4 clocks at E = 3K+12, or 2,048 clocks at K=8,192. A payload
read error ends the load at once.

``abort_valid`` is a pulse, and the encoder takes no job while an abort is
pending. An engine that is stopped aborts a stream that the client has taken,
and withdraws a request that the client refuses. ``slot_waiting`` is high for
a buffer while its load or output engine has its request refused, has a beat
refused, or has bursts outstanding with no beat or response arriving. A job
that waits for an engine busy with the other buffer does not count as waiting.

A double-binary job runs through the same engines and stores at the same
rate. Each byte the load takes is four couples, and encoder 1 steps over
them in one clock, writing Y of couple j to first-parity bit 2j and W to bit
2j+1, so the stream stores keep their layout. Encoder 2 takes the couples
pi(4j) to pi(4j+3) in read j. Lanes 2r and 2r+1 read the two bits of couple
pi(4j+r), B first when r is odd, which is the A/B swap of odd couples. Their
bit addresses 2pi(4j+r) and 2pi(4j+r)+1 step by 8P mod K as in the binary
read, because 8P mod 2N = 2(4P mod N), and the eight lanes again use eight
different arrays for every bijective entry. The set-up computes the bit
address 2pi(r) = (2rP + 2Q[r]) mod K of couple r and sets bit 0 in the lane
that reads B.

We encode from state 0 and correct afterwards, rather than run a first pass
for S0. Both encoders start in state 0, and at the end of its block each
engine looks up its circulation state Sc = circulation_state(N mod 7, S0) in
the table of the code definition. N mod 7 comes from a mod-7 reduction of
K/2 that adds its octal digits, since 8 = 1 modulo 7. Because the code is
linear, encoding from Sc differs only by the zero-input response of Sc,
which repeats every 7 couples. Rate matching builds the 7-couple Y and W
patterns of both encoders at the start of the walk and adds them as it reads
a parity piece. Row r of column c holds couple 16r + c/2 (Y in an even
column, W in an odd one), so the piece of rows r to r+7 takes the pattern
from phase (2r + c/2) mod 7 on, two couples further for each row. The
correction costs no clocks and no second read of the block, and the load,
encoder 2 and the stores are shared unchanged with binary jobs.

The double-binary circular buffer has no tail region, so after the last
parity column the walk goes straight back to systematic column 0. With
Ncb/4 = 24R every redundancy version starts at row 0 of the binary start
column:

==  ==============  ======  ===
rv  region          column  row
==  ==============  ======  ===
0   systematic      0       0
1   systematic      24      0
2   parity, first   8       0
3   parity, first   20      0
==  ==============  ======  ===

A double-binary job whose K is a multiple of 448 never reaches the encoder,
because the scheduler refuses it. At rate 1/3 with the 80-cycle memory of
``make perf-enc``, back-to-back double-binary encodes reach 3.752 encoded
information bits per clock at K=6144 and 2.221 at K=512, the same as binary
encodes in that run.

Decoder core
------------

The SISO array, the memories and the address generator run in lockstep on a
common step stream. ``wk_siso_ctl_if`` starts a job (``job_start`` computes
both tail betas from ``tail_llr``) and each half-iteration (``hi_start`` with
the code, the iteration index of that code and L). ``code`` names the code
family of the job and must be valid with ``job_start`` and with every
``hi_start``. The SISO array pulses ``hi_done`` after the last write of the
half-iteration.

On ``wk_siso_mem_if`` the SISO array issues one read and one write per cycle
at most. ``stall`` comes from the memory side. In a cycle with ``stall`` high
the SISO array ignores its inputs, holds its state and its outputs do not
transfer. A read transfer (``rd_valid`` with ``stall`` low) of pair s returns
the data of positions 2s and 2s+1 of every window exactly ``SisoRdLatency``
non-stalled cycles later, with ``rd_data_valid``. Index 0 of each pair is the
even step. The returned values are the channel systematic and parity LLRs of
the half-iteration's code, the stored extrinsic that serves as a-priori input
(zero when ``apr_zero`` is set) and the other decoder's decision stored
beside it. A write transfer of pair s stores extrinsic and decision of both
steps of every window, and carries the other decoder's decision read for the
same positions for the agreement check.

Reads follow the sub-window order: sub-windows in ascending order, and inside
each the pairs in descending order. Writes come in ascending pair order. The
address generator relies on both orders to step its permutation
incrementally.

In the double-binary mode the SISO array decodes one couple per clock on the
same radix-4 datapath, and a read or write slot carries the couple at pair
offset o of every segment. ``rd_sys`` returns LA and LB, ``rd_par`` LY and LW,
``rd_apr`` the stored values of 10 and 01 and ``rd_apr11`` that of 11, all
already exchanged for odd interleaved steps by the memories. A write carries
the values of 10 and 01 in ``wr_ext``, that of 11 in ``wr_ext11`` and the A
and B decisions in ``wr_dec``, and the memories exchange them the same way.
The binary code writes zero to ``wr_ext11``.

A double-binary sub-window is 32 couples, so the slot order is the binary one
with 32 in place of 16. With P = L/2 pairs or couples per window and the
sub-window length S, read slot s belongs to sub-window w = floor(s/S) of
n(w) = min(S, P - wS) entries and reads entry wS + n(w) - 1 - (s mod S). The
table gives the timing in cycles without stall after the cycle of
``hi_start``, when the SISO array is idle at ``hi_start``.

=========================  ====================  =======================
event                      binary (S = 16)       double-binary (S = 32)
=========================  ====================  =======================
read request of slot s     3 + s                 3 + s
write of entry c           36 + c                52 + c
``hi_done``                36 + P                52 + P
=========================  ====================  =======================

Requests and writes each come one per cycle with no gap. For example the
double-binary code at K=576 with eight decoders has P = 36 and reads couples
31 down to 0 in slots 0 to 31 and couples 35 down to 32 in slots 32 to 35.

Each candidate of the add-compare-select adds a branch metric that is chosen
and registered before the recursion: the sum over the two steps of a binary
pair, or gamma(xy, Y, W) of a couple under the state relabelling of the code
definition. The loop itself is the binary one. The a-priori values of a couple
are the scaled stored values clipped to ``DbAprClip``. The output unit takes
M(xy) from the four path maxima and writes the saturated extrinsics of 10, 01
and 11 and the A and B decisions with the latency of the binary outputs. The
reversal buffer holds 32 entries per half, of which the binary code uses 16.

``log_map`` of ``wk_siso_ctl_if`` gives the job's mode with ``job_start``, and
the array holds it for the whole job, beside the code. In log-MAP mode each
state of the add-compare-select keeps the largest candidate and also forms
T of its gap to the runner-up from the six differences that the compare
already computes. Since T falls with the gap, that is the largest T over the
three losers, chosen by the winner's select. The 2-bit term goes into a
register beside the metric, and the next step adds it to its candidates
together with the branch metric, so the loop still has one carry-propagate
adder and one carry-save level. The term is zero when a recursion starts from
stored metrics. Every metric that leaves the loop gets its term added
outside the loop: the beta to the boundary storage and to the reversal
buffer, the alpha to the output unit, and the segment-end alpha of the
boundary ring, which is now taken one cycle after the last forward step from
the registered metric and term. The tail unit takes max* in its radix-2
steps. The output unit reduces each group with a fixed tree of pairwise max*
over the eight start states (the double-binary slots are wired to their
states), one tree level per stage, so it has eight stages where max-log had
six. The correction is gated to zero in max-log mode, which therefore runs
the same pipeline with the same results as before and only pays the two
clocks of fill per half-iteration. A double-binary log-MAP job clips its
symbol a-priori values to ``DbAprClipLogMap`` instead of ``DbAprClip``.

The boundary storage closes the chain of the double-binary code into a ring.
Decoder 0 starts from the alpha that the last decoder reached at couple N in
the previous iteration of the same component code, and the last sub-window of
the last decoder from the beta that decoder 0 stored for its first sub-window,
both uniform in iteration 0. The tail metric unit stays idle for a
double-binary job and ``tail_llr`` is not read.

A double-binary half-iteration takes 16 clocks more than a binary one, the
extra half sub-window of the first backward pass, which leaves it at P + 52
clocks against the P + 56 of the throughput budget. The first backward pass
does not overlap the drain of the previous half-iteration, because the
a-priori values it reads through the interleaver can be among the last
extrinsics that the previous half-iteration writes.

``wk_mem_ctl_if`` tells the memories and the address generator which buffer,
code, copy and entry the half-iteration uses, whether the a-priori value is
forced to zero (h = 0) and whether interleaved steps are serialized.
``prepare`` is a pulse that announces the next half-iteration. The other
fields already hold its set-up, and the address generator starts computing
its first routes. Iteration control sends it when it accepts a job and in the
cycle after the last write transfer of a half-iteration that may be followed
by another, so no field changes under a transfer of the running one.
``hi_start`` then comes at least three cycles after ``prepare``, which lets
the first read go ahead without a stall. If the decode stops instead, the
prepared set-up is dropped. A ``hi_start`` without a ``prepare`` before it
still works, but the address generator then stalls the array for three
cycles while it computes the first routes.

``conflict`` is a pulse for every step that the run-time detector flags, and
a flagged step is split over two cycles. A step is flagged when two of its
accesses fall on one sub-bank, or when a lane is routed to a segment other
than the one its position lies in. The detector finds the
second case by walking the positions a second time as plain numbers modulo K
and comparing their segments with the crossbar selects.

The plane read port gives the output pass two decisions of every window per
cycle.

Double-binary half-iterations (``code`` = ``CodeDoubleBinary``) keep the
step stream: a step is one couple per window, so a half-iteration has L/2
steps, and ``rd_pair`` and ``wr_pair`` name the step t of every window. Couple
c lies in segment floor(c/L') at pair offset c mod L', with A in the even and
B in the odd sub-bank, L' = K/(2 x NumSiso) (K/16 with eight decoders). A
natural step t reads pair t like a binary one. In an interleaved step the
address generator walks couples modulo N = K/2, in sub-windows of 32
couples: decoder d reads couple pi(d x L' + t), in segment (seg(pi(t)) +
P x d) mod NumSiso at pair offset pi(t) mod L'. Both accesses of a step carry
that one route, and on odd t the even access uses the odd array and the odd
access the even array, as for a binary step whose even position is odd. So
index 0 of ``rd_sys``, ``rd_apr`` (the value of 10), ``rd_oth``, ``wr_ext`` and
``wr_dec`` is member A of the step's own order and index 1 member B (the
value of 01), already exchanged on odd interleaved steps. Each extrinsic copy
has a third array for the value of 11 (``rd_apr11``, ``wr_ext11``), with one
word per pair offset like the even array, read with the step's first access,
written with the first cycle of its write, on the same route and never
exchanged. ``apr_zero`` clears it as well. Binary jobs never access it and read
it as zero. The decision arrays hold A in the even and B in the odd array, so
the plane read port gives the block bits in natural order for both codes.

For a double-binary step the detector counts the accesses of the even, odd
and value-11 arrays of every segment and checks the segment of every lane
against a plain walk of couples modulo N. A bijection never collides, so a
double-binary step is split only when the lane check fails, which a correct
walk never does, or under ``serialize``, which iteration control does not set
for the double-binary code.

A double-binary job runs through iteration control exactly like a binary one.
The job's code goes out with the job, on ``code`` of ``wk_siso_ctl_if`` and
``wk_mem_ctl_if``, and holds until the next job is accepted. L stays K/8
positions (K/2 in the two-decoder build), so a window holds L/2 couples and
the SISO array writes one couple of every window per clock, at the pair
address where a binary step pair would go. The write stream then has as many
transfers as for a binary job of the same K, and the two decisions of couple
j land on bits 2j and 2j+1. The CRC lanes, the agreement check, the stopping
rules and the output pass therefore run unchanged.

A double-binary sub-window is 32 couples, which takes 32 clocks where a binary
sub-window of 16 step pairs takes 16, so the first backward pass of every
half-iteration adds 16 clocks of fill. The allowance for one half-iteration,
from one ``hi_start`` to the next, is then K/16 + 56 clocks against K/16 + 40
for the binary code (L/2 + 56 and L/2 + 40 in general). The decoder core
testbench measures 440 clocks at K=6144 and 88 at K=512 for double-binary
six-iteration decodes, against 424 and 72 for binary ones
(``make test-deccore``), in both modes. The two output stages of log-MAP
mode, which max-log jobs pay too, took the last two clocks of margin of both
allowances. Double-binary entries are always contention-free, so
iteration control never sets ``serialize`` for a double-binary job and does
not lower its iteration limit, whatever the CF bit that comes with the entry.

The soft-output export adds a third output of the decoder core beside the
extrinsics and decisions. ``export_soft`` of ``wk_siso_ctl_if`` gives the job's
EXPORT flag with ``job_start``, and the array holds it for the job like the
mode. Note that the array takes the flag at ``job_start`` only: a
``job_start`` while the pipeline still holds outputs of the previous job would
give its last exports the new flag. Iteration control never does that, but no
assertion checks it yet.

The output unit of each decoder (``wk_siso_llr``) already sums every radix-4
path for the four groups by information bits. The export groups the same path
sums again, by the two parity bits of the step pair for the binary code and by
(Y, W) of the couple for the double-binary code, and reduces them with four
more trees of the same shape, with max* in log-MAP mode. The parity export is
the parity LLR less the channel parity LLR. The systematic export of the
binary code is sat31(La + Le), taken before the 3/4 scale and the 8-bit
saturation of the extrinsic, and that of the double-binary code is the bit
LLR of A or B from the four symbol maxima less its channel LLR. The channel
subtraction and the saturation to [-31, 31] sit in stage 8, the stage that
already saturates the extrinsics, so no stage is added and a half-iteration
still takes K/16 + 40 clocks for the binary code and K/16 + 56 for the
double-binary code, 424 and 440 at K=6144 in both modes (``make
test-deccore`` asserts them). The subtraction needs the channel systematic
LLRs at the output, so the reversal buffer entry grows from 126 to 138 bits.
The export trees hold their registers in jobs without export, so they do not
toggle there.

On ``wk_siso_mem_if`` the array offers the exports with the extrinsic writes:

=================  ==========================================================
signal             meaning
=================  ==========================================================
``exp_valid``      the extrinsic write valid, gated by the job's EXPORT flag
``exp_pair``       the step pair or couple offset, the same as ``wr_pair``
``exp_parity2``    high in interleaved half-iterations, where the exports are
                   parity-2 values, low in natural ones (systematic and
                   parity-1)
``exp_sys``        per decoder, the systematic exports of both steps
``exp_par``        per decoder, the parity exports of both steps
=================  ==========================================================

Decoder d writes segment d at its own offset, two positions per clock, the
way it reads its channel LLRs, so the exports need no crossbar. Each later
half-iteration of the same kind writes the same words again, so the area
ends up holding decoder 1's last natural half-iteration and decoder 2's
last interleaved one. This only works because every half-iteration runs to
its end: iteration control decides stops and the limit only in its settle
state after ``hi_done`` and launches the next half-iteration only from there,
and only an abort cuts a half-iteration short, which makes the job void. A
stop on decoder 2 at h is taken after the natural half-iteration h+1, so
systematic and parity-1 values come from h+1 and parity-2 values from h. The
decoder-core bench checks the half-iterations that every job started and
the export planes against the model.

Each input buffer of ``wk_llr_mem`` has an export area beside its channel
arrays, split by sub-bank parity like them. The systematic and parity-1
exports share a word, because decoder 1 writes them together, and the
parity-2 exports have their own array, because decoder 2 writes them in
other cycles and the macros have no write mask. Per buffer and parity that
is a word array of Depth x 2 x NumSiso x 6 bits (parity-1 above systematic)
and a parity-2 array of Depth x NumSiso x 6 bits. The memories take
``exp_valid`` in cycles without stall, through one register stage that also
captures the buffer, and write element 0 to the even array and element 1 to
the odd one. A read on ``wk_llr_rb_if`` of stream 0 or 1 returns the
systematic or parity-1 half of the word array, and stream 2 the parity-2
array, registered beside the channel data. Every read-back reads the export
arrays, also in a read-out that only writes a HARQ record back, which costs
power and nothing else. The arrays are never cleared, so an export word that
no job wrote reads as unknown at gate level.

The memory checker (``wk_llr_mem_chk``) asserts that an export array is
never read back and written in one cycle (``a_export_not_read_and_written``),
that a channel array is never read back in a cycle in which it is loaded or
decoded (``a_chan_readback_alone``), that the read-out reads only a buffer
that no load, decode or export uses (``a_readout_buffer_owned``), and that
exports go to the buffer being decoded, never to one being loaded
(``a_export_not_in_loading_buffer``).
