Formal proofs
=============

Four units carry properties that random simulation reaches only by luck: the
flop FIFO, the per-queue completion slots, the fetch arbiter and the read side
of the DMA. We prove them with SymbiYosys at small sizes. Each proof has a
folder under ``dv/formal`` with its sby file and a wrapper module, which
instantiates the unit, drives its inputs freely within the assumptions listed
below and holds the properties as immediate assertions. The same properties are
written again as concurrent assertions in checker modules that are bound to the
units, so they also run in simulation.

``make formal`` runs every task below, prints one line per task and fails
unless each one ends in PASS. A task that times out (600 s each) or cannot
run counts as a failure. ``make ci`` runs it.

Results
-------

All rows come from one ``make formal`` run, which runs the tasks one after
another. The last column is wall-clock seconds per task. The proofs of the
FIFO, the completion slots and the arbiter are unbounded. Those of the DMA are
bounded: they show that no property fails within the given number of clock
steps after reset, and nothing beyond. The reachability tasks (cover mode)
show that the interesting states are reached within the given number of steps,
which guards against a proof that passes only because its assumptions exclude
those states.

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
     - 1
   * - same
     - ``wk_fifo``
     - Depth 4, Width 3
     - PDR
     - unbounded
     - pass
     - 14
   * - reachability: refused push, flush with tokens inside, second token out
     - ``wk_fifo``
     - Depth 2 and 4
     - BMC, yices
     - 16 steps
     - pass
     - 2
   * - records leave in ring order, one record per reserved slot, none
       duplicated, in-flight count matches
     - ``wk_cpl_slots``
     - 4 queues, 2 slots each
     - k-induction, yices
     - unbounded (k = 4)
     - pass
     - 3
   * - same
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, yices
     - unbounded (k = 4)
     - pass
     - 10
   * - same, with indices from descriptor rings of 2 to 4096 entries
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, bitwuzla
     - unbounded (k = 4)
     - pass
     - 20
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
     - 10
   * - reachability: wait bound of 9 offers reached, strict queue 3 served
     - ``wk_queue_arb``
     - 4 queues, weights 0 to 3
     - BMC, yices
     - 32 steps
     - pass
     - 1
   * - no new read burst on an ID while a burst of an earlier request is out
       on it, every byte delivered is the next byte of the client's own
       request (none lost, repeated, reordered or taken from another request
       or client), byte count and last flag in place, an error only after an
       error beat of the same request
     - ``wk_dma``
     - LLR client alone, reduced sizes below
     - BMC, ABC bmc3
     - 16 steps
     - pass
     - 94
   * - same
     - ``wk_dma``
     - descriptor and LLR clients
     - BMC, ABC bmc3
     - 13 steps
     - pass
     - 126
   * - reachability: burst on the second ID while the first drains, late
       beat of an aborted request dropped (also as an error beat), error
       delivered, request of two bursts done, both clients delivering in one
       cycle, request done while a burst of an aborted one is still out
     - ``wk_dma``
     - descriptor and LLR clients
     - BMC, yices
     - 30 steps (all reached by step 13)
     - pass
     - 39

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
an ID may hold two bursts, and the return FIFOs hold 8 beats. The reduction
leaves out the realignment across 32 byte lanes, the 128-byte burst cut,
IDs with more than two bursts and return FIFOs deeper than 8 beats. The write
clients are tied off, so write ID retirement, the W order and the abandoned
count are not covered. The record and payload read clients stay idle. They are
the same module with the FIFO depths of the LLR and descriptor clients, but
the AR arbitration among more than two clients is not covered either.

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

wk_dma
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

The run fails unless every checker saw its events: tokens delivered, refused
pushes, flushes with tokens inside, records out of order, queue resets, full
queues, offers to every queue, strict queues served over shared ones, and for
the DMA 10,000 beats delivered and more than 100 each of late beats dropped,
bursts issued beside a draining ID, two-burst requests done and error beats
delivered. It takes a few seconds after a build of about a minute. The same
harness runs in the second simulator, as described in ``tools/``.

Not proved
----------

Buffer ownership in the scheduler has no proof yet, because the scheduler was
still changing while these proofs were written. The DMA proofs are bounded
and cover reads only, at the sizes above. Liveness is not proved for any
unit: a DMA request that never completes passes every DMA task as long as
nothing wrong is delivered.
