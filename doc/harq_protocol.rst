HARQ record protocol
====================

The soft buffers of the 256 HARQ processes live in system memory, and the
block reads, combines and writes them back while other jobs run. Two small
Murphi models check the rules of that protocol. ``make model`` builds and runs
both (Rumur, C compiled with ``-O2 -mcx16``), and fails unless both end with
no error. It is not part of CI. In ``make model`` the message model explores
about 1.2 million states and the pipeline model about 77,000 states with its
liveness check, in under four minutes together.

Message model
-------------

``dv/protocol/harq_messages.m`` treats every record access as a message to
memory and its response. Three jobs run: two of process 0 (the second either
a retransmission of the first packet or a new packet, with or without
combining) and one of process 1. Memory starts with no record, a stale record
of an older packet, or a torn one. Every request can get an OKAY or an error
response, and a queue reset can stop any job at any point, after which its
issued requests still complete and their responses are discarded. A response
that the receiving job does not expect in its state is an error.

The record is modelled by the packet and version that its header was computed
over and the packet and version of its payload. Versions are unique per
write, which stands for the CRC-32 telling any two record contents apart. The
model checks that:

- a combining job only ever combines LLRs of its own packet,
- no record is read while a write of the same process is on the wire,
- every message goes to the process that its job belongs to,
- nothing deadlocks (every state can step on until all jobs are finished and
  all messages answered).

Pipeline model
--------------

``dv/protocol/job_pipeline.m`` steps the scheduler one clock per rule: two
staging slots, the two input buffers with their ownership states, the rate
recovery unit shared by loads and write-back read-outs (read-out first), the
decoder, the encoder, the HARQ interlock and the per-queue completion order.
Four jobs on two queues are fetched in any interleaving. Each unit may take
one or more clocks, a load may fail, and a decode may pass or fail. It checks
that each buffer has one owner in a legal state, that no job owns two buffers,
that completions leave each queue in order, that two HARQ jobs of one process
never hold buffers at once and take the loader in fetch order, and that from
every reachable state all jobs can still complete.

What the models leave out
-------------------------

The models use the smallest sizes at which requests collide: two processes,
three or four jobs, two queues, one outstanding record request per job. They
do not model LLR values, the CRC arithmetic (it is the version check
described above), AXI IDs and burst splitting, watchdog timing, encode jobs
beyond their use of a staging slot, or a queue reset in the pipeline model
(the message model covers resets). The pipeline model does not include the
record header read, which the message model covers.

Neither model includes the soft-output export of release 1.3. A job that exports
and writes its record back releases the interlock at the end of the record
part of its read-out, while its soft output may still be on the wire
(interface specification, Soft-output export). That release is checked by the
interlock properties of the scheduler's formal tasks (``make formal``) and by
se_interlock in ``make test-top``, not by the models.

Findings and rules
------------------

Each rule below was needed for the models to pass, and is part of the
interface specification. The right column gives the counterexample that a
model finds without the rule. These variants are not part of ``make model``,
which checks the rules as they stand.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - rule
     - what the models showed without it
   * - The interlock holds a younger job of the same process while it is
       staged, before it takes a buffer or the loader.
     - With the interlock inside the loader (the younger job takes a buffer
       and the loader, then waits), the pipeline model finds two jobs of one
       process holding buffers at once and the older job's write-back stuck
       behind the younger job's load (design review DR-3).
   * - The interlock follows fetch order, not staging-slot order.
     - Staging slots are reused in any order, so a retransmission could be
       loaded before the packet it retransmits.
   * - A stopped job keeps the HARQ interlock of its process until every
       record write it issued has its response.
     - With the interlock released when the job stops, the message model
       finds a younger job reading the record while the stopped job's
       payload write is still on the wire.
   * - The header check includes the packet sequence number.
     - With process, K and new-data flag alone, the message model combines a
       new packet with the LLRs of an older packet whose record happened to
       match (second review R2-1).
   * - Write-back writes the payload first and the header last, and the
       record CRC covers the header fields and the payload.
     - A write cut short by an error or a reset leaves a header whose CRC
       does not match, and the next combining job refuses the record.

Tests from the models
---------------------

Each counterexample is a directed top-level test in ``make test-top``:
``harq_back_to_back`` (with ``harq_dr3`` for the loader variant),
``harq_torn`` and ``harq_seq``, in the order below.

- Two back-to-back decode jobs of one process where the first fails its CRC
  and writes its record back, and the second combines: the second must wait
  for the write-back and decode from the combined buffer.
- A queue reset during a write-back, with the payload write's response held,
  followed by a combining job of the same process on another queue: the job
  must not read the record before the response, and must then refuse the
  torn record with SB_DISCARDED.
- A stale record of an older packet with matching process, K and new-data
  flag but another sequence number: refused with SB_DISCARDED.
