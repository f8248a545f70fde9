Formal proofs
=============

Three small units carry properties that random simulation reaches only by
luck: the flop FIFO, the per-queue completion slots and the fetch arbiter. We
prove them with SymbiYosys at small sizes. Each proof has a folder under
``dv/formal`` with its sby file and a wrapper module, which instantiates the
unit, drives its inputs freely within the assumptions listed below and holds
the properties as immediate assertions. The same properties are written again
as concurrent assertions in checker modules that are bound to the units, so
they also run in simulation.

``make formal`` runs every task below, prints one line per task and fails
unless each one ends in PASS. A task that times out (600 s each) or cannot
run counts as a failure. ``make ci`` runs it.

Results
-------

All rows come from one ``make formal`` run, which runs the tasks one after
another. The last column is wall-clock seconds per task. Every proof is
unbounded, and the reachability tasks (cover mode) show that the interesting
states are reached within the given number of steps, which guards against a
proof that passes only because its assumptions exclude those states.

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
     - 21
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
     - 4
   * - same
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, yices
     - unbounded (k = 4)
     - pass
     - 12
   * - same, with indices from descriptor rings of 2 to 4096 entries
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - k-induction, bitwuzla
     - unbounded (k = 4)
     - pass
     - 27
   * - reachability: full queue retired, record of a younger job first
     - ``wk_cpl_slots``
     - 4 queues, 4 slots each
     - BMC, yices
     - 20 steps
     - pass
     - 4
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

The k-induction proofs of the completion slots carry auxiliary invariants that
tie the slot pointers, reserved and full bits, stored indices and stored tags
to the reference state. They are checked like every other assertion.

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
4096) and the arbiter with weights up to 4, so its checker is bound with a
largest weight of 4. The run fails unless every checker saw its events
(tokens delivered, refused pushes, flushes with tokens inside, records out of
order, queue resets, full queues, offers to every queue, strict queues served
over shared ones). It takes under a second after a build of about 20 s. The
same harness runs in the second simulator, as described in ``tools/``.

Not proved
----------

Buffer ownership in the scheduler and read ID retirement in the DMA have no
proof yet. The scheduler was still changing while these proofs were written,
and the DMA read client has not been attempted.
