Formal proofs
=============

Five units carry properties that random simulation reaches only by luck: the
flop FIFO, the per-queue completion slots, the fetch arbiter, the DMA, reads
and writes, and the buffer ownership of the scheduler. We prove them with
SymbiYosys at small sizes. Each proof has a
folder under ``dv/formal`` with its sby file and a wrapper module, which
instantiates the unit, drives its inputs freely within the assumptions listed
below and holds the properties as immediate assertions. The same properties are
written again as concurrent assertions in checker modules that are bound to the
units, so they also run in simulation.

``make formal`` runs every task below, prints one line per task and fails
unless each one ends in PASS. A task that times out (1,200 s each) or cannot
run counts as a failure. ``make ci`` runs it.

Results
-------

The last column is wall-clock seconds per task from one ``make formal
FORMAL_JOBS=4`` run, four tasks side by side on a machine that other jobs
shared, and for ``wk_sched`` from a second run of its three tasks. The DMA
tasks were run again after the soft-output client and the stop at the first
error response were added, two or three side by side (``make -j3
formal-task-dma_wr.client_one`` and so on) on a machine that other jobs
shared, and their times are from that run. The
proofs of the FIFO, the completion slots and the arbiter are unbounded.
Those of the DMA and the
scheduler are bounded: they show that no property fails within the given
number of clock steps after reset, and nothing beyond. The reachability tasks
(cover mode) show that the interesting states are reached within the given
number of steps, which guards against a proof that passes only because its
assumptions exclude those states.

.. list-table::
   :header-rows: 1

   * - property
     - unit
     - size
     - engine
     - depth
     - result
     - s
   * - no token lost, duplicated or invented, order kept, count matches
       contents, no push taken when full
     - ``wk_fifo``
     - Depth 2, Width 3
     - PDR
     - unbounded
     - pass
     - 3
   * - same
     - ``wk_fifo``
     - Depth 4, Width 3
     - PDR
     - unbounded
     - pass
     - 22
   * - reachability: refused push, flush with tokens inside, second token out
     - ``wk_fifo``
     - Depth 2 and 4
     - BMC, yices
     - 16 steps
     - pass
     - 4
   * - records leave in ring order, one record per reserved slot, none
       duplicated, in-flight count matches
     - ``wk_cpl_slots``
     - 4 queues, 2 slots each
     - k-induction, yices
     - unbounded (k = 4)
     - pass
     - 4
   * - same
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, yices
     - unbounded (k = 4)
     - pass
     - 16
   * - same, with indices from descriptor rings of 2 to 4096 entries
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, bitwuzla
     - unbounded (k = 4)
     - pass
     - 26
   * - reachability: full queue retired, record of a younger job first
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - BMC, yices
     - 20 steps
     - pass
     - 3
   * - offer only to a queue that was eligible, strict queues first in index
       order, offer and payload held until taken, wait of a shared queue
       bounded, no idle cycle while a queue is eligible and the scheduler
       is ready
     - ``wk_queue_arb``
     - 4 queues, weights 0 to 3
     - PDR
     - unbounded
     - pass
     - 16
   * - reachability: wait bound of 9 offers reached, strict queue 3 served
     - ``wk_queue_arb``
     - 4 queues, weights 0 to 3
     - BMC, yices
     - 32 steps
     - pass
     - 2
   * - no new read burst on an ID while a burst of an earlier request is out
       on it, at most 3 of the 4 read bursts held by clients other than the
       descriptor fetch, every byte delivered is the next byte of the
       client's own request (none lost, repeated, reordered or taken from
       another request or client), byte count and last flag in place, an
       error only after an error beat of the same request
     - ``wk_dma``
     - LLR client alone, reduced sizes below
     - BMC, ABC bmc3
     - 16 steps
     - pass
     - 42
   * - same
     - ``wk_dma``
     - descriptor and LLR clients
     - BMC, ABC bmc3
     - 13 steps
     - pass
     - 64
   * - reachability: burst on the second ID while the first drains, late
       beat of an aborted request dropped (also as an error beat), error
       delivered, request of two bursts done, both clients delivering in one
       cycle, request done while a burst of an aborted one is still out,
       descriptor burst issued while the LLR client holds 3 (step 8)
     - ``wk_dma``
     - descriptor and LLR clients
     - BMC, yices
     - 30 steps (all reached by step 13)
     - pass
     - 18
   * - no new write burst on an ID while a burst of an earlier request is out
       on it, no more bursts out than the table holds, at most 3 of the 4
       write bursts held by clients other than the completion writes, every
       burst the next beats of its own request (in order, inside the
       request, never across a 2-beat block), W beats in AW order with the
       last flag in place, strobes exactly the request's bytes
     - ``wk_dma``
     - decoded-output client alone, reduced sizes below
     - BMC, ABC bmc3
     - 12 steps
     - pass
     - 47
   * - ``done`` only for a live request once every burst has its B response
       and the stream is in or stopped, and without an error or a stop only
       once every byte went out on AW, ``done_error`` exactly when a response
       of the request's own bursts failed, ``error`` from the second cycle
       after the first failed response of the request until ``done``, no
       burst of a request on AW from the second cycle after its first failed
       response or from the cycle after a ``stop``, ``axi_beat`` exactly for
       a B response of the client's current request
     - ``wk_dma``
     - decoded-output client alone, ``stop`` free
     - BMC, ABC bmc3
     - 17 steps
     - pass
     - 54
   * - the watched byte (any position of any request, any value) reaches W
       at its own address with its value
     - ``wk_dma``
     - decoded-output client alone
     - BMC, ABC bmc3
     - 13 steps
     - pass
     - 72
   * - bursts and strobes as above
     - ``wk_dma``
     - completion and decoded-output clients
     - BMC, ABC bmc3
     - 11 steps
     - pass
     - 76
   * - client flags as above
     - ``wk_dma``
     - completion and decoded-output clients
     - BMC, ABC bmc3
     - 13 steps
     - pass
     - 101
   * - bursts and strobes as above
     - ``wk_dma``
     - decoded-output and soft-output clients
     - BMC, ABC bmc3
     - 11 steps
     - pass
     - 71
   * - client flags as above
     - ``wk_dma``
     - decoded-output and soft-output clients
     - BMC, ABC bmc3
     - 13 steps
     - pass
     - 86
   * - reachability: abandoned count above zero, W beat and B response
       (also failed) of an aborted request, burst on the second ID while the
       first drains, request done with an error, request done after a stop
       with a burst issued, error flag raised while a burst is still out,
       request of two bursts done,
       request done while a burst of an aborted one is still out, both
       clients done in one cycle, watched byte on W at a nonzero lane,
       completion burst issued while the output client holds 3 (step 10)
     - ``wk_dma``
     - completion and decoded-output clients
     - BMC, yices
     - 30 steps (all reached by step 11)
     - pass
     - 14
   * - one owner per input buffer, freed exactly once per owner, units only
       on the owner's buffer, a buffer in write-back neither loaded nor
       decoded until its read-out ends, a context kept while a unit holds its
       job, encoder payload buffers one context each, process interlock
     - ``wk_sched``
     - 4 contexts, short fetch
     - BMC, ABC bmc3
     - 15 steps
     - pass
     - 31
   * - same
     - ``wk_sched``
     - 4 contexts, real fetch
     - BMC, ABC bmc3
     - 22 steps
     - pass
     - 29
   * - reachability: both buffers owned, a buffer given to a second owner,
       read-out of one buffer while the other loads and while it decodes, a
       buffer given again after its read-out, two jobs of one PID with a
       flag where the younger waits in staging (also with a load offered),
       both payload buffers busy (also during a load)
     - ``wk_sched``
     - 4 contexts, short fetch
     - BMC, yices
     - 30 steps (all reached by step 14)
     - pass
     - 16

The k-induction proofs of the completion slots carry auxiliary invariants that
tie the slot pointers, reserved and full bits, stored indices and stored tags
to the reference state. They are checked like every other assertion.

The bounds of the DMA proofs are set by run time, which grows about threefold
with every step. The deepest cover trace needs 13 steps: a request, its abort,
the next request on the other ID, a late beat of the first dropped and the
second delivered in full while a burst of the first is still out. The
one-client bound of 16 steps reaches that case. The two-client bound of 13
steps ends one step short of it, so with two clients it is checked only in
simulation. A fault that shows only after five or more beats have queued
behind a held client, such as an overfilled FIFO output stage, lies beyond
both bounds and is left to the simulation harness below.

The write proofs are split three ways because one task holding every write
property reached only 10 steps in five minutes. The bus tasks check the AW and
W channels with free client data, the client tasks check ``done``,
``done_error``, ``error``, ``axi_beat`` and the stop at the first error
response or at a ``stop``, with free data, and the data task checks one
watched byte. Each bound is the deepest that finished within five minutes on
one core before ``stop`` was added, and the soft tasks take the bounds of the
two-client tasks. The first
W beat can appear at step 7 and a one-burst request can be done at step 10. A
request done while a burst of an aborted one is still out took 13 steps before
``stop`` was added and now takes 8, because the new request on the other ID
can end with a stop instead of its last beat. The deepest cover trace, a
request of two bursts done, needs 11 steps. The bounds allow four to six W
beats (bus) or a few beats of one unaligned request (data), so a fault that
needs a longer stream or several bursts queued in the write buffer is left to
the simulation harness.

We checked that the write tasks are not vacuous by running them on copies of
the RTL with one planted fault each. Every fault below failed its task at the
step given.

.. list-table::
   :header-rows: 1

   * - fault in the copy
     - task
     - failed at
   * - a new request always takes ID slot 0, even while it is retired
     - bus_one (``aw_fresh``)
     - step 8
   * - the last strobe mask one lane short
     - bus_one (strobes)
     - step 6
   * - B responses routed to the client with the other low ID bit
     - client_two (``axi_beat``)
     - step 8
   * - ``done`` without waiting for the B responses
     - client_one (``done``)
     - step 6
   * - the carried bytes of an unaligned request shifted by one lane
     - data_one
     - step 6
   * - an error response of the other (retired) ID kills the request
     - client_two (``done``)
     - step 10
   * - a burst still granted in the cycle of the request's first error
       response
     - client_one (``aw_unhalted``)
     - step 9
   * - a ``stop`` that leaves the queued bursts to be issued
     - client_one (``aw_unhalted``)
     - step 5

The first six faults, and one that ends each W burst a beat late, each fail
the SVA harness below in the second simulator. The last two were planted in
``make test-dma`` as well (the first one with the hold-back on a stop removed
too), and ``wk_dma_wr_checker`` failed on seed 1 each time.

DMA proofs at reduced sizes
---------------------------

The DMA has no size parameters of its own, because every width comes from the
package. ``make formal`` therefore writes a copy of the package into the build
folder with six constants changed and the DMA tasks read that copy with the
unchanged RTL of ``wk_dma`` and its clients. The rule fails when any of the
six lines is missing from the package.

.. list-table::
   :header-rows: 1

   * - constant
     - product
     - proof
   * - ``AxiDataWidth``
     - 256
     - 32
   * - ``AddrWidth``
     - 48
     - 16
   * - ``XferLenWidth``
     - 24
     - 8
   * - ``MaxBurstBeats``
     - 4
     - 2
   * - ``MaxReadsOutstanding``
     - 16
     - 4
   * - ``MaxWritesOutstanding``
     - 8
     - 4

At these sizes a beat has four byte lanes, a burst ends at every 8-byte block,
an ID may hold two bursts, the clients other than the descriptor fetch or the
completion writes may hold 3 of the 4 bursts of their direction, and the
return FIFOs hold 8 beats. One client on its two IDs can therefore reach the
shared limit, which the one-client tasks check as well. The reduction
leaves out the realignment across 32 byte lanes, the 128-byte burst cut,
IDs with more than two bursts and return FIFOs deeper than 8 beats. The read
tasks tie the write clients off and the write tasks tie the read clients off,
so no task has reads and writes at once. The write tasks drive the completion
and decoded-output clients, and the soft tasks the decoded-output and
soft-output clients, which puts IDs 8 and 9 and the fifth requester of the AW
arbiter in the proof. The HARQ record and encoder-output write clients are the
same module and stay idle. The ``stop`` input of every driven write client is
free in every write task. The record and payload read clients stay
idle too. They are the same module with the FIFO depths of the LLR and
descriptor clients, but the AR arbitration among more than two clients is not
covered either.

The write tasks read the same package copy and further limit requests to 1
to 16 bytes in the lowest 64 bytes of the address space. The limit on
addresses took the bus tasks from 10 to 12 steps. It leaves out carries of
the beat address above bit 5, which the simulation harness exercises over
4,096 bytes at full size.

Scheduler proofs
----------------

The scheduler proofs check the ownership rules of the units description
(Units and their interfaces, Scheduler) on ``wk_sched`` with its own
sub-modules. Each run reads a copy of the package with three constants
changed, which ``make formal`` writes into the build folder like the DMA
copy.

.. list-table::
   :header-rows: 1

   * - constant
     - product
     - proof
   * - ``NumCtx``
     - 8
     - 4
   * - ``CtxWidth``
     - 3
     - 2
   * - ``WdogWidth``
     - 16
     - 4

The properties read the design's own state (context states, buffer states,
which context holds which buffer, the abort and read-out flags, whether a
read-out writes the record, and the jobs' opcode, COMBINE, HARQ, EXPORT and
PID) and the ghost state of
``wk_sched_own_track``. The track follows the unit handshakes alone. It
records the owner of a buffer from the load offer until the buffer is next
free, and which buffer and context rate recovery, the decoder and the
soft-buffer manager work on, from each taken start to its ``done``, its
release, result or abort completion, or the end of the read-out. It also
records which contexts the encoder holds, from the taken start to the result
or the abort completion. The checker ``wk_sched_own_sva`` holds the properties
below, and the proof wrapper holds the same ones as immediate assertions.

.. list-table::
   :header-rows: 1

   * - property
     - assertions
   * - At most one context holds a buffer, and a free buffer has none. The
       owner named at the load offer holds the buffer until it is free.
     - ``a_own_one``, ``a_own_holder``, ``a_own_grant``
   * - A buffer is freed exactly once per owner. It gets no new owner before
       it is free, and it leaves FREE only through a load offer.
     - ``a_free_before_grant``, ``a_taken_by_grant``
   * - No unit works on a free buffer, and every load, decode and read-out
       works on the buffer of its own job, in the buffer state that belongs
       to it.
     - ``a_free_idle``, ``a_load_owner``, ``a_decode_owner``,
       ``a_decode_offer``, ``a_wb_readout``, ``a_wb_offer``
   * - A buffer in write-back, or with a read-out that has not ended, is
       neither offered to nor used by a load or a decode.
     - ``a_wb_hold``
   * - A read-out writes the record, the soft output or both, and the record
       only for a job with HARQ. While a read-out is due or running, the buffer
       its job holds is in write-back, the read-out ends holding no buffer, and
       only a read-out that writes the record keeps its process held after a
       stop.
     - ``a_readout_due``, ``a_readout_owner``, ``a_readout_ends_free``,
       ``a_soft_no_hold``
   * - A context is neither freed nor refetched while rate recovery, the
       decoder or the soft-buffer manager holds its job.
     - ``a_ctx_held``
   * - The encoder holds at most two contexts, each in the encode state, no
       context is offered to it twice, and no two busy payload buffers name
       the same context.
     - ``a_enc_held``, ``a_enc_offer``, ``a_enc_two``, ``a_slot_ctx``,
       ``a_slot_one``
   * - No two contexts with COMBINE or HARQ set and the same PID are past
       staging at once. A context is past staging in the load, ready,
       decode, output and write-back states, and while an aborted load or
       decode, a due or running read-out that writes the record, held record
       writes of a stopped read-out, or a unit in the track still holds its
       job. An export job whose decode result is in and whose read-out writes
       the soft output alone, or whose read-out has ended its record part, is
       not past staging, because the interlock does not wait for a soft
       output. The scheduler keeps a read-out's record part open from its
       start to the end that the soft-buffer manager reports, and closed
       after it (the harness reports that end once, at any time up to the
       read-out's end).
     - ``a_interlock_pair``, ``a_record_open``, ``a_record_closed``

The descriptor fetch takes ten cycles per descriptor, so the real fetch
stages a second job only after about twenty steps. A reachability run with
the real fetch hit none of the goals of the table of results by step 21 and
only the younger job of one PID waiting in staging at step 22, where we
stopped it. The short tasks therefore replace ``wk_sched_fetch`` by
``wk_sched_fetch_stub.sv``. The stub takes one fetch at a time into the
context that the scheduler reserved, like the real fetch, and ends it after
one or more cycles with a staged job, a record or a drop. The job is a decode
or an encode with any COMBINE, HARQ and EXPORT bits and a PID of 0 or 1, and
these bits are set on a staged job only for a decode, as validation demands.
Besides these fields, the scheduler's control reads only a job's queue and
context. So, up to the two PID values, every sequence of fetch outcomes of
the real unit is one of the stub's, and the short tasks check the rest of the
scheduler against more behaviour, not less. With the stub, every
reachability goal is hit by step 14, so the 15-step bound covers the first
instance of each, and no more. The two goals of the soft-output export, a
read-out that writes both the record and the soft output and a load of a
job of the same process while a read-out writes the soft output alone, are
hit at steps 11 and 12. ``bmc_full`` keeps the real fetch and checks
the same properties for the first 22 steps, which guards the real fetch's
hand-over to the context logic rather than the buffer rules.

We checked that ``bmc_short`` is not vacuous by running it on copies of
``wk_sched.sv`` with one planted fault each. Every fault below failed the task
at the step given.

.. list-table::
   :header-rows: 1

   * - fault in the copy
     - failed
     - at
   * - the end of a decoder abort frees the job's buffer even in write-back
     - ``a_free_idle``, ``a_wb_readout``
     - step 14
   * - a running write-back no longer holds the process interlock
     - ``a_interlock_pair``
     - step 13
   * - a load may start into a buffer that is not free
     - ``a_own_one``, ``a_own_grant``, ``a_free_before_grant``
     - step 11

What is assumed
---------------

wk_fifo
  Two distinct symbolic values mark two tokens. Each is pushed at most once
  between two resets or flushes, and the second only after the first. All
  other data, pushes, pops, flushes and resets are free. A push in the cycle
  of a flush or reset is dropped with the contents, and a token popped after
  that counts as invented.

wk_cpl_slots
  Jobs are numbered per queue in fetch order and a record carries its job
  number as tag. A queue reserves a slot only while it has fewer than four
  jobs in flight. The scheduler hands over one record per job in flight, in
  any order, with the ring index of that job. The writer retires a queue only
  when its head is full. A queue reset (``drop``) never meets a record in the
  arrival stage of that queue, nor a reservation or retire of it. Two ring
  index models are proved. In the first, a new job may take any index that no
  job in flight of its queue holds. In the second, indices come from a
  descriptor ring of any size from 2 to 4096, and a queue fetches only while
  it has fewer jobs in flight than ring entries, as the register block does.
  Without that cap, a ring of two or three entries lets two jobs in flight
  share an index. Bounded model checking then finds such a pair after four
  cycles and a record stored in the wrong slot after six.

wk_dma reads
  Reset is asserted in the first cycle only. A driven client may present a
  request of 1 to 32 bytes at any address in any cycle, at most one client
  per cycle, and may abort or hold ``dat_ready`` low at any time. The AXI
  responder keeps a table of up to four bursts in AR order. It may accept or
  refuse an AR, return the next beat of any burst with no older burst on the
  same ID, so IDs interleave freely, hold beats back for any time and answer
  any beat with SLVERR. Every request takes a 3-bit tag, and the responder
  fills each byte with the tag of its burst's request and five bits of its
  address, from the bit below the beat number up (bits 5 to 1 here, 8 to 4
  at full size). Within a request that spans fewer than 16 beats those bits
  differ between any two beats, so a beat that is lost, repeated or moved
  changes what the client receives. Bytes are told apart only in aligned
  halves of a beat, so a swap of two bytes within such a half would go
  unseen. A tag is reused only when no client, burst or pending AR
  holds it, so a late beat of an aborted request never matches the bytes of
  the next one.

wk_dma writes
  Reset is asserted in the first cycle only. A driven client may present a
  request of 1 to 16 bytes at any address in the lowest 64 bytes in any
  cycle, at most one client per cycle, may abort at any time and may offer
  its next beat or hold it back in any cycle. A beat carries 4 bytes, or the
  remainder with ``dat_last`` on the last one. The AXI responder keeps a
  table of the bursts whose address has appeared on AW, in AW order. It may
  take or refuse an AW or a W beat in any cycle, and it answers any burst
  whose address and last W beat have both been taken and that has no older
  burst on its ID, so responses of different IDs come back in any order. It
  may hold responses back for any time and answer any of them with SLVERR or
  DECERR. Every request takes a 3-bit tag, and a tag is reused only when no
  client or outstanding burst holds it. For the data task the client's bytes
  are free except one. A request picked at random is watched, along with
  one of its byte positions and a byte value, all fixed at reset, and the
  client offers that value at that position. Its tag is never handed out
  again in the trace. Because position and value are free, the task covers
  every byte of every request.

wk_sched
  Reset is asserted in the first cycle only. The units around the scheduler
  are models that keep their side of each handshake as the units description
  (Job path) states it and answer freely otherwise, with any delay:

  - The register block offers any queue that is not in reset, and holds
    ``qreset_req`` of a queue high until ``qreset_done`` of that queue.
    ``cpl.ready``, the watchdog limit (0 to 15, 0 turns the windows off) and
    whether the soft-buffer stride allows COMBINE and HARQ are free.
  - In ``bmc_full`` the descriptor stream returns beats only for the open
    request and none after its abort. Each beat is full, the second one is
    the last, and an error beat ends the stream at once. Only the opcode,
    COMBINE, HARQ and the low PID bit of a descriptor are free. The other
    fields describe one valid job of K = 256 and E = 512, so a descriptor
    fails validation only on its opcode or its flags. A table lookup answers
    one cycle after its index, with free OK and CF bits.
  - Rate recovery takes a start only when idle and pulses ``done`` once per
    taken start, with OK or a read error, also after an abort.
  - The decoder holds up to two jobs. It takes a start only when every job it
    holds has released its buffer and no abort is open. Each job releases its
    buffer at most once and ends with one result (OK, CRC_FAIL or a write
    error), or with the completion of an abort of its context. A result may
    come without a release. Its output wait may name any job it holds.
  - The soft-buffer manager takes one write-back at a time, pulses
    ``released`` at most once and ``done`` once per taken start (OK or a
    write error), also after an abort.
  - The encoder holds up to two jobs, one per payload buffer, takes a start
    only with a buffer free and no abort open, returns results in any order
    (OK, a read error or a write error) and ends the job of an aborted
    context at the abort completion. Its payload buffer view follows the
    jobs it holds.

  Results, detail codes, CRC remainders, half-iteration counts and addresses
  are constants, because no property reads them.

wk_queue_arb
  Eligibility, strict bits, weights (0 to 3 in this proof), payloads and the
  scheduler's ready are free. The wait of a shared queue counts offers to
  other queues made while it stayed eligible and shared and no strict queue
  was eligible, and it must stay at or below 3 x the largest weight (9 here).
  Because an offer also follows every idle cycle in which a queue is
  eligible and the scheduler is ready, a scheduler that takes every offer in
  bounded time gives such a queue its offer in bounded time. Strict queues
  are served lowest index first, so a higher strict queue can wait for as
  long as a lower one stays eligible, as the interface specification intends.

Simulation of the checkers
--------------------------

``make test-formal-sva`` builds ``tb_formal_sva`` with Verilator and runs
100,000 cycles of random stimulus: the FIFO at Depth 2 and 4 with the marked
values 5 and 10, the completion slots with rings of 2 to 12 entries (some at
4096), the arbiter with weights up to 4, so its checker is bound with a
largest weight of 4, and the full-size DMA. The DMA runs with the responder
and request rules of its proof, with reads of up to 256 bytes (9 beats) on all
four read clients, so a return FIFO fills up to 9 beats while its client holds
``dat_ready`` low. Its checker is bound to every ``wk_dma`` of this build
only, because it relies on the responder's byte contents.

The DMA also runs a second time with its write clients driven and its read
clients idle. All five write clients take requests of 1 to 256 bytes at any
alignment in 4,096 bytes, offer their beats at a random rate and abort now and
then. The responder of the write proof stalls AW, W and B at random, answers
IDs in any order, fails one response in 80 with SLVERR or DECERR and
sometimes holds every response back for 20 to 400 cycles. Each client byte
is the low eight bits of its address with the request's tag folded into the
top three, so the bytes of one request all differ, and every strobed W byte
is checked against the request that owns its burst. The write checker
(``wk_dma_wr_sva``) holds the properties of all five write tasks in one
module, with ``a_wr_bytes`` for the data, and is bound to every ``wk_dma`` of
this build. The read and write checkers also hold the kept burst of their
direction (``a_rd_kept``, ``a_wr_kept``): the clients other than the
descriptor fetch hold at most 15 reads, and those other than the completion
writes at most 7 writes. The read responder of this harness takes 4 bursts
at most, so ``a_rd_kept`` cannot fail here. The read limit is reached in the
read proofs at their reduced sizes and in ``make test-dma``, whose bound
``wk_dma_budget_checker`` holds both limits at full size. The FIFO checker is
now bound to the FIFO harness only, because its marked values would be pushed
more than once by the write traffic of the DMA's own FIFOs.

The run fails unless every checker saw its events: tokens delivered, refused
pushes, flushes with tokens inside, records out of order, queue resets, full
queues, offers to every queue, strict queues served over shared ones, and for
the DMA 10,000 beats delivered and more than 100 each of late beats dropped,
bursts issued beside a draining ID, two-burst requests done and error beats
delivered. For the DMA writes it must see 10,000 W beats, 1,000 requests
done, more than 100 each of requests done with an error, two-burst requests
done, W beats and responses of aborted requests and bursts issued beside a
draining ID, and more than 10 requests done while a burst of an aborted one
was still out. It takes a few seconds after a build of about a minute. The
same harness runs in the second simulator, as described in ``tools/``.

The harness holds ``stop`` low on every write client, so there the stop
properties of ``wk_dma_wr_sva`` see errors only. The same rules are written
again in ``wk_dma_wr_checker``, which ``dv/dma/wk_dma_bind.sv`` binds to each
of the five write clients of every ``wk_dma`` in ``make test-dma``, the
encoder bench and the top-level runs: one ID per request, no new AW burst of
a request from the second cycle after its first failed response or from the
cycle after a ``stop``, ``error`` in step with the responses, and ``done``
only with no burst of the request outstanding, after its last beat or a
``stop``, and with ``done_error`` exactly when a response failed. In ``make
test-dma`` every write client stops and fails responses, both in its random
traffic and in directed cases.

One run of ``make test-formal-sva`` with the five write clients and the stop
at the first error response counted 40,124 W beats, 6,776 requests done, 188
of them with an error and 4,763 of two bursts, 1,692 W beats and 2,110
responses of aborted requests, 1,096 bursts beside a draining ID and 88
requests done beside one. It also counted 13 completion bursts issued while
the other write clients held 7, which the run reports but does not require.
The second simulator (seed 1, its make target in ``tools/``) counted 43,027,
7,239, 185, 5,131, 1,877, 2,164, 1,155, 96 and 13.

``wk_sched_own_sva`` is bound to ``wk_sched`` instead, through
``dv/sched/wk_sched_bind.sv``, so it runs in the scheduler's unit bench
(``make test-sched``), in every top-level run and in the top-level runs of
the second simulator, against the real units or the unit bench's models. There the encoder may free a
payload buffer before it pulses ``abort_done``, so the checker does not ask
that every context the encoder holds still sits in a payload buffer.

Not proved
----------

The scheduler proofs are bounded, at 15 steps with the short fetch and 22
with the real one. A fault that needs a longer history, such as a buffer
freed late in a third tenure or an interlock slip after several aborts, lies
beyond them and is left to the checkers bound in simulation. Neither
k-induction nor PDR closed them. Induction at depth 6 fails on the encode
context assertions, because no auxiliary invariants yet tie the unit models, the
track and the scheduler's abort state together. PDR had proved two of the
assertions after four minutes with the short fetch and seven with the real
one. The scheduler proofs run at four contexts only.

The DMA proofs are bounded and run at the reduced sizes above. Reads and
writes are proved separately. The abandoned-write count (``wr_abandoned``)
and the client's ``abandoned`` and ``busy`` flags have no property, and the
write checkers see only that the abandoned count leaves zero.

The kept bursts are proved at the reduced sizes only, where 3 of 4 bursts
are shared. The held-response window of the completion writer has no proof.
Its assertions in ``wk_regs_queues_checker`` run in ``make test-regs`` and in
every top-level run.

Liveness is not proved for any unit. A write request that never completes
passes every DMA task as long as nothing wrong reaches the bus or the client,
and a buffer that is never freed passes every scheduler task.
