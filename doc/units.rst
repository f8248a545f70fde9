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
                              client, error routing, drain after abort
``wk_sched``                  descriptor fetch and validation, job
                              contexts, buffer ownership, watchdog
``wk_rate_recovery``          circular-buffer walk into the LLR banks
``wk_il_agen``                interleaver table, entry validation,
                              per-step bank routing, conflict detector
``wk_siso_array``             eight radix-4 max-log-MAP decoders, tail
                              metrics, boundary metric storage
``wk_llr_mem``                channel LLR ping-pong buffers, extrinsic
                              copies, crossbars
``wk_iter_ctrl``              half-iteration sequencing, CRC lanes,
                              stopping, output pass, output reorder store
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

Each client has two AXI IDs per direction. An abort or a read error retires
the ID in use until its bursts drain, late read beats on a retired ID are
dropped on arrival, and the client goes on with the other ID. One ID carries
at most 12 reads or 6 writes at once, so that a response held on an aborted
request cannot keep all sixteen read slots busy. Read bursts of 128 bytes
take about 88 cycles for a round trip at 80 cycles of memory latency, so
sixteen bursts in flight give about 0.73 beats per clock, a little under the
0.8 that the architecture's budget assumed. Loading a K=6144 rate-1/3 burst
needs about 580 beats, well inside one decode.

``wk_dma_wr_if`` is the same for writes. The client pushes the byte stream of
its request (every beat full except the last). ``done`` is a pulse once every
burst of the request has its B response, with ``done_error`` when any of them
was SLVERR or DECERR. After an error the DMA accepts and drops the rest of the
request's data, so the client can always finish its stream. After ``abort``
the DMA sends the data of bursts whose address was already issued, drops the
rest, and counts the bursts whose B response is still outstanding in the
abandoned-write count that the register block shows.

Client numbers in ``wk_pkg`` give each client its own return FIFO and AXI
IDs: reads are descriptor (0), HARQ record (1), channel LLRs (2) and encoder
payload (3), writes are completion (0), decoded output (1), HARQ record (2)
and encoder output (3).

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
old entry.

``wk_load_if``: the scheduler starts a load of one job into input buffer
``buf_sel``. ``done`` is a pulse with ``StatusOk`` or ``StatusDmaReadError``.
After ``abort`` the unit stops, lets its DMA stream drain and pulses ``done``
once idle (the status is then ignored). ``waiting`` is high while the unit
waits on its DMA stream with bursts outstanding.

The load also reads and combines the HARQ record when the job has COMBINE
set. ``done_phase`` names the phase of a read error (record read or LLR
read), and ``waiting_phase`` the stream that the unit waits on while
``waiting`` is high. ``done_discarded`` is high with ``done`` when the record
was refused.

``wk_wb_if``: the scheduler starts the write-back of a job whose decode with
HARQ set failed its CRC, from input buffer ``buf_sel``. ``released`` is a
pulse once the read-out of the buffer has ended, after which the buffer is
free for the next load. ``done`` is a pulse once the header write has its
response, with ``StatusOk`` or ``StatusDmaWriteError``. After ``abort`` the
unit writes no header, stops its read-out and pulses ``done`` only when every
record write it issued has its response, so the process interlock stays held
until then. ``waiting`` is high while the unit waits on its record writes
with bursts outstanding.

``wk_enc_if``: the scheduler starts an encode job, and the encoder holds up
to two at once, one per payload buffer. ``result_*`` is offered in start
order once the job's encoded bytes have all been written (or a transfer
failed), keyed by the job context, with ``StatusOk``, ``StatusDmaReadError``
or ``StatusDmaWriteError`` and the phase in ``result_detail``. ``slot_busy``,
``slot_ctx``, ``slot_waiting`` and ``slot_phase`` show for each payload
buffer the job it holds, whether that job waits on its own DMA stream or on
a handshake (payload read, encode or encoded output), for the scheduler's
watchdog. ``abort_valid`` stops the job of context ``abort_ctx`` wherever it
is, and ``abort_done`` pulses once the encoder no longer holds anything of
it.

``wk_dec_if``: the scheduler starts a decode of a job whose LLRs are in
buffer ``buf_sel``. ``released`` is a pulse once the decode no longer reads the
buffer, with the CRC result for the HARQ write-back decision. ``result_*``
is offered once the job's output bytes have all been written (or a write
failed), keyed by the job context. ``abort_valid`` stops the job of context
``abort_ctx`` wherever it is, and ``abort_done`` pulses once the unit no
longer holds anything of it.

When several contexts could start a load or a decode, the scheduler starts the
one whose descriptor was fetched first, and the output watchdog likewise counts
for the oldest job that waits on its output.

Decoder core
------------

The SISO array, the memories and the address generator run in lockstep on a
common step stream. ``wk_siso_ctl_if`` starts a job (``job_start`` computes
both tail betas from ``tail_llr``) and each half-iteration (``hi_start`` with
the code, the iteration index of that code and L). The SISO array pulses
``hi_done`` after the last write of the half-iteration.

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
