Verification
============

Every unit has a testbench of its own, and the top-level testbench runs whole
jobs through ``wk_fec`` from the register port to memory. A unit testbench
drives the unit's interfaces from small models of its neighbours and binds a
checker module that holds the concurrent assertions of the unit's handshakes
and invariants. Wherever a unit produces data, the result is compared with the
C reference model over DPI, bit for bit: the SISO array's extrinsics and
decisions, the circular buffer written by rate recovery, the decoder core's
output bytes, half-iteration counts and CRC, and at the top level every
completion record and every output byte. The unit checkers are bound into the
top-level build as well, so every top-level run also checks every unit's
assertions.

On top of simulation, the FIFO, the completion slots and the fetch arbiter are
proved formally, and the DMA reads and writes and the scheduler's buffer
ownership to a bound (see Formal proofs). Sixty-six one-line RTL faults are
run against the tests (``make mutants``), ten of them on lines of the
double-binary code and fifteen on lines that releases 1.1 to 1.3 added or
changed. Of the 66, 55 are killed and the other 11 are proved equivalent by
tools (``make mutants-equiv``), so none is waived: M42, M43, M51 and M63 by
matching the two copies with Yosys, and M03, M06, M09, M41, M44, M47 and M60
by SymbiYosys miters that hold the design and the mutant side by side and
prove every output equal by induction. Where the fault's effect leaves its
unit (M03, M09 and M41), further proofs and structural checks of the block
show that the rest of the block cannot see it (dv/mutants/README.rst).
``make coverage``
measures line and branch coverage over the same runs as ``make test``
together with the cover points of this plan.

Test suites
-----------

Every testbench ends with a line of passed and failed checks, exits non-zero on
a failure and has a cycle watchdog. A check listed in the known issues is
reported as KNOWN and does not fail the run.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - target
     - testbench
     - runs
   * - ``make test-regs``
     - ``tb_regs``
     - 18 directed tests of the register block with models of the
       scheduler, the completion DMA and the table, at both builds:
       register map (with CAPS of release 1.3, LOG_MAP and SOFT_OUT), the
       software header ``sw/include/wk_fec_regs.h`` against the bench's own
       register map (every constant, the word of every descriptor and
       completion field, the queue page and Ncb macros) with ID, CAPS and
       queue registers accessed at the header's offsets, ring
       rules, fetch and in-order
       completion, ring full, weighted and strict arbitration, coalescing,
       completion write error, held completion writes, queue reset (also
       with a pending offer), table commit, commit and read-back of both
       table banks, read and write in one cycle, ENABLE cleared, random
       traffic on four queues
   * - ``make test-dma``
     - ``tb_dma``
     - seeds 1 to 3: nine clients against a random AXI memory with error
       granules, aborts with held responses, descriptor reads and
       completion writes beside held IDs of the other clients, reset in
       traffic, read bandwidth, stops and the stop at the first error of
       every write client
   * - ``make test-sched``
     - ``wk_sched_tb``, ``wk_rr_tb``
     - the scheduler against models of every neighbour (validation, mixed
       results, watchdog in each phase, long decode, HARQ interlock, a
       refused write-back that holds no process, queue reset, double-binary
       validation, lookup bank and flow, log-MAP validation and the mode
       handed to the units, export validation, ownership, errors and
       watchdog of the read-out), and rate recovery of both codes against
       the model's de-rate-matching and combining, and its read-outs with
       soft output, with eight and two decoders
   * - ``make test-il``
     - ``tb_il``
     - defaults of both table banks, 300 binary and 320 double-binary
       commits, contention-free and serialized jobs, double-binary walks over
       couples at K=256, 576, 1024, 6144 and 8192, forced misroutes of both
       codes, export jobs into both buffers, with eight and two decoders
   * - ``make test-siso``
     - ``tb_siso_array``
     - 60 checks with eight decoders and 43 with two, one per job and two
       per mode change: jobs of both codes in both modes at K from 256 to
       8192, random, zero, saturated and AWGN inputs, 0 to 30% stalls,
       aborts, and the same job in max-log, log-MAP and max-log mode on the
       same decoders (Log-MAP mode), with the exports of every export job
       against the model
   * - ``make test-deccore``
     - ``tb_deccore``
     - 131 cases with eight decoders and 56 with two, through the SISO
       array, memories, address generator and iteration control, with every
       read and write of the SISO array against the step-level model, and
       four checks over the whole run (135 and 60 checks). 45 and 26 of the
       cases belong to log-MAP mode (Log-MAP mode), and 18 and 9 to the
       soft-output export (Soft-output export). Of the others, 29 and 9
       are double-binary (K=256 to 8192, stops on each decoder, saturated,
       zero and random bursts, a wrapping redundancy version, a committed
       entry of the double-binary bank, an abort in the interleaved
       half-iteration), and binary and double-binary jobs of one K back to
       back
   * - ``make test-model``
     - C self-test, ``tb_model_smoke``
     - the reference model's own checks and the DPI layer
   * - ``make test-formal-sva``
     - ``tb_formal_sva``
     - the assertions of the formal proofs under random stimulus
   * - ``make test-top``
     - ``tb_top``
     - 182 runs with eight decoders and 68 with two (smoke, random,
       random_errors, corner, validation, errors, late_response,
       write_pending, watchdog, queue_reset, global_reset, interrupts,
       regmap, ring_full, small_ring, arbitration, the encode runs, the
       encode_order runs, the harq runs, cover_fetch, cover_reset, the abort
       runs, the config runs, the double-binary runs, the held-response
       runs, the log-MAP runs and the export runs below)
   * - ``make test-sb``
     - ``tb_sb``
     - rate recovery and the soft-buffer manager against the model's record
       functions with eight and two decoders: combining loads, refused
       headers and CRC-32 mismatches, record read and write errors, aborts in
       every phase, write-backs compared byte for byte, a header held by the
       memory, a write-back whose every request the client refuses,
       read-out ahead of a load, double-binary records and records of the
       other code refused, and read-outs with soft output (Soft-output
       export)
   * - ``make test-enc``
     - ``tb_enc``
     - the encoder with the DMA against a random AXI memory, bit for bit
       against the model's encoder, rate matching and packing: K=256, 320,
       8192 and random, all redundancy versions, unaligned buffers, entries
       that are not contention-free, read and write errors, aborts in every
       phase, reset in traffic, a failed younger job beside a K=8192 job with
       slowed output writes, pairs of jobs with errors and aborts in either
       payload buffer, results held until both buffers have finished, and
       both buffers finishing in one cycle. Double-binary encodes at K=256,
       576, 1024, 6144, 8192 and one K for each N mod 7 from 1 to 6, every
       redundancy version with E at ceil(6K/5), 3K and between, binary and
       double-binary jobs back to back in both orders, an abort of a
       double-binary job in each engine, and the circulation state that each
       encoder reports against the model's

``make test`` also repeats some tests in the second simulator (see the tools
README). Outside ``make test`` we have ``make perf`` (decode throughput at K=6144
and 512 in both decoder modes, with write-backs, with export on every job and
with encodes beside, encode throughput, and decode throughput of the
two-decoder build without a target),
``make perf-enc``, ``make test-deccore-long``, ``make ber`` (fixed point against floating
point and the metric span search), ``make ber-bicm`` (iterative demapping
with the soft-output export), ``make model`` (the protocol models),
``make formal``, ``make mutants`` and ``make coverage``.

Run time
~~~~~~~~

A mutant row of ``make mutants`` costs about as much as the build of its
unit bench. In ``make mutant-M20`` with an empty compiler cache, for
example, the decoder-core bench at eight decoders took 132 s to build and
14 s to run, and the one at two decoders 49 s and 3 s. ccache supplies the
model, the simulator's run-time library and the benches that the fault does
not reach, but nothing else, because a fault changes the bench's generated
headers and with them every file of it.

Every mutant copy sets WK_STOP_ON_FAIL. test-siso, test-deccore, test-sb and
test-sched then build a bench only after the one before it has passed, as
test-il already did, and test-enc and test-dma stop at their first failing
run. A killed row therefore stops at its first failing bench, while a
surviving row still builds and runs all of them. A row is killed only when a
check failed, in its test log or in the run logs that its bench wrote, and
those logs are kept when the copy's build folder is removed. A run of
test-enc or test-dma that hits its own wall-clock limit is reported as a
time-out, and a row whose only failure is such a time-out has no verdict.
Each verdict line ends with the row's wall time and CPU time, and the stage
ends with the CPU time of all rows.

The stage asks for the proofs of M44 and M41 first, since they were the
longest of the last clean-clone run, then for the other proofs and the rows.
The rows take turns by test target, the target with the costliest build
first and its survivors ahead of its killed rows, which keeps the rows of
test-deccore and test-il apart because their builds run eight compilers
each.

The clean-clone ``make ci`` of release 1.3 with the read-out stopped on an
error of its job (``.ci/run``, eight cores, empty HOME, nothing else
running) took 2,858 s, past the half-hour aim (known issues). Its coverage
stage took 2,322 s and the mutant rows 8,856 CPU-s in all. A first run of
the same tree beside a layout and a synthesis took 3,017 s. A later run of
the same RTL, with only documents changed and three simulations running
beside it, took 1,224 s, with 1,150 s in the coverage stage and 3,158 CPU-s
in the mutant rows. An earlier clean-clone run of release 1.3 took 1,201 s,
and one of release 1.2 957 s.

Scoreboards
~~~~~~~~~~~

The top-level environment keeps every posted descriptor with the record and
output bytes that the model predicts for it. It checks that every descriptor
yields exactly one record, in ring order per queue, with the expected status,
flags, detail, half-iterations, TAG, index and CRC remainder, that every output
byte is right, that no byte is written outside an output buffer or a ring,
that no ring overflows, that each descriptor is read once, and that the block
is idle with WR_DRAIN at 0 at the end. ``wk_top_checker`` holds the port
assertions: quiet outputs in reset, ``rready`` and ``bready`` high after it, no
unknown valid, ready or ``irq``, valid and payload held until ready, burst
attributes (INCR, 32-byte beats, at most four, no 128-byte crossing), at most
16 reads and 8 writes outstanding, and OKAY or SLVERR with zero data on the
register port.

The memory model also checks each completion record against its job's writes
as the record goes out. With the first beat of a record other than TIMEOUT,
every write burst that the job issued into its decoded or encoded output, and
with HARQ set into its record, must already have had its B response (the
soft output has its own check, Soft-output export). A record burst issued
after a younger job of the same process began its load is that job's,
because the interlock lets a job load only once the record writes of the
older jobs of its process are answered. A breach is reported at once with
the job, the burst, its ID and the cycles, and fails the run.

Memory model
~~~~~~~~~~~~

``wk_top_axi_mem`` is the AXI slave of the top-level testbench over a sparse
memory. Each burst gets a random latency around the test's mean, AW, W and AR
can be back-pressured, and responses can have gaps. Responses stay in order
within an ID, and among the IDs whose next burst is due one is picked at
random. A test adds fault rules on an address range, each picking the nth
burst that touches it (or every one): an error response, a response held a
set number of cycles, or paced B responses.

The held-response runs use three more settings, all off by default so the
other runs see the same traffic for the same seed.

- A hold made by ``hold_range`` or ``hold_id`` picks the nth burst of an
  address range or of one AXI ID, and keeps its response for a set number of
  cycles or until the test calls ``release_hold``. Because an ID answers in
  order, every later burst of that ID waits behind it, while the other IDs
  are served. The rule records the ID that it caught.
- A rule with ``watch`` set changes nothing and only notes the cycle in
  which its burst was taken whole (its last W beat, or its AR). A hold until
  release can name such rules, or other holds, in ``release_after``, and the
  model then releases it in the cycle after the last of their bursts was
  taken. So a test can hold an error response of one burst until another
  burst of the job is out, wherever the design places it in time.
- With ``reorder`` set, each burst waits up to ``reorder_delay`` more cycles,
  so responses of different IDs overtake each other freely, and with
  ``reorder_interleave`` the R beats of different IDs interleave.
- With ``check_reserve`` set, the model counts the bursts outstanding on
  every ID but 0 and 1 after every edge, and fails the run when more than 7
  writes or 15 reads are outstanding outside the completion writer's and the
  descriptor fetch's IDs, which the interface specification reserves.

Every AR and AW is logged with its ID, so a test can check which ID a client
used after a hold.

Features
--------

Each feature below names the tests that exercise it, the invariants and the
assertion or scoreboard that checks them, and the cover points of
``dv/coverage/wk_cov_points.sv``, which is bound into ``wk_fec`` for the
coverage run only. Cover points look at the completion interface and at unit
signals inside the top level, so they count top-level runs alone.

Registers and rings
~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-regs`` (register map, ring configuration rules, fetch and
   in-order completion, completion ring full, weighted round robin, strict
   queues first, read and write in one cycle, global configuration, queue
   enable cleared, random traffic on four queues), ``make test-top``
   (regmap with both builds, ring_full, small_ring, arbitration, and
   cover_reset with rings of two entries on queues 1 to 3).
:Checks: ``wk_regs_queues_checker`` (``a_b_after_write``, ``a_r_after_read``,
   ``a_b_stable``, ``a_r_stable``, ``a_slverr_data``, ``a_fetch_stable``,
   ``a_fetch_slot``, ``a_slot_match``, ``a_cpl_ready``, ``a_req_addr``,
   ``a_reset_quiet``, and for the held-response window of the completion
   writer ``a_give_up_late``, ``a_give_up_due``, ``a_give_up_one``,
   ``a_give_up_abort``, ``a_give_up_withdraw``, ``a_abort_source``), the proofs of the completion slots and the arbiter and
   their assertions in ``make test-formal-sva``, the ring checks of the
   top-level scoreboard.
:Cover points: ``cp_cq_full_q0`` to ``cp_cq_full_q3`` (a record waits on a
   full completion ring), ``cp_strict_over_shared``,
   ``cp_all_contexts_busy``.

Descriptor validation and the table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-sched`` (one descriptor per field code, each failing only
   that field; the E bounds of both codes at their edges, CIRCULATION for
   every double-binary K that is a multiple of 448 and after every other
   field code, the reserved bits beside CODE, the lookup bank of each code,
   LOG_MAP on encodes and its order behind the lower field codes),
   ``make test-top`` validation and lm_validation (one case per field code, two
   that break several fields, a non-bijective entry at K=512, a bijective
   entry that is not contention-free), ``make test-il`` and ``make test-regs``
   (table commits, both banks).
:Checks: ``wk_sched_fetch_checker`` (``a_fin_kind``, ``a_lookup_clean``,
   ``a_lookup_bank``, ``a_stage_circulation``, ``a_stage_code``,
   ``a_stage_log_map``, ``a_stage_encode_max_log``),
   ``a_commit_busy`` and ``a_commit_idle``, records against the model.
:Cover points: ``cp_status_desc_invalid``, ``cp_field_opcode``,
   ``cp_field_k``, ``cp_field_e``, ``cp_field_rv``, ``cp_field_max_iter``,
   ``cp_field_harq``, ``cp_field_reserved``, ``cp_field_address``,
   ``cp_field_log_map``, ``cp_status_table_invalid``,
   ``cp_commit_invalid``, ``cp_commit_not_cf``, ``cp_db_commit_binary_bank``, ``cp_db_commit_db_bank`` (a commit to
   each bank while a job of the other code runs).

DMA
~~~

:Tests: ``make test-dma`` (seeds 1 to 3), ``make test-top`` late_response,
   cover_fetch (a descriptor response held past the watchdog, with the next
   descriptors read meanwhile), the held-response runs and every decode run.
:Checks: ``wk_axi_checker`` (valid and payload held, burst shape, outstanding
   limits, ``rready`` and ``bready`` high), ``wk_dma_client_checker`` (clients
   quiet in reset, error beat is the last, ``busy`` and ``axi_pending``
   rules, ``done`` a pulse), ``wk_dma_budget_checker`` (at most 15 reads and
   7 writes of the clients other than the descriptor fetch and the
   completion writes, the DMA's counts and room flags against the bus,
   grants only within their budget), ``wk_dma_wr_checker`` (no burst after
   a stop or the first error response, ``error`` and ``done`` rules, bound
   to all five write clients), the memory image of ``tb_dma`` and the
   top-level byte checks.
:Cover points: ``cp_axi_read_error``, ``cp_axi_write_error``,
   ``cp_desc_abort``, ``cp_llr_abort``, ``cp_output_abort``,
   ``cp_desc_spare_id``, ``cp_llr_spare_id`` (a request accepted while the
   client's other ID is retired), ``cp_writes_abandoned``.

Errors and fault timing
~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-top`` errors (SLVERR on a descriptor, DECERR on an LLR
   burst, SLVERR on an output burst, an LLR error behind a long decode, held
   LLR responses, DECERR on a record write), random_errors (seeds 23 and 24),
   ``make test-deccore`` (k512_write_error, k256_after_error), ``make
   test-sched`` (rate recovery read error on a late beat). The encode_order
   runs of ``make test-top`` put a payload read error, and separately an
   encoded-output write error, on a younger encode of one queue while an
   older K=8192 encode of another queue gets its output write responses
   1,200 cycles apart, also with the queues swapped, with a lead encode so
   that the younger job takes the other payload buffer, with two decoders,
   and as a random mix (seeds 77 and 78). lm_errors, lm_db_errors and
   lm_random_errors repeat the error runs with log-MAP decodes (Log-MAP
   mode).
:Checks: the top-level test measures every fault's record against 4,000
   cycles, to CQ_PROD when no older job of the queue is pending and to the
   record in its slot otherwise, and checks that other jobs complete
   normally. The encode_order runs also check the older job's output against
   the model and that its widest gap between write responses stays under
   WDOG_LIMIT. ``a_record_owed`` and ``a_record_key`` check that the
   scheduler hands over only records it owes.
:Cover points: ``cp_status_dma_read_error``, ``cp_status_dma_write_error``,
   ``cp_read_error_descriptor``, ``cp_read_error_llr``,
   ``cp_write_error_output``, ``cp_cause_error``.

Watchdog
~~~~~~~~

:Tests: ``make test-top`` watchdog (a K=8192 decode of 16 iterations with
   jobs queued on every queue, none times out), errors, late_response and
   write_pending, cover_fetch (a descriptor response held for three
   windows), ``make test-sched`` (the watchdog in each phase with a short
   window, and a long decode with jobs waiting), config_wdog_lowered
   (WDOG_LIMIT lowered below three windows that have counted past it, raised
   and set to 0 in open windows), lm_watchdog and lm_errors (Log-MAP mode).
:Checks: ``a_expire_limit`` and ``a_expire_at_limit`` (a window expires at
   the limit, or at once past a lowered one), ``a_fetch_wdog``,
   ``a_out_wdog_live`` and ``a_out_wdog_one_job`` (the count moves only for
   the live job that the output drain holds), the request rules of every job
   client (``a_req_idle``, ``a_drain_req_idle`` and ``a_fetch_req_idle``:
   a request meets only an idle client; ``a_refused_waits``,
   ``a_drain_refused_waits``, ``a_fetch_refused_waits`` and
   ``a_wr_refused_waits``: a refused request counts; ``a_req_hold``,
   ``a_drain_req_hold``, ``a_fetch_req_hold``, ``a_rd_req_hold`` and
   ``a_wr_req_hold``: a request holds until taken unless its job stops;
   ``a_req_withdraw_stopped``, ``a_drain_withdraw_aborted``,
   ``a_rd_withdraw_aborted`` and ``a_wr_withdraw_aborted``: a withdrawn
   request belonged to a stopped job), ``a_retired_view`` (the write-back
   sees the record client's retired IDs), WRITES_PENDING and WR_DRAIN in the
   top-level scoreboard.
:Cover points: ``cp_status_timeout``, ``cp_timeout_descriptor``,
   ``cp_timeout_llr``, ``cp_timeout_output``, ``cp_flag_writes_pending``.

Held responses
~~~~~~~~~~~~~~

The held-response runs test the rules of the interface specification (AXI
IDs and held responses) on the IDs of a client, the kept bursts, the
watchdog pause and the completion window with the holds of the memory model. Every job they post is checked against the
model as in the other runs, with jobs of both codes in every run.

:Tests: ``make test-top``, all with WDOG_LIMIT at 2000 unless stated.

   - hr_descriptor, hr_record_read, hr_llr, hr_payload, hr_output,
     hr_record_write, hr_encoded: one job of queue 0 has a response of the
     named client held for three windows (the descriptor read, the second
     record-read, LLR or payload burst, the first output burst, the second
     write-back burst) while jobs of queues 1 and 2 use the same client. The
     held job ends with TIMEOUT in the client's phase, TAG 0 for the
     descriptor, and WRITES_PENDING for the two outputs. A job of queue 3 on
     other clients is posted once the hold has started (none for the
     descriptor, since the fetch is serial), and a second round on every
     queue follows the release. hr_output also runs with two decoders.
   - hr_completion: the first record of queue 0 is held for four windows,
     with decodes and encodes on queues 1 to 3. hr_completion_reset holds it
     until released and resets queue 0 while it is still held, runs three
     jobs on the queue, and only then releases the old write.
   - hr_two_held: decoded outputs of A (queue 0) and B (queue 1) are held
     until released and C (queue 2) follows them, with encodes on queue 3.
     A's release brings two more jobs, B's a last pair. Also with two
     decoders.
   - hr_two_record_writes (seeds 321 to 323, and 324 with two decoders):
     the write-backs of processes A (queue 0) and B (queue 1, double-binary)
     at K=1088 are stopped in turn by their windows, each with its second
     record burst held until released, so both record write IDs are
     retired. B is posted once A's response is held. A write-back of
     process C (queue 2, K=256), the next combining jobs of A and B, two
     descriptors that validation refuses and a K=256 decode on queue 3
     follow, and the next combining job of C once C has ended. One held
     response is released two windows after C's record and the other three
     windows later, and the seed picks which goes first. Then every process
     writes back and combines once more.
   - hr_two_held_writeback (seeds 325 and 326, and 327 with two decoders)
     and hr_two_held_llr (seeds 328 and 329, and 330 with two decoders): two
     held responses on the record write client, as above, or on the LLR read
     client (the first LLR burst of two K=256 decodes), and three K=256 jobs
     of both codes behind them on queues 0 to 2 that need the client.
     hr_two_held_llr also runs three encodes on queue 3. Once the jobs
     behind have ended, the seed picks one response to release, a new job
     of the client runs while the other is still held, and then a round on
     every queue follows. hr_two_held_writeback resets the queue of the
     response released last just before the first release.
   - hr_reserve_write holds a K=8192 decoded output and then the encoded
     output of a K=8192 encode at rate 1/3, and hr_reserve_read the payload
     read of a K=8192 encode and then the LLR read of a K=8192 decode at rate
     1/3, all until released, so their retired bursts fill the budget outside
     the reserved one. Four descriptors that validation refuses and a K=256
     decode follow on other queues. The first response is released 12,000
     cycles after the K=256 decode is posted, the second once that decode has
     its record, and then a round of jobs runs on every client.
   - hr_wdog_off: WDOG_LIMIT at 0. A decoded output is held on the client's
     current ID (``hold_id``) with a decode behind it and encodes on two
     other queues, and released after 5,000 more cycles. Then the decoded
     output of a K=8192 decode and the encoded output of a K=8192 encode are
     held together
     until four refused descriptors on queues 2 and 3 have their records.
   - hr_random_reorder (seeds 314 and 317, and 320 with two decoders) and
     hr_random_reorder_errors: the random and random_errors traffic with half
     of the jobs double-binary, responses reordered across IDs by up to 120
     cycles and read beats interleaved (design review findings HR-1 and
     HR-2).
   - harq_dr3_held_fetch: harq_dr3 with the younger job of the process on
     queue 1 and the older job's descriptor read held for three quarters of
     a window (finding HR-3).
   - db_watchdog holds a double-binary decoded output while other decodes
     write their outputs.
:Checks: the held job's status and phase, its record no earlier than its
   window allows (reads) and within 4,000 cycles of the window's last cycle,
   the window taken from the port as the job's last read beat or write
   response, or its first request when it had none. The first-round jobs of
   queues 1 and 2 complete before the response is released two windows later
   (the delay bound), the queue 3 job before the held job's TIMEOUT, and every
   request of the client between the window's end and the release goes out
   on the client's other ID. hr_completion checks ERROR, INT_CAUSE,
   ``irq`` and CQ_PROD at 0 in the window's bound, no later record of the
   queue, records of other queues between ERROR and the release, and the
   spare ID. hr_completion_reset checks RESET_DONE within 4,000 cycles while
   the write is held. hr_two_held checks that B goes out after A's window on
   A's other ID and ends in the bound of its own window (HR-5), that C ends
   with TIMEOUT one window after B's end, that the encodes finish before it,
   and that jobs after A's release finish while B is held. The reserve runs
   check that the held bursts reach exactly 7 writes or 15 reads, that every
   refused descriptor has its record within 4,000 cycles of being posted,
   and that the K=256 decode, whose burst finds the budget full, has no
   record before the first release. Its burst reaches the port only after
   that release, and it completes with OK and the model's output within
   4,000 cycles of it, while the second response is still held. The bound
   is the fault rule's figure for what a survived fault adds to a job,
   because the wait ends with the first response and the job then has only
   its own transfers and its decode left.
   hr_wdog_off checks that the encodes finish and the held job waits while
   the response is held, that the held job and the one behind finish
   exactly after the release, and the refused descriptors' records.
   hr_two_record_writes, hr_two_held_writeback and hr_two_held_llr check
   both held jobs as above and that the second one is held on the client's
   other ID. Every job behind ends with TIMEOUT in the client's phase. The
   first one's record comes no earlier than one window after the second
   held job's window can end and within 4,000 cycles of one window after
   that job's record, and each later one a window after the one before
   (200 cycles early at most, 4,000 late at most). Their requests never
   reach the port, and their HARQ records stay byte for byte as they were.
   Both stopped write-backs leave records that fail their CRC-32, and
   WR_DRAIN is not 0 while their writes are held. hr_two_record_writes
   checks that the next jobs of A and B read nothing until both responses
   are released, that the next job of C reads its record before the first
   release, because C put no record write on AXI (interface specification,
   HARQ records), that the refused descriptors have their records within
   4,000 cycles of being posted, and that the K=256 decode waits past the
   first release only when the held bursts filled the write budget. The
   other two check that the encodes finish before the last job behind, and
   that the new job after the first release uses the released ID alone.
   hr_two_held_writeback checks that the reset is still busy while its
   queue's stopped write-back has a response held, that RESET_DONE follows
   within 4,000 cycles of that response, and that the queue wrote no record
   after the reset (units description, Scheduler).
   The memory model's ``check_reserve`` is on in the reserve runs, in the
   second part of hr_wdog_off and in these three runs.
:Cover points: none of their own. The coverage figures below were measured
   before these runs were added.

Queue reset and global reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-regs`` (queue reset, queue reset with a pending offer,
   reset handshake), ``make test-sched`` (jobs of queue 2 staged, loading and
   decoding), ``make test-top`` queue_reset (a reset in the middle of a
   decode), errors (the reset clears ERROR) and global_reset (reset under
   traffic, access in the first cycle after it), their runs with log-MAP
   decodes of both codes (lm_queue_reset, lm_db_queue_reset,
   lm_global_reset, lm_db_global_reset), the log-MAP resets timed from the
   probe (lm_abort_queue_reset, lm_abort_global_reset), cover_fetch (a reset
   while the queue's descriptor read is held) and cover_reset (resets with records
   waiting on a full ring, with one job loaded and one staged behind a long
   decode, and while a load waits on a held LLR response), the abort runs
   (abort_record_read: a reset while the record address is computed, two
   headers held past the watchdog so that both record-read IDs are retired,
   a reset while the next record request is refused, three combining jobs
   that then end with TIMEOUT in phase 2 one after the other, and combining
   jobs after the headers return;
   abort_rr_verdict: resets while the record read finishes its CRC-32 and
   while rate recovery waits for the verdict; abort_writeback: a reset
   meeting the read-out handshake and the payload request, and withdrawing a
   read-out offer; abort_sched: a reset of a loaded job before the decoder
   takes it; abort_sched_drain: a record-write timeout while the same job's
   output still drains; abort_fetch: a reset while the descriptor request
   waits for an ID, in the field checks and in the table lookup), and
   config_reset_drain (a reset with the queue's output writes held, WR_DRAIN
   counting them down to 0), reset_one_cycle (``rst_n`` low for one rising
   edge at power-up from random state and three times in traffic of
   decodes, HARQ, export and encode jobs of both codes, each reset followed
   by a register read and write that must be taken in the first cycle after
   ``rst_n`` is sampled high, and by new traffic), ``make test-dma``
   (reset in traffic), ``make test-deccore`` (k512_abort_decode,
   k1024_abort_drain).
:Checks: no record of a reset queue after the reset (top-level scoreboard),
   the register values and WR_DRAIN after RESET_DONE, ``a_reset_quiet`` of
   every checker. Each abort run waits for the design's state through a
   probe, times the abort from it and fails when the abort lands outside
   its window. It then checks the faulted job's record, the HARQ record in
   memory, the next job of the queue and process and the other queues
   against the model. abort_record_read also checks that the refused
   request's reset completes before the held headers return, that each
   combining job behind them ends with TIMEOUT no earlier than WDOG_LIMIT
   cycles after its request was first refused (seen through the probe) and
   within 4,000 cycles of that window's end, that these records are at
   least WDOG_LIMIT cycles apart with every window over before the first
   header returns, and that the combining jobs posted after the return
   complete with OK.
:Cover points: ``cp_qreset_job_in_flight``, ``cp_qreset_aborts_load``,
   ``cp_qreset_aborts_decode``, ``cp_cause_reset_done``,
   ``cp_global_reset_busy``, and one point per abort window:
   ``cp_abort_rec_addr``, ``cp_abort_rec_pending``, ``cp_abort_rec_header``,
   ``cp_abort_rec_finish``, ``cp_abort_rr_verdict``,
   ``cp_abort_wb_handshake``, ``cp_abort_wb_request``,
   ``cp_abort_wb_withdraw``, ``cp_abort_wb_unread``,
   ``cp_abort_sched_ready``, ``cp_abort_sched_wb_timeout``,
   ``cp_abort_fetch_request``, ``cp_abort_fetch_select``,
   ``cp_abort_fetch_wait``.

Configuration changes in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-top`` config_block_enable (the block's ENABLE cleared
   with jobs in flight on three queues), config_ring_writes (DQ_TAIL and
   CQ_CONS writes at or above the ring size, ring base and size writes while
   enabled, CQ_BASE moved with jobs in flight, a smaller ring), config_coal
   (COAL_COUNT and COAL_TIMER lowered, raised and cleared while counting),
   and the WDOG_LIMIT and reset runs above.
:Checks: the outcomes of the interface specification (Where requests meet)
   at the ports, and every job against the model.

Interrupts
~~~~~~~~~~

:Tests: ``make test-regs`` interrupt coalescing, ``make test-top``
   interrupts (count of three, mask and unmask, a 400-cycle timer, ERROR
   masked at first, RESET_DONE).
:Checks: INT_CAUSE, STATUS and ``irq`` read back after each event in both
   tests, and the timer interrupt's delay from its record at the top level.
:Cover points: ``cp_cause_count``, ``cp_cause_timer``, ``cp_cause_error``,
   ``cp_cause_reset_done``.

Rate recovery
~~~~~~~~~~~~~

:Tests: ``make test-sched`` with ``wk_rr_tb`` (every size with a random rv and
   E, the largest E at rv 3, the load time of a K=6144 burst, a read error,
   aborts in mid-walk and while the memory stalls, combining loads with the
   record offered late and with it offered before the walk starts, checked
   against the model and for every record byte taken; double-binary loads
   at eleven K, every rv, E from ceil(6K/5) to 3K with wraps, combining, an
   abort, no tail LLR written), ``make test-sb`` (double-binary records:
   incremental redundancy, CRC-32 errors in the first and last bytes,
   records of the other code), ``make test-top`` corner
   (the example K=256, rv=3, E=308 of the code definition, a wrap with rv=2,
   saturated bytes including -128).
:Checks: the circular buffer against the model, ``wk_rr_checker``
   (``a_claim_once``, ``a_done_pulse``, ``a_fill_free_half``,
   ``a_quiet_idle``, ``a_req_hold``) and ``wk_rr_combine_checker`` on the
   byte queues (``a_queue_bound``, ``a_take_present``, and ``a_rec_in_walk``:
   no record payload beat is accepted outside the walk of a combining load).
:Cover points: ``cp_load_rv0`` to ``cp_load_rv3``, ``cp_load_wrapped``
   (k0 + E beyond Ncb).

Interleaver and conflict detection
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-il`` (contention-free entries with one all-Q-odd entry,
   a non-contention-free entry with the detector alone and then serialized,
   a forced lane rotation; for the double-binary code the bank's commits
   with every refusal, the walk against the couple interleaver of the bench
   and of the model, the A/B swap on both step parities, the value-11 arrays,
   no conflict pulse for any bijection, and a forced lane rotation),
   ``make test-deccore`` (k256_entry_p45,
   k1024_entry_p_over_l, k1024_entry_q_odd, k2048_entry_q_odd_et,
   k8192_mixed_q), ``make test-top`` validation.
:Checks: ``wk_il_agen_chk`` (``a_read_lane_segment``,
   ``a_write_lane_segment``, collisions split, routes ready, split stalls),
   ``wk_llr_mem_chk`` (one access per bank, the value-11 arrays included,
   read latency, no buffer written while read, ``a_ext11_double_binary_only``),
   bit-exact decodes. The route checks follow couples for the double-binary
   code.
:Cover points: ``cp_serialized_half``, ``cp_serialized_step`` (a
   ``conflict`` pulse), ``cp_flag_il_conflict``, ``cp_db_ab_swap`` and
   ``cp_db_ab_no_swap`` (the A/B swap on both couple parities).

SISO array and boundaries
~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-siso`` (K=256 to 8192 over four to six iterations, an
   abort, stalls, and double-binary decodes at K=256, 576, 1024, 6144 and
   8192 with saturated LLRs and clipped a-priori values), ``make test-deccore``.
:Checks: every write against the model, ``wk_siso_array_chk`` (read and write
   order of both codes, read latency, ``hi_done`` a pulse after the last write,
   busy, ports of the boundary and reversal memories, the hand-over of the
   segment-end alpha, and the span of every compare of every recursion,
   followed with exact metrics and required under 512, with the correction
   term in log-MAP mode), the idle tail metric unit of a double-binary job,
   and the half-iteration clocks against K/16+40 (binary) and K/16+56
   (double-binary).
:Cover points: ``cp_decode_k_min``, ``cp_decode_k_max``, and for the
   double-binary code ``cp_db_last_sw4`` to ``cp_db_last_sw28`` (the last
   sub-window's length), ``cp_db_ring_alpha`` and ``cp_db_ring_beta`` (the
   boundary ring read in a later iteration) and ``cp_db_apr_clip``. The
   binary code's boundary banks are checked through bit-exactness, with no
   cover point of their own.

Iteration control and stopping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-deccore`` (k512_stop_dec1 and _dec2, k1024_stop_dec1 and
   _dec2, limits of 1 and 16, early termination on and off, zero bursts, and
   the same for the double-binary code: db_k512_stop_dec1 and _dec2,
   db_k1024_stop_dec1 and _dec2, db_k1024_limit, db_k384_zero_burst, the
   mix cases), every decode of ``make test-top``.
:Checks: half-iteration counts, CRC and bytes against the model, every read
   and write of the SISO array against the step-level model in each
   half-iteration (the other decoder's decisions from h=1 on),
   ``wk_iter_ctrl_checker`` (``a_limit_kept``, ``a_limit_range``,
   ``a_writes_per_half``, ``a_hi_start_pulse``, ``a_hi_done_follows``,
   ``a_prepare_ahead``, ``a_weights_in_time``, ``a_no_stop_in_run``,
   ``a_code_both``, ``a_code_held``, ``a_log_map_job``, ``a_log_map_held``,
   ``a_db_no_serial``, ``a_db_no_conflict``, handshake holds), and the clocks
   per half-iteration against K/16+40 (binary) and K/16+56 (double-binary)
   in both modes.
:Cover points: ``cp_stop_odd_h``, ``cp_stop_even_h``, ``cp_db_stop_dec1``,
   ``cp_db_stop_dec2``, ``cp_stop_limit``,
   ``cp_decode_one_iteration``, ``cp_decode_max_iterations``,
   ``cp_status_ok``, ``cp_status_crc_fail``, ``cp_flag_crc_pass``.

Output
~~~~~~

:Tests: ``make test-deccore`` (k320_bytes, k1088_bytes), every decode of
   ``make test-top``, ``make perf``.
:Checks: every output byte against the model and no stray writes (top-level
   scoreboard), ``a_dat_full``, ``a_dat_hold`` and ``a_fill_free``.
:Cover points: ``cp_load_during_decode``, ``cp_output_abort``.

HARQ
~~~~

:Tests: the harq runs of ``make test-top`` and the HARQ jobs of its random
   runs, lm_harq_ir, lm_db_harq_ir and lm_harq_mode_change, the protocol
   models (``make model``) and the HARQ interlock of
   ``make test-sched``.
:Cover points: ``cp_combine_accepted``, ``cp_combine_refused_header`` (the
   load took fewer record bytes than the header and Ncb),
   ``cp_combine_refused_crc`` (the whole record was taken and then refused),
   ``cp_flag_sb_discarded``, ``cp_writeback_started``,
   ``cp_writeback_completed``, ``cp_writeback_aborted``,
   ``cp_writeback_failed``, ``cp_db_discard_code`` (a record refused for
   its CODE flag alone), ``cp_interlock_wait`` (a flagged job that was
   staged, or loads, before the previous flagged job of its PID has handed
   over its record), ``cp_read_error_record``, ``cp_write_error_record``,
   ``cp_timeout_record_read``, ``cp_timeout_record_write``.
:Checks: ``wk_sched_own_sva`` (``a_wb_hold``, ``a_wb_readout``,
   ``a_interlock_pair``), ``a_rec_hold_issued`` in ``wk_sched_checker`` (a
   stopped write-back that had no record write taken by the client sets no
   hold), ``a_issued_view`` in ``wk_softbuf_checker`` (at ``done``,
   ``wb.issued`` shows whether the client took a request of the write-back)
   and the scheduler proofs of ``make formal``.

Input buffers and job contexts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

:Tests: ``make test-sched``, the decode and HARQ runs of ``make test-top``,
   and its second-simulator runs.
:Checks: ``wk_sched_checker`` (``a_one_owner``, ``a_state_order``,
   ``a_writeback_owner``), ``wk_sched_own_sva`` (``a_own_one``,
   ``a_own_holder``, ``a_own_grant``, ``a_free_before_grant``,
   ``a_taken_by_grant``, ``a_free_idle``, ``a_load_owner``,
   ``a_decode_owner``, ``a_decode_offer``, ``a_wb_hold``, ``a_wb_readout``,
   ``a_wb_offer``, ``a_ctx_held``, ``a_result_released``), and the bounded
   proofs ``sched:bmc_short`` (15 steps) and ``sched:bmc_full`` (22 steps)
   with ``sched:cover_short`` of ``make formal``.
:Cover points: ``cp_load_during_decode``, ``cp_writeback_started``,
   ``cp_interlock_wait``.

Encode jobs
~~~~~~~~~~~

:Tests: the encode runs of ``make test-top``.
:Cover points: ``cp_encode_ok`` (an encoder result with OK),
   ``cp_encode_with_decode`` (an encode job held by the encoder while the
   decoder is busy), ``cp_read_error_payload``, ``cp_write_error_encoded``,
   ``cp_timeout_payload``, ``cp_timeout_encoded_write``,
   ``cp_db_encode_n7_1`` to ``cp_db_encode_n7_6``. The encode phase has no
   watchdog window, so there is no timeout point for it.
:Checks: ``wk_enc_checker`` (each payload buffer's result offered as soon
   as its job ends, the older first when both have ended), and in
   ``wk_sched_own_sva`` ``a_enc_held``, ``a_enc_offer``, ``a_enc_two``,
   ``a_slot_ctx``, ``a_slot_one``, with the scheduler proofs of ``make
   formal``.

Double-binary code
~~~~~~~~~~~~~~~~~~

:Tests: ``make test-top`` runs db_decode, db_encode and db_loopback (each
   also with two decoders), db_random_mixed (both codes on all four queues,
   HARQ and encode jobs mixed in), db_random_errors, db_random_encode,
   db_harq_ir (the four redundancy versions of one process), db_harq_torn,
   db_harq_resets, db_record_code (records of the other code refused in both
   directions), db_k896 (field code 9 and its order against fields 1 to 8),
   db_erased, db_rv_wrap, db_table_bank (a commit to one bank while jobs of
   the other run, read-back of both banks), db_errors, db_watchdog,
   db_queue_reset, db_global_reset, db_encode_queue_reset,
   db_encode_global_reset (each with the 4,000-cycle rule and the other
   queues' outputs checked), db_spec_example (the block's encoded bits
   against the worked examples of the code definition, independent of the
   model) and db_cover (decodes and encodes at K=384, 640, 960 and 1280 for
   the cover points below that no other run reaches). gate_smoke, with two
   decoders, is the smoke decode followed by a double-binary decode at
   K=1088 and a double-binary encode whose redundancy version wraps, and it
   is also the test of the gate-level run (syn/README.rst, Gate level).
   db_loopback_rv12
   sends redundancy version 1 or 2 alone at rate 1/2 and fails in the model
   itself (known issues). ``make test-siso``,
   ``make test-deccore``, ``make test-il``, ``make test-enc``,
   ``make test-sched`` and ``make test-sb`` have double-binary cases of
   their own (Test suites). ``make perf`` has db_perf_6144, db_perf_512,
   db_perf_encode_6144 and db_perf_encode_512.
:Checks: the span assertion of ``wk_siso_array_chk`` on every compare of
   both codes, bound in the SISO array, decoder core and top-level builds;
   ``a_ext11_double_binary_only``, ``a_lookup_bank``,
   ``a_stage_circulation``, ``a_stage_code``, ``a_no_tail``,
   ``a_wb_last_count``, ``a_code_both``, ``a_code_held``,
   ``a_db_no_serial`` and ``a_db_no_conflict``.
:Cover points: the existing points count runs of both codes, and these
   count double-binary jobs alone. N = K/2 is the number of couples.

   - ``cp_db_encode_n7_1`` to ``cp_db_encode_n7_6``: an encode of each
     residue of N mod 7 from 1 to 6 starts at the encoder (db_encode,
     db_random_encode, db_loopback and others, residue 3 in db_encode with
     either build and in db_cover).
   - ``cp_db_decode_n7_1`` to ``cp_db_decode_n7_6``: a decode of each
     residue starts at the decoder (db_decode, db_loopback and others,
     residue 3 in db_cover alone, at K=384 and 1280).
   - ``cp_db_last_sw4``, ``cp_db_last_sw8``, ``cp_db_last_sw16``,
     ``cp_db_last_sw28``: a half-iteration whose last sub-window holds 4, 8,
     16 or 28 couples, that is L' mod 32 for segments of L' = K/16 couples
     with eight decoders (K/4 with two). K=576 and 1088 end in 4 and K=256
     in 16 in many runs. K=640 (8) and K=960 (28) are in db_cover alone.
   - ``cp_db_ring_alpha``, ``cp_db_ring_beta``: from iteration 1 on,
     decoder 0 takes its alpha at couple 0, and the last decoder the beta
     at couple N of its last sub-window, from the boundary ring written in
     the previous iteration.
   - ``cp_db_apr_clip``: a symbol a-priori value (of 10, 01 or 11) read by
     the decoders whose scaled value passes R = 58, so the clip is taken
     (db_decode with saturated bytes, db_loopback and others).
   - ``cp_db_ab_swap``, ``cp_db_ab_no_swap``: an interleaved step of the
     read walk on an odd couple, whose A and B arrays swap, and one on an
     even couple, which keeps them.
   - ``cp_db_discard_code``: a combining load whose record header matches
     the job in all but its CODE flag ends with SB_DISCARDED (db_record_code,
     db_random_errors).
   - ``cp_db_commit_binary_bank``, ``cp_db_commit_db_bank``: a table commit
     to the binary bank while a double-binary job loads or decodes, and to
     the double-binary bank while a binary job does (db_table_bank).
   - ``cp_db_stop_dec1``, ``cp_db_stop_dec2``: a double-binary decode stops
     early on decoder 1 (odd half-iterations) and on decoder 2 (even
     half-iterations).

Log-MAP mode
~~~~~~~~~~~~

A log-MAP job is checked against the model's decode of the same circular
buffer in the job's own mode (``wk_dpi_decode_mode``), so its record, output
bytes and written-back record are compared bit for bit like those of a
max-log job. The testbench generates the bursts of log-MAP jobs at 4 LLR
units per nat, the scale the correction table assumes (interface
specification, Descriptor), and those of max-log jobs at the 2 units per nat
that the other runs use. The exceptions are the max-log twins of lm_decode
and lm_clocks, which decode the log-MAP job's own burst, and
lm_harq_mode_change, which sends every burst at 4 units per nat, so that
only the mode differs. With no log-MAP share set, the generators draw no
extra random numbers, so every max-log run sees the traffic it saw before.

Below the top level, every bench that runs decodes has log-MAP jobs of its
own, checked against the model in the job's mode. ``make test-model``
checks the correction table against round(4 ln(1 + e^(-d/4))), decodes bursts of both codes in log-MAP mode,
compares iteration 0 of both modes with a decoder that the test holds,
written from the code definition apart from the model's, keeps every
compare under 512 with saturated inputs, and checks that decodes of both
modes back to back give what fresh decodes give.

:Tests: ``make test-top``, 39 log-MAP runs, 27 with eight decoders and 12
   with two:

   - lm_decode and lm_db_decode, each also with two decoders: twelve log-MAP
     decodes of one code at K from 256 to 8,192, every rate and redundancy
     version, early termination on and off, saturated, random and erased
     bursts, some passing and some failing their CRC. Each is followed by a
     max-log decode of the same burst on the same or the next queue, so the
     two modes run back to back on the same decoders. Both runs also check
     that the model decodes at least one of their bursts differently in the
     two modes, so a block that ignored LOG_MAP would fail them. The four
     runs found 4 to 6 such bursts out of 12.
   - lm_random_mixed (also with two decoders) and lm_random_errors: both
     modes and both codes on all four queues with HARQ and encode jobs,
     backpressure and responses reordered across IDs, and in
     lm_random_errors injected errors with the 4,000-cycle rule.
   - lm_random_kept (also with two decoders) and lm_random_kept_errors
     (seeds 436 and 437): the same traffic and faults, but every HARQ
     process keeps the mode of its first job for the whole run, and so one
     burst scale, as the interface specification asks of log-MAP bursts. A
     valid record that a log-MAP process finds at its start is built at 4
     units per nat too. HARQ jobs make up 40% of the jobs instead of 25%.
     The run fails unless every HARQ job ran in its process's mode and at
     least one log-MAP process combined. lm_random_kept_errors is not run
     with two decoders, because the 4,000-cycle rule holds for the full
     build only. There, seeds 438 and 443 ended a record-write error of a
     K=6144 and a K=8192 job 9,176 and 12,269 cycles after the fault.
   - lm_harq_ir and lm_db_harq_ir: the four redundancy versions of one
     process in log-MAP mode, each written record compared byte for byte
     before the next job reads it, then a K=256 process that starts with
     the wrapped redundancy version 3.
   - lm_harq_mode_change: the transmissions of one process alternate
     between the modes, in both codes, and two processes of different modes
     are decoded back to back.
   - lm_validation (also with two decoders): LOG_MAP on encodes of both codes
     gives field code 10, every lower field code wins over it, DESC_INVALID
     comes before TABLE_INVALID, LOG_MAP hides no other failure of a decode,
     and decodes with the bit set are taken between encodes.
   - lm_caps with both builds: CAPS of release 1.2 with LOG_MAP set.
   - lm_clocks with both builds: a log-MAP decode and a max-log decode of
     the same burst, one job at a time, take the same clocks from the
     decoder's start handshake to the release of the input buffer, for both
     codes at K=256, 1088 and 6144 (early termination on and off, compared
     where both stop after the same half-iterations).
   - lm_errors, lm_db_errors, lm_watchdog, lm_queue_reset,
     lm_db_queue_reset, lm_global_reset and lm_db_global_reset: the fault and
     reset tests of the max-log runs with every decode in log-MAP mode. Each
     keeps the checks of its max-log test, among them the 4,000-cycle rule in
     the error and queue reset runs, and the other queues' outputs. The
     watchdog expires in lm_errors, whose held LLR responses end in TIMEOUT,
     once behind a K=6144 log-MAP decode of the same queue, while
     lm_watchdog checks that no job times out behind a K=8192 log-MAP decode
     of 16 iterations. The global reset runs check the registers and an
     access in the first cycle after the reset, and then a new job, since
     no queue keeps running through a global reset.
   - lm_hr_output and lm_hr_record_write, each also with two decoders: a
     K=1088 log-MAP decode of each code in turn times out after its decode,
     because memory holds a response of its decoded output (phase 5) or of
     its record write-back (phase 6, a HARQ job that fails its CRC) for
     three windows. With two decoders the response is held for six windows,
     because the jobs behind it take about four times as long to decode and
     write back. Queues 1 and 2 meanwhile run log-MAP and max-log jobs of
     both codes on the same client, and queue 3 an encode and a log-MAP
     decode without HARQ. The runs keep the checks of hr_output and
     hr_record_write. The held job's record carries TIMEOUT, its phase and
     the model's log-MAP half-iterations and CRC remainder (WRITES_PENDING
     is required in phase 5) and is written within 4,000 cycles of the last
     cycle of its window. The encode is written before that TIMEOUT, the
     jobs posted with the held one on queues 1 and 2 are written before the
     response is released, and the client's requests go out on its other ID
     until then. Every other job's record and output match the model bit
     for bit. WR_DRAIN must read non-zero once the TIMEOUT record is written
     and return to 0 after the release, and then every queue decodes once
     more in both modes and both codes.
   - lm_abort_watchdog, also with two decoders: for each code, a K=1088
     log-MAP job whose first decoded-output response is held and a K=1088
     log-MAP job whose second LLR burst is held, while a K=6144 log-MAP
     decode of six iterations runs on the decoders. WDOG_LIMIT stays at
     50,000 while the holds stand. Once the probe has shown the long decode
     start and both held responses have been due for 1,000 cycles, we lower
     it to 400, so both jobs end with TIMEOUT (phase 5 with WRITES_PENDING,
     and phase 3) at once, about 1,085 cycles into the long decode. The
     probe must show the scheduler's decoder abort of the held job while the
     long decode still runs, exactly once. Both records must come within 4,000 cycles
     of the write (full build), WR_DRAIN must read non-zero until the
     release and 0 after it, and the long decode and the jobs of both modes
     and codes on every queue afterwards match the model bit for bit.
   - lm_abort_global_reset, also with two decoders: for each code, a global
     reset 1,000 cycles after the probe shows a K=6144 log-MAP decode
     start, with jobs of both modes and codes queued behind it. The decode
     must still run at the reset. The run then checks the register reset
     values, an access in the first cycle after the reset and IDLE, and a
     K=6144 log-MAP decode of the same code and a K=1088 one of the other
     code, each followed by the max-log decode of its own burst, all bit
     for bit.
   - lm_abort_queue_reset, also with two decoders: for each code, a reset
     of queue 0 written 1,000 cycles after the probe shows its K=6144
     log-MAP decode start, with a max-log job behind it on the queue and
     jobs of both modes and codes on queues 1 and 2. The probe must show
     the decoder abort of that job while its own decode runs, exactly once.
     The run keeps the checks of db_queue_reset (the reset within 4,000
     cycles in the full build, no record of queue 0 after it, WR_DRAIN at
     0) and then decodes a K=6144 burst of the same code in both modes on
     the queue.

   validation and db_k896 moved their reserved-bit case of word 0 from bit
   13, which is LOG_MAP from release 1.2, to bit 14. ``make perf`` has
   lm_perf_6144, lm_perf_512, lm_db_perf_6144 and lm_db_perf_512, set up as
   the max-log runs beside them. With two decoders it has the same eight
   decodes as the perf_measure runs (perf_measure_6144, perf_measure_512
   and the db\_, lm\_ and lm_db\_ runs of the same names), which check every
   record and print the rate but have no target, because the requirements'
   throughput targets are for the full build. They measured these decoded
   bits per clock (``make perf``), with six iterations, early termination
   off and 80 cycles of read latency as at eight decoders:

   .. list-table::
      :header-rows: 1
      :widths: 40 30 30

      * - code and K
        - max-log mode
        - log-MAP mode
      * - binary, K=6144
        - 0.301
        - 0.301
      * - binary, K=512
        - 0.239
        - 0.239
      * - double-binary, K=6144
        - 0.298
        - 0.298
      * - double-binary, K=512
        - 0.220
        - 0.219

   The unit benches:

   - ``make test-siso``: 18 log-MAP jobs with eight decoders and 16 with
     two, half of each code, at K=256, 576, 1024, 6144 and 8192 over three
     to six iterations, with saturated (strong channel), random and AWGN
     inputs at 4 units per nat, and stalls up to 15%. Both builds run a
     strong job of each code at each of these K, over three iterations at
     K=8192 with two decoders and four to six otherwise. The second job of
     each code is aborted inside its first half-iteration, which then runs
     again. A strong job must read saturated channel LLRs, one of more than
     one iteration must write saturated extrinsics, and a double-binary one
     must also read a-priori values past R_L = 55. Then, for each code, the
     same K=1024 strong job runs in max-log, log-MAP and max-log mode on the
     same decoders without a reset and must take the same clocks per
     half-iteration in all three. Before these run, the model decodes the
     job in both modes and must give at least one different extrinsic or
     decision over its four iterations, so an array that kept its previous
     mode would fail. With eight decoders 372 of 16,384 values differed for
     the binary job and 4,943 of 20,480 for the double-binary one. A log-MAP
     job aborted inside h=3 (binary, K=1024) or h=4 (double-binary, K=576)
     is then followed by a max-log job. Every job is bit-exact with the
     model. The largest compare span that the checker sees must equal the
     model's for a double-binary job that runs to its end, and must not
     exceed it otherwise, because the model also counts the binary tail
     steps and the compares after an abort. Of the 60 and 43 checks, 32 and
     30 are these. The largest spans reached in log-MAP mode were 471 for
     the binary code and 467 for the double-binary code.
   - ``make test-deccore``: 45 cases with eight decoders and 26 with two,
     of which 39 and 22 run in log-MAP mode and the rest are max-log jobs
     placed between them. They cover both codes at K=256, 576, 1024, 6144 and
     8192 with early termination on and off, stops on decoder 1 and on
     decoder 2, the iteration limit, saturated bursts, a log-MAP job aborted
     in decode with reads and writes in flight followed by a max-log job of
     the same code, the two modes alternating on K=1024 jobs of one burst
     for each code, and six-iteration decodes at K=512 and 6144. The
     two-decoder build adds one-iteration jobs at K=4032 and 3968.

     Saturated log-MAP bursts of both codes run at K=256, 576 and 1024 over
     four iterations with both builds, at K=6144 over four and K=8192 over
     three with eight decoders, and at K=4032 (binary), 3968
     (double-binary), 6144 and 8192 over three with two. Every saturated
     job, in either mode, must read saturated channel LLRs and write
     saturated extrinsics, and a double-binary one must also read a-priori
     values past the clip of its mode (R_L = 55 in log-MAP mode). With eight decoders the binary
     log-MAP jobs wrote 1,774 (K=256) to 43,868 (K=6144) saturated
     extrinsics, and the double-binary ones 1,128 to 31,001 with 1,325 to
     33,610 a-priori reads past R_L.

     The jobs of a mode change (the alternating K=1024 jobs, the max-log
     jobs after an aborted log-MAP job and the first log-MAP job after the
     max-log ones) are sent at 4 units per nat in either mode. Before such a
     job runs, the model decodes its burst in both modes, and the job fails
     unless at least one extrinsic or decision of the half-iterations it runs
     differs, so a core that kept its previous mode cannot pass. Between 549
     and 7,485 outputs differed per job.

     The whole-run check mode_clock_count requires every six-iteration
     log-MAP decode to take the clocks per half-iteration of a max-log
     decode of the same code and K: 424 and 72 for the binary code and 440
     and 88 for the double-binary code at K=6144 and 512, and 184 at
     double-binary K=512 with two decoders.
   - ``make test-sched``: one test of ``wk_sched_tb`` with 25
     descriptors. Log-MAP decodes of both codes, among them a combining
     HARQ decode that fails its CRC and writes back and a 16-iteration
     decode, run beside max-log decodes, and each must reach the load, the
     decoder and the write-back with its own mode. Log-MAP decodes that
     fail field codes 5, 7 and 9 report those codes. Encodes of both codes
     with LOG_MAP, also with the decode fields that an encode ignores, are
     refused with field code 10, and ten encodes with LOG_MAP and one lower
     failing field each (codes 1, 2, 3, 4, 8 and 9 once, 6 and 7 twice)
     report the lower code. The same encodes without the bit then pass. The run prints only
     its total of checks, so the share of this test is not known.
   - ``make test-regs``: the register map test reads CAPS 0x12801408, with
     LOG_MAP (bit 12) set, bits 15:13 zero and release 1.2 in the top byte.
:Checks: the top-level scoreboard against the model in the job's mode, and
   every unit checker bound into the top-level build. These assertions
   concern the mode:

   - ``a_span`` of ``wk_siso_array_chk`` in log-MAP mode: the checker follows
     every recursion with exact metrics, adds T of the gap between the
     largest candidate and the runner-up to each new metric, and requires
     the four candidates of every compare to span less than 512.
   - ``a_span_max``: the recursion keeps the residue of the exact maximum,
     and the 2-bit term it carries is that T, or zero in max-log mode.
   - ``a_log_map_job`` and ``a_log_map_held`` of ``wk_iter_ctrl_checker``:
     the SISO array gets the mode of the job that iteration control accepts
     and holds it for the whole job.
   - ``a_stage_log_map`` and ``a_stage_encode_max_log`` of
     ``wk_sched_fetch_checker``: a staged job keeps its descriptor's mode,
     and no encode job is staged in log-MAP mode.
:Cover points: these count log-MAP jobs alone, or a mode change.

   - ``cp_lm_binary_half``, ``cp_lm_db_half``: a half-iteration of a
     log-MAP job of each code starts.
   - ``cp_lm_to_max_log``, ``cp_lm_from_max_log``: the decoders start a
     max-log job after a log-MAP one, and the reverse.
   - ``cp_lm_db_apr_clip``: a symbol a-priori value of a log-MAP job is read
     past the clip R_L = 55 of the mode.
   - ``cp_lm_stop``: a log-MAP decode stops early on either decoder.
   - ``cp_lm_abort``: the decoder takes an abort while it runs a log-MAP job.
   - ``cp_field_log_map``: a completion record with DESC_INVALID and field
     code 10.

   The release 1.3 coverage run of the Results below hits each of them.
   Before that, the coverage build of eight decoders ran lm_abort_watchdog and lm_abort_queue_reset alone at seeds
   431, 439 and 441, and each run counted ``cp_lm_abort`` twice, once per
   code. lm_abort_global_reset (seeds 433 and 441) counted it never,
   because the point is off while ``rst_n`` is low, and counted
   ``cp_global_reset_busy`` twice.

Soft-output export
~~~~~~~~~~~~~~~~~~

An export job is checked at the top level against the model's export of the
same job. ``wk_top_se_expect`` runs the model's export functions on the input
buffer that the job actually decoded and on its raw burst, so a combining
job is expected from the record it really read, refused or not. The memory
model logs every burst on the soft-output IDs and every other burst that
touches a soft-output buffer, with the bytes its strobes cover, and checks
each one at the port as it happens:

- once its data is in, a burst on ID 8 or 9 must strobe one unbroken run of
  bytes that lies wholly inside the buffer of an export job whose completion
  record has not been issued yet and that no reset has dropped. A burst
  issued after its job's record is an error at once, with the job, the
  address and both cycles. So is one past the end of a buffer, one outside
  every buffer (which is where the bursts of a job without EXPORT would
  land), and a write on any other ID that reaches into a soft-output buffer;
- with the first beat of each completion record, the record is matched to
  the oldest posted job of its ring slot. For an export job every
  soft-output burst issued so far must have had its B response before the
  record's AWVALID rose, unless the record is a TIMEOUT, which does not
  wait. A job that completes OK or CRC_FAIL must by then have had all E
  bytes written and answered, and a job that never decoded must have
  written none.

At the completion of each export job (OK or CRC_FAIL) the scoreboard then
checks that:

- the E bytes at SOFT_ADDR match the model byte for byte;
- the job's bursts cover exactly E bytes with no overlap;
- the wrapped piece is issued before the unwrapped one, and each piece in
  address order;
- the completion comes after the last soft-output B response, and the port
  checks matched the record that carried it to this job.

The share of export jobs in the random runs is set with the ``se_pct`` knob.
The export runs place their soft-output buffers at any byte alignment, also
across 4 KB boundaries and at the top of the address space.

Below the top level every bench on the export's path has export jobs of its
own. ``make test-model`` (765 checks passed, and the 10 known failures of
r56_rv3_alone) checks the systematic and parity exports against a second
implementation written from the code definition apart from the model, the
binary systematic export as sat31(La + Le), all eight branches of each
double-binary (Y, W) group, stops on decoder 1, on decoder 2 and at the limit
in both codes and modes, saturated and all-zero bursts, and the floating-point
export against the fixed-point one. It also compares ``wk_export_bytes``
with a separate walk in read-out order on the examples of the interface
specification: K=256, rv 3, E=308 with the wrap and the tail bytes 183 to
194, stored 12 with burst 4 giving 18, and stored 25 with burst 20 giving
20. A hash of all outputs of jobs without export is unchanged, so those
stay bit-exact. The DPI smoke test runs 490 checks.

:Tests: ``make test-top``, 86 export runs, 47 with eight decoders and 39
   with two:

   - se_decode, also with two decoders: 26 export decodes, 13 in each mode,
     of the binary code at K=256, 1024, 6144 and 8192 and of the
     double-binary code at K=1024, 2048, 6144 and 8192, with E at Ncb and at
     higher rates, all redundancy versions, early termination on and off.
     It includes the interface specification's K=256, rv 3, E=308 job. Three
     more jobs at K=1024 place their soft output around a 4 KB boundary: from
     its last byte, up to the first byte past it, and from 45 bytes before
     it. The model must pass some of the jobs and fail others, and without
     COMBINE every line of a burst must be read exactly once.
   - se_stop, also with two decoders: for each code and mode, bursts are
     drawn at K=1088 (binary) or 1024 (double-binary), rate 1/2 and six
     iterations until the model stops on decoder 1, on decoder 2 and at the
     limit, and a two-iteration job runs with early termination off. Every
     byte of each is checked, so a half-iteration cut short would fail
     (design review SE-1).
   - se_saturated, also with two decoders: saturated, random and erased
     bursts at K=1088 (binary) and 2048 (double-binary) in both modes. The
     model must give full-scale exported bytes.
   - se_combine, also with two decoders: stored LLRs of 25 under a burst of
     20, so that the combined LLR saturates, also with a third of the signs
     wrong so that the decode fails and writes back, an AWGN record followed
     by the next redundancy version combining with the write-back, and
     refused records (another SEQ, and a CRC-32 mismatch that repeats the
     walk). It checks that a combining export reads its burst again in the
     read-out, also after a refused record, and after a mismatch also in the
     repeated walk (design review SE-3).
   - se_writeback, also with two decoders: a failed HARQ decode with EXPORT
     writes its record in the read-out that writes its soft output, and the
     next job of the process combines with that record. The last
     soft-output response is held for most of a watchdog window, and the
     next job must read the record after the record's responses and no later
     than shortly after the read-out ended. A K=6144 read-out on slow,
     reordering memory then outlasts a watchdog window while its responses
     keep coming, and must not time out.
   - se_interlock (seed 631, and 632 with two decoders): for each code, a
     failed HARQ decode with EXPORT at K=1088 and E=2K, and behind it on the
     same queue the next job of its process, which combines with the record.
     First the response of the last soft-output burst is held for 5,000
     cycles. The next job must read its record after the header's response
     and before the held response returns, and the older job's completion
     must be written after that response. Then the first payload burst of
     the record is held instead, and the next job must read its record only
     after the header, which is answered after the held burst. The watchdog
     window is raised to 20,000 cycles, so neither hold ends a job. In make
     test-top the next job read its record 17 to 19 cycles after the
     header's response, and 4,400 to 4,800 cycles before the held
     soft-output response returned.
   - se_validation, also with two decoders: field code 11 for EXPORT on
     encodes of either code, SOFT_ADDR without EXPORT and word 9 bits 31:16
     as reserved bits (code 7), SOFT_ADDR + E - 1 one byte past 2^48 - 1
     (code 8), the order of the field codes around them, DESC_INVALID before
     TABLE_INVALID, and buffers that end exactly at 2^48 - 1 in each code
     and mode.
   - se_caps with both builds: CAPS of release 1.3 with SOFT_OUT set, and
     the advertised export running.
   - se_mixed, also with two decoders: jobs with and without EXPORT back to
     back on every queue, decodes of both codes and modes, HARQ jobs and
     encodes.
   - se_random_mixed (seeds 517 and 518, and 519 with two decoders): the
     random test with half the decodes in log-MAP mode and half exporting,
     and responses reordered across IDs.
   - se_write_errors, also with two decoders: SLVERR and DECERR on the first
     and on a late soft-output burst, and on a record write of a shared
     read-out, at K=8192, each on its own queue with an export job behind
     it. The stopped client must issue no burst after the error response,
     and the next job of each process must find the old or a torn record.
     Each job ended 23 to 40 cycles after the fault in both builds, in
     phase 10 or 6 (design review SE-2).
   - se_read_error, also with two decoders: an error response on the burst
     re-read of a combining export, on the first and on a late burst, after
     a refused record and in a read-out that also writes back, ends the job
     with DMA_READ_ERROR in phase 3.
   - se_held, also with two decoders: one held soft-output response. The
     held job ends with TIMEOUT in phase 10, the export jobs behind it go
     out on the spare ID before the response returns, an encode on other
     clients does not wait, WR_DRAIN counts the bursts of the retired ID,
     and the ID is used again after the release.
   - se_two_held (seed 607, and 621 with two decoders): held responses on
     both soft-output IDs. A times out, B waits without counting, goes out
     on the other ID and is held too, and C finds both IDs retired and ends
     with TIMEOUT in phase 10 a window after B ended (2,037 cycles after the
     end of B's window), while encodes go on. C never issues a soft-output
     burst, and its record must carry WRITES_PENDING.
   - se_watchdog, also with two decoders: TIMEOUT in phase 10 with
     WRITES_PENDING and WR_DRAIN counting the held bursts, in phase 6 in a
     shared read-out whose record write is held, and in phase 3 on a held
     re-read.
   - se_queue_reset and se_global_reset, also with two decoders: a reset in
     mid read-out of an export alone at K=6144 and of an export with
     write-back. After a queue reset the next job of the process refuses the
     torn record once the held record response has returned. After a global
     reset the old header stands over a partly new payload. Both runs check
     a register access in the first cycle after the reset and a new export
     job.
   - se_walk_repeat: a CRC-32 mismatch in a stream of back-to-back combining
     export jobs at K=6144, against the same stream without it. The mismatch
     added 2,726 cycles, against the 4,000 that a survived fault may add
     (design review SE-4).
   - se_readout_long (seed 622, and 623 with two decoders): full shared
     read-outs at K=8192 of both codes under slow, reordered responses with
     backpressure, in which no watchdog window may expire.
   - se_random (seeds 615 and 616, and 617 with two decoders) and
     se_random_errors (618 and 619, and 620 with two decoders): random
     traffic with export on half of the decodes, both codes and modes and
     reordered responses, and in se_random_errors faults also on the soft
     output and on the re-read. se_random_errors also runs at seeds 1018,
     1020, 1023, 1031 and 1039, and 1018 and 1020 with two decoders, in which
     an export job's DMA_WRITE_ERROR record (phase 5) had been written before
     its soft-output responses.
   - se_abort_after_walk (seed 641, and 642 with two decoders): the last
     soft-output burst of an export job at K=1088 is held until the test
     releases it, so the walk is over and only that response is outstanding
     when the window runs out. The job must end with TIMEOUT in phase 10 and
     WRITES_PENDING no earlier than a window after the read-out's last
     response, with its soft output in memory whole but for the held burst
     when memory answers that with SLVERR. The export and
     write-back job of another process behind it must then complete
     bit-exact on the spare ID, and WR_DRAIN must read 1, while the response
     is still held. The first round holds an export-only read-out with an
     OKAY response. The second holds a read-out that also writes its record
     back, with SLVERR, and the next job of its process must combine with
     that record whole, as the model expects, before the release. After the
     release WR_DRAIN must return to 0, and no CQ_PROD, ERROR bit or
     INT_CAUSE.ERROR may change, so the late response was dropped. Export
     jobs on both soft-output IDs follow.
   - the ro_stop runs, each with both builds (seeds 651 to 662), stop a
     read-out with a write error while other writes of the job still wait
     for their responses. Memory is at 20 cycles for reads and 10 for
     writes, and each error response is held until a given burst of the job
     has been taken. ro_stop_writeback_output_error gives SLVERR to the first
     decoded-output burst of a double-binary write-back (K=384, E=1152, rv 3,
     one iteration) once its first record burst is out, and holds that
     burst's B for 600 cycles. ro_stop_export_output_error does the same to
     the second decoded-output burst of a double-binary export (K=512,
     E=1536) beside a held soft-output burst, and
     ro_stop_output_error_both, for each code, beside a held record burst
     and a held soft-output burst. The completion record must follow every B
     response of the job, and its status is DMA_WRITE_ERROR in phase 5 with
     the decode's flags. In ro_stop_soft_error_header (binary K=448,
     E=1229, export and write-back, PID 143) the last soft-output burst, and
     in ro_stop_output_error_header (K=832, E=2198, write-back, PID 150) the
     second decoded-output burst, get SLVERR only once the last record
     payload burst has been taken. The header must still be written, before
     the completion record (phase 10 and 5), and the next job of the process
     must combine with the record without SB_DISCARDED and bit-exact.
     ro_stop_writes_pending (K=256, E=406, rv 3, export and write-back, PID
     72, WDOG_LIMIT 400) never answers the second record burst while every
     soft-output burst is answered. The job must end with TIMEOUT in phase 6
     and WRITES_PENDING, and once the response is released the next job of
     the process must refuse the torn record.
   - ro_stop_watchdog_record and ro_stop_watchdog_soft, each with both
     builds (seeds 671 to 674), run with WDOG_LIMIT at 400 and stop a job
     (binary, K=512, E=1024, one iteration, low SNR) by SLVERR on its decoded
     output. The error response is held until the first record burst of a
     combining write-back, or the first soft-output burst of an export
     without HARQ, has been taken, and memory then keeps that burst's B until
     the test releases it about 3,000 cycles after the other jobs have
     finished. The job must end with TIMEOUT, in phase 6 without
     WRITES_PENDING for the write-back and in phase 10 with WRITES_PENDING
     for the export, a full window after its last response and while the
     held burst is still open, and its record must carry the decode's
     results. The write-back must not write its record header. Meanwhile,
     jobs on another queue must complete bit-exact with the client's requests
     on its spare ID, and WR_DRAIN must count the held bursts. After the
     release WR_DRAIN must return to 0. The next combining job of the process
     must then refuse the torn record (SB_DISCARDED) and decode bit-exact,
     and after the export the next export job of the queue must complete
     bit-exact. In both builds the record was written 12 to 18 cycles after
     the window ended, with one burst of the job open.

   ``make perf`` runs every job with EXPORT in se_perf_6144, se_perf_512,
   se_db_perf_6144, se_db_perf_512 and the se_lm\_ and se_lm_db\_ runs of the
   same names, set up as the runs without export, and se_wb_perf_6144, in
   which every job also combines, fails and writes back (no target). With
   two decoders the se\_ perf_measure runs print the rate without a target.
   They measured these decoded bits per clock, with six iterations, early
   termination off and 80 cycles of read latency:

   .. list-table::
      :header-rows: 1
      :widths: 40 30 30

      * - code, mode and K
        - with export
        - target
      * - binary, max-log, K=6144
        - 1.124
        - 1.0
      * - binary, log-MAP, K=6144
        - 1.123
        - 1.0
      * - double-binary, max-log, K=6144
        - 1.086
        - 1.0
      * - double-binary, log-MAP, K=6144
        - 1.085
        - 1.0
      * - binary, max-log, K=512
        - 0.518
        - 0.45
      * - binary, log-MAP, K=512
        - 0.521
        - 0.45
      * - double-binary, max-log, K=512
        - 0.472
        - 0.45
      * - double-binary, log-MAP, K=512
        - 0.472
        - 0.45
      * - binary, max-log, K=6144, with write-back
        - 1.124
        - none

   The K=512 figures are those of the read-out walk that cuts its chunks
   across segments at small K. Before it, with the column store of an export
   read-out refilled a cycle earlier, they were 0.436, 0.441, 0.439 and
   0.438, and before that 0.430, 0.429, 0.428 and 0.428, short of the
   target. The table gives the release 1.3 ``make perf`` on the final RTL,
   after the interlock's release at the end of the record part (the
   write-back figure was 1.117 before that change). Without export the max-log
   runs at K=512 gave 0.575 (binary) and 0.471 (double-binary). With two
   decoders the export runs gave 0.298 to 0.301 at K=6144 and 0.219 to
   0.239 at K=512.

   The unit benches:

   - ``make test-siso``: every job exports, except the max-log jobs after
     an aborted log-MAP job, and each export is compared with the model at
     its write (the systematic export in natural half-iterations, the parity
     export in all). A strong job must export full-scale values of both
     signs. The counts stay at 60 and 43 checks.
   - ``make test-deccore``: 18 export cases with eight decoders and 9 with
     two, of both codes and modes, with stops on decoder 1, on decoder 2 and
     at the limit, early termination on and off, saturated bursts, an
     aborted export job, and jobs without export between them. The bench
     checks the half-iterations that each job started, that export writes
     come with every extrinsic write of an export job and never otherwise,
     and the export planes against the model's last half-iteration of each
     kind. Half-iterations stay at 424 and 440 clocks at K=6144.
   - ``make test-il``: four export jobs, both kinds of export into both
     buffers, K=8192 up to the last pair, a serialized job, a double-binary
     job and a read-out of the other buffer during a decode. With eight
     decoders 2,896 export writes and 72,576 lanes were checked, with two
     11,584 writes.
   - ``make test-sched``: the rate-recovery bench (284 checks in each build)
     runs read-outs of wrapped and unwrapped bursts, E at both ends, every
     redundancy version and both codes, with and without combining and with
     the record stream beside the export or alone, the read-out time at
     K=6144 against Ncb/8, a soft-output error, a burst read error and a
     record stop, and aborts in mid-walk. The scheduler bench (3,395 checks
     in all) adds the validation of EXPORT and SOFT_ADDR in the order of the
     field codes, buffer ownership through the read-out, completion order,
     the interlock (an export without a record leaves its process free, one
     with a write-back holds it until the end of its record part, also with
     its soft output answered 3,000 cycles later and with a read-out that
     ends one to four cycles after its record part), errors and the phase 5
     precedence, the watchdog in each read-out phase with and without the
     soft output requested, and queue and global resets in a read-out. Its
     model of the soft-buffer manager takes ``wb.stop`` as the unit does, and
     a decoded-output error in the read-out of a write-back, of an export and
     of both must stop it and never abort it, with the record only after
     ``done`` in phase 5 and the next job of the process loading only after
     ``done``. A watchdog expiry in phase 6 gives WRITES_PENDING for an
     export and not for a write-back alone, and a decoder abort or queue reset
     still aborts the read-out.
   - ``make test-sb`` (590 checks with eight decoders and 595 with two):
     export alone and with write-back, combining exports, the saturating
     combined LLR of the interface specification, a refused record, faults
     at K=8192 (a soft-output error on the first and on a late burst, a
     record error in a shared read-out, both at once, and a burst read
     error) with the status, the phase, no byte handed to a client after its
     stop and the time from the error response to ``done``, which was 9 to
     110 cycles, aborts in mid-walk and held soft-output responses. With
     the soft output's responses held 2,000 cycles, the record part of a
     shared read-out must end with its header answered and the soft output
     still pending, and ``done`` must come only once they are released. A shared
     read-out at K=256 whose record and soft-output responses are both held
     is aborted after its walk, and must end within 200 cycles with both IDs
     retired (it ended after 5).
     An export-only read-out at K=256, E=600 whose soft-output responses are
     held is aborted 0, 1, 20 and 150 cycles after its walk, and a shared
     one once its header has its response. Each must give ``done`` within 8
     cycles of the abort, with the soft-output ID retired and nothing
     pending, and each ended after 5. We take 8 cycles for the few cycles in
     which the interface specification (AXI IDs and held responses) lets a
     stopped read-out end. The shared read-out's record must stay whole, its
     ID free, and the next job of the process must accept it.
     The stop cases (1,901 checks in all with eight decoders and 1,946 with
     two) give ``wb.stop`` before the record address is known, while the
     record request is refused, in mid-walk of a write-back, a shared and an
     export-only read-out, after the last payload beat, during the header and
     while only the soft output waits, with held responses, and sweep the
     stop over every cycle of a short shared read-out's start. ``done`` must
     follow every response of both writers with no ID retired, and the
     header must be written exactly when the payload's last beat was taken
     before the stop, leaving a record equal to the model's. An error on the
     last soft-output burst answered after the last payload beat must leave
     the header written (phase 10). A burst read error always reaches the
     read-out before the payload is whole in this bench, so the header after
     such an error is not reached there.
   - ``make test-dma`` (seeds 1 to 3, 12,191, 12,214 and 12,203 checks): the
     soft-output client in the random traffic, random stops and the stop at
     the first error on every write client, directed errors on the first and
     a late burst of each client, a stop after no beat and after a random
     number of beats, held responses on IDs 8 and 9 and on both, withdrawal,
     and the budget of 7 shared writes.
   - ``make formal``: the DMA write tasks bus_one, client_one, data_one,
     bus_two, client_two and cover_two now include the soft-output client and
     the stop at the first error, and bus_soft (depth 11) and client_soft
     (depth 13) are new. The DMA tasks bmc_one, bmc_two and cover_two pass
     too. The scheduler tasks bmc_short and cover_short pass, and
     cover_short reaches the two new export goals at steps 11 and 12.
     bmc_full passes in the release 1.3 ``make ci`` with the rest of
     ``make formal``.
   - ``make test-regs``: 18 tests at each build, with CAPS 0x13803408 at
     eight decoders and 0x13803402 at two.
:Checks: the top-level soft-output scoreboard above, and these assertions:

   - ``wk_dma_wr_checker``, bound to all five write clients:
     ``a_wr_one_id``, ``a_wr_no_burst_after_error``,
     ``a_wr_no_burst_after_stop``, ``a_wr_error_flag``,
     ``a_wr_done_drained``, ``a_wr_done_stream``, ``a_wr_done_error_flag``.
   - ``wk_rr_soft_checker`` on the soft-output writer: queue bounds, the
     request held until taken or withdrawn, full beats inside a request, no
     beat at a stop or after an error, and the length of each piece.
   - ``a_exp_with_write`` and ``a_exp_hold`` of ``wk_siso_array_chk``.
   - ``a_export_not_read_and_written``, ``a_chan_readback_alone``,
     ``a_readout_buffer_owned`` and ``a_export_not_in_loading_buffer`` of
     ``wk_llr_mem_chk``.
   - ``a_export_only_quiet``, ``a_done_phase``, ``a_done_soft_over``,
     ``a_pending_view``, ``a_abort_soft``, ``a_waiting_phase``,
     ``a_wr_no_beat_at_stop`` and ``a_wr_stop_in_request`` of
     ``wk_softbuf_checker``. ``a_abort_soft`` requires ``so_abort`` in the
     cycle after the first abort of a read-out whose soft output is pending.
   - ``a_readout_due``, ``a_readout_owner``, ``a_readout_ends_free``,
     ``a_soft_no_hold``, ``a_readout_kept`` and ``a_readout_record_flag`` in
     the scheduler checker and ``wk_sched_own_sva``, also proved in the
     scheduler tasks of ``make formal``.
:Cover points: 22 points count export jobs in the top-level runs, on the
   decoder's and the read-out's start and on the memory port by AXI ID.

   - ``cp_se_binary_max_log``, ``cp_se_binary_log_map``,
     ``cp_se_db_max_log``, ``cp_se_db_log_map``: an export decode of each
     code and mode starts.
   - ``cp_se_combine``, ``cp_se_with_writeback``: a read-out of a combining
     export, and one that writes the record as well.
   - ``cp_se_combine_saturated``: a soft-output byte at a position whose
     stored LLR and burst LLR sum past 31 in magnitude, so that the combined
     LLR saturated, found equal to the model's byte by the scoreboard. Only
     the testbench knows the stored LLRs, so the scoreboard counts these
     bytes and the point samples its count (known issues). A build of the
     eight-decoder top level with the cover points alone, outside ``make
     cov``, counted it 12 times in se_combine (seed 507), once for each job
     with saturated bytes, and once in se_mixed (seed 515).
   - ``cp_se_soft_error_first``, ``cp_se_soft_error_late``: an error
     response on the first soft-output burst of a read-out, and on one after
     at least 8 OKAY responses.
   - ``cp_se_record_error_shared``, ``cp_se_reread_error``: an error
     response on a record write of a shared read-out, and on the re-read.
   - ``cp_se_write_error_soft``, ``cp_se_read_error_readout``: a completion
     record with DMA_WRITE_ERROR in phase 10, and one with DMA_READ_ERROR in
     phase 3 of a job that decoded, which only the re-read gives.
   - ``cp_se_soft_spare_id``, ``cp_se_timeout_soft``: a soft-output burst
     on one ID while the other still has bursts open, and a TIMEOUT in phase
     10.
   - ``cp_se_qreset_readout``, ``cp_se_global_reset_readout``: a queue
     reset and a global reset during an export read-out.
   - ``cp_field_export``, ``cp_se_walk_repeat``: DESC_INVALID with field
     code 11, and a repeated walk of an export job after a CRC-32 mismatch.
   - ``cp_ro_stop_soft_open``, ``cp_ro_stop_payload``,
     ``cp_ro_header_after_stop``: a read-out stopped by its job's error with
     soft-output bursts on the port, one that cuts a record payload still
     being handed over, and a header written after a stop or a read-out error
     that came once the payload was whole.

   The release 1.3 coverage run of the Results below hits each of them.

Some things are not seen at the ports. The burst-read counts leave out the
lines at the ends of a burst and at the split between its pieces, which both
pieces may read. A TIMEOUT behind two held soft-output responses that never
issued a soft-output burst still carries WRITES_PENDING, as the rule of the
interface specification reads literally, and se_two_held checks it.

Design review
-------------

The design review names the test of each finding. The cover points below show
that the top-level runs reach the case as well.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - row
     - tests
     - cover points
   * - DR-1
     - ``make test-deccore`` (k256_entry_p45, k1024_entry_q_odd,
       k2048_entry_q_odd_et), ``make test-il`` (forced misroute)
     - none at the top level, because no top-level test commits these
       entries
   * - DR-2
     - ``make test-siso``
     - ``cp_decode_k_min``, ``cp_decode_k_max``
   * - DR-3
     - ``make model``, ``make test-top`` harq_dr3
     - ``cp_interlock_wait``
   * - DR-4
     - ``make perf``, ``make test-deccore`` (k320_bytes, k1088_bytes)
     - none
   * - DR-5
     - ``make test-top`` watchdog
     - ``cp_decode_max_iterations``
   * - DR-6
     - ``make test-deccore`` (stops on each decoder)
     - ``cp_stop_odd_h``, ``cp_stop_even_h``
   * - DR-7
     - ``make test-model``, the span search of ``make ber``, saturated cases
       of ``make test-siso`` and ``make test-deccore``
     - none
   * - DR-8
     - ``make test-top`` errors and random_errors
     - ``cp_read_error_llr``, ``cp_timeout_llr``
   * - R2-1
     - ``make model``, ``make test-top`` harq_seq
     - ``cp_combine_refused_header``, ``cp_flag_sb_discarded``
   * - R2-2
     - ``make test-top`` late_response, ``make test-dma``
     - ``cp_llr_spare_id``, ``cp_llr_abort``
   * - R2-3
     - ``make test-top`` write_pending
     - ``cp_flag_writes_pending``, ``cp_writes_abandoned``
   * - R2-4
     - ``make test-model``, ``make test-deccore`` (k8192_mixed_q), ``make
       test-top`` validation
     - ``cp_serialized_half``, ``cp_flag_il_conflict``
   * - LM-1
     - ``make span-logmap``, ``make test-model``, saturated log-MAP cases of
       ``make test-siso`` and ``make test-deccore``, the span assertion in
       every log-MAP run
     - ``cp_lm_db_apr_clip``
   * - LM-2
     - ``make ber MODE=logmap``
     - none
   * - LM-3
     - the noisy log-MAP bursts of ``make test-model``, the unit benches
       and ``make test-top``, all at 4 units per nat
     - none
   * - LM-4
     - ``make perf`` (lm_perf_6144, lm_perf_512, lm_db_perf_6144,
       lm_db_perf_512 beside the max-log runs, and the perf_measure runs of
       both modes with two decoders), ``make test-top`` lm_clocks
     - none
   * - LM-5
     - ``make test-siso`` (log-MAP jobs of both codes, mode changes),
       ``make test-deccore``, ``make synth``
     - ``cp_lm_binary_half``, ``cp_lm_db_half``, ``cp_lm_to_max_log``,
       ``cp_lm_from_max_log``
   * - SE-1
     - ``make test-deccore`` (export cases stopping on decoder 1, on decoder
       2 and at the limit, with the half-iterations each job started),
       ``make test-top`` se_stop
     - ``cp_se_binary_max_log`` to ``cp_se_db_log_map``
   * - SE-2
     - ``make test-top`` se_write_errors, ``make test-dma`` and the DMA
       write tasks of ``make formal`` (bus_soft, client_soft), ``make
       test-sched``, ``make test-sb``, ``make perf`` se_wb_perf_6144
     - ``cp_se_soft_error_first``, ``cp_se_soft_error_late``,
       ``cp_se_record_error_shared``, ``cp_se_write_error_soft``
   * - SE-3
     - ``make test-top`` se_combine, ``make test-model``, ``make test-sb``,
       ``make ber-bicm`` (the combining point)
     - ``cp_se_combine``, ``cp_se_combine_saturated``
   * - SE-4
     - ``make test-top`` se_walk_repeat
     - ``cp_se_walk_repeat``

The release 1.3 coverage run hits the cover points of every row (Results).

Coverage
--------

``make coverage`` builds a coverage copy of every Verilator testbench of
``make test`` (the unit tests at both widths and the top level at eight and two
decoders) in ``build/cov``, runs the same runs with the same arguments, merges
the results and reports coverage of ``rtl/`` alone. The C self-test of the
model holds no RTL, and the second simulator counts no coverage, so neither
runs here. A line point is a block of statements and a branch point is one arm
of an ``if``, ``case`` or conditional operator, as the simulator counts them.
A point counts as hit when any instance in any run reaches it.

The target fails when a run fails, when line or branch coverage is under 90%,
when an exclusion matches no point, or when a cover point is missed and not
named in the Makefile's ``KNOWN_FAILURES``. A top-level run of a test named
there that fails is reported as KNOWN, as in ``make test-top``, and counts
no coverage, because the simulator writes no coverage file for a run that
stops on a failure (db_loopback_rv12 today). It writes the report, the list of
uncovered points, the excluded points and annotated sources to
``build/cov``. Each exclusion is one line of ``dv/coverage/exclusions.txt``
with its reason. They cover functions that only compute constants at
elaboration, default arms of state machines whose states are all listed,
values that no bijective entry produces, and branches that end in a
``return`` inside a function, which the simulator does not count although the
function's counts show they run.

The two top-level builds start together and compile four files each outside
the job server of ``make ci``, because they otherwise shared one slot with
the other stages and the eight-decoder build took 15 minutes. Runs start
longest first (``COV_UNIT_FIRST`` and ``COV_TOP_FIRST`` in
``dv/coverage/rules.mk``), and ``make formal`` starts its tasks the same way
(``FORMAL_ORDER``). These lists set only the start order, so a run or task
that they miss still runs.

Results
~~~~~~~

One ``make coverage`` inside the ``make ci`` of a clean clone of main on
eight cores, on the release 1.3 RTL with the read-out stopped on an error of
its job, ran all 266 coverage runs (250 top-level, 13 unit and three DMA
seeds), with 265 passing and db_loopback_rv12 reported as KNOWN, and reached
every cover point. Its report gives the figures below, and a second
clean-clone run on a quiet machine gave the same coverage. The whole ``make
ci`` took 3,017 s beside a layout and 2,858 s alone, and a later one of the
same RTL 1,224 s with the same coverage.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - unit
     - lines
     - branches
   * - ``rtl/common``
     - 100.0% (5/5)
     - 100.0% (20/20)
   * - ``rtl/dma``
     - 100.0% (76/76)
     - 100.0% (118/118)
   * - ``rtl/enc``
     - 98.3% (117/119)
     - 99.5% (185/186)
   * - ``rtl/il``
     - 99.1% (107/108)
     - 97.8% (135/138)
   * - ``rtl/iter``
     - 99.1% (105/106)
     - 100.0% (136/136)
   * - ``rtl/mem``
     - 100.0% (44/44)
     - 100.0% (74/74)
   * - ``rtl/pkg``
     - 100.0% (1/1)
     - no branches
   * - ``rtl/regs``
     - 100.0% (142/142)
     - 99.4% (153/154)
   * - ``rtl/rr``
     - 99.4% (166/167)
     - 98.0% (300/306)
   * - ``rtl/sb``
     - 95.6% (65/68)
     - 96.1% (148/154)
   * - ``rtl/sched``
     - 100.0% (101/101)
     - 96.9% (188/194)
   * - ``rtl/siso``
     - 100.0% (85/85)
     - 100.0% (152/152)
   * - total
     - 99.2% (1014/1022)
     - 98.6% (1609/1632)

Twenty-one exclusions remove 71 points, and all 152 cover points are hit, the
22 of the soft-output export among them.

Cover points not hit
~~~~~~~~~~~~~~~~~~~~

Every cover point is hit, the eight of log-MAP mode included. The encode phase has no watchdog window
(interface specification, Errors, watchdog and fault timing), so the
plan has no timeout point for it, and the scheduler's release of a buffer at
the decode result was removed, because the decoder always releases the
buffer first (``a_result_released``).

Uncovered logic
~~~~~~~~~~~~~~~

The release 1.3 coverage run (``make coverage``) left the 31 points below
unreached, 8 lines and 23 branches, and they are left in the figure for the
test owners. Each place gives its line in the release 1.3 RTL with the
read-out stopped, not aborted, on an error of its job. Eight rows say
the point is unreachable and why, from a reading of the RTL rather than a
proof. The others are not shown unreachable. Four saturation branches of
the export (``wk_rate_recovery.sv`` 652 and 653, ``wk_siso_llr.sv`` 71 and
72) end in a return inside a function, which the simulator never counts,
so they are excluded with the counts that show them taken, as the same
pattern elsewhere.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - place
     - case
   * - ``wk_enc_load.sv:194`` default arm of the load state case
     - Unreachable because the case runs only while ``busy``, which is set
       and cleared in the same statements that leave and enter LoadIdle, the
       one state the case does not list.
   * - ``wk_enc_perm.sv:151`` stop while busy
     - A queue reset that names an encode job while the permutation engine
       works on it.
   * - ``wk_encoder.sv:239`` SlotResult while the port offers the other slot
     - Both encode buffers ending in the same cycle, such as a payload read
       error in one job's load as the other job's match ends. The scheduler
       takes every result at once, so only a tie can hold a slot here.
   * - ``wk_il_walk.sv:160`` start into WalkWait
     - An interleaved walk that starts before the set-up for a new K or
       table entry is ready. The set-up starts with the job's first
       half-iteration, which is never interleaved, so this takes a first
       half-iteration that ends before the set-up does.
   * - ``wk_il_walk.sv:166`` WalkWait arm
     - A walk that sits in WalkWait, which only the late start of line 160
       gives.
   * - ``wk_il_walk.sv:167`` WalkWait left for WalkRun
     - The set-up becoming ready while the walk waits after the late start
       of line 160.
   * - ``wk_il_walk.sv:167`` WalkWait held
     - A set-up that is still not ready in the walk's second WalkWait cycle,
       so the walk waits two cycles or more.
   * - ``wk_iter_drain.sv:167`` abort of a filled job
     - An abort of a job that waits in the filled slot behind another job's
       drain.
   * - ``wk_irq_coal.sv:38`` record while the timer runs
     - A second record written before either threshold fires, with
       COAL_COUNT at 2 or more and COAL_TIMER non-zero.
   * - ``wk_rate_recovery.sv:249`` end of a plain load with the record reader
       busy
     - Unreachable because the reader is started only for a combining load
       (never for a read-out), and ``combine`` drops only once the reader is
       idle, after a header mismatch (which ends the read in the same cycle)
       or a restart (which follows the read's done). Every load also ends
       with the reader idle.
   * - ``wk_rate_recovery.sv:257`` StCheck before the record's verdict
     - A combining load whose walk and store finish before the record reader
       reports done, which takes the record's CRC check to end after the last
       combined LLR is stored.
   * - ``wk_rate_recovery.sv:274`` LLR read error after a failure
     - An LLR error beat of a combining load that arrives in the cycle after a
       record read error has failed the load, before the burst read's abort
       reaches the client. An error beat ends the client's stream and no
       further piece is requested after it, so a single burst read never
       gives a second error beat.
   * - ``wk_rate_recovery.sv:286`` record read error after an abort
     - A record read error that arrives in the cycle after an abort of the
       load, before the reader has its abort.
   * - ``wk_rate_recovery.sv:289`` record read error after an abort or a
       failure
     - A record read error that arrives after an LLR read error has failed
       the load, or in the cycle after an abort of the load, before the
       reader has its abort.
   * - ``wk_rr_soft.sv:245`` soft-output request withdrawn at an early end
     - A stop of the read-out (a record write error) or a failed re-read
       while the first soft-output request waits on its write client. The
       client refuses a request only while both of its ID slots are retired
       by an aborted soft output whose responses are still owed. The second
       request is always taken at once, because the first piece's own slot
       is never retired.
   * - ``wk_rr_soft.sv:282`` default arm of the state case
     - Unreachable because all five soft-output states are listed and the
       state register takes no other value after reset.
   * - ``wk_sb_read.sv:149`` record read request taken as its abort arrives
     - A record read request that the client takes in the cycle the load's
       abort reaches the reader.
   * - ``wk_sb_write.sv:374`` read-out started once a held payload request
       is taken
     - A write-back with a record whose payload request the record write
       client refuses at first, which takes both of its ID slots retired by
       aborted write-backs whose responses are still owed.
   * - ``wk_sb_write.sv:385`` stop of a read-out that rate recovery has not
       taken, in WbAddr or in the cycle rate recovery takes it
     - A stop of the job (its decoded output failed) that arrives before the
       record address is known or in the very cycle of the read-out's
       handshake. The decoded output's error comes after its own request
       ended, which at the top level has always been well after the read-out
       began. The soft-buffer bench gives the stop in WbAddr.
   * - ``wk_sb_write.sv:412`` stop before the record address is known
     - The same early stop as line 385, which ends the read-out without a
       request. The soft-buffer bench reaches it.
   * - ``wk_sb_write.sv:432`` stop in WbPayloadWait
     - An error response of the payload write that arrives after the last
       payload beat has gone to the client, such as one on the last burst.
       An error of the soft output or the re-read, or a stop of the job, no
       longer stops the write-back there, because the payload finishes and
       takes its header.
   * - ``wk_sb_write.sv:435`` payload done with an error in WbPayloadWait
     - Unreachable because the client raises its error flag while it is
       still active, at least one cycle before done and ``done_error``. In
       WbPayload and WbPayloadWait that flag stops the write-back into
       WbStop (or an abort takes it to WbAbort) before the done arrives.
   * - ``wk_sb_write.sv:445`` header request held in WbHdrReq
     - Unreachable because the record write client then has no request, and
       its slots retire only on an abort. The payload took a slot that was
       not retired and ended without an abort, so at most one slot is
       retired and the client takes the header request at once.
   * - ``wk_sb_write.sv:505`` default arm of the state case
     - Unreachable because all eleven write-back states are listed and the
       state register takes no other value after reset.
   * - ``wk_sb_write.sv:514`` stop of the payload write with the client idle
     - A stop of the job while the payload request waits on a client that
       refuses it because both of its IDs are retired. An error of the soft
       output or the re-read cannot come then, because the read-out starts
       only once the request is taken. The soft-buffer bench reaches it.
   * - ``wk_sched.sv:449`` buffer release for a job that is not in CtxDecode
       or has a decoder abort outstanding
     - A decoder release that arrives after a queue reset has marked the
       job's decoder abort and before ``abort_done``.
   * - ``wk_sched.sv:558`` read-out timeout of a job whose decoder abort is
       outstanding
     - The read-out watchdog expiring in the one cycle in which the job's
       decoder abort is marked and the read-out's own abort has not yet gone
       out, after which the watchdog stops counting. An output drain timeout
       of the same job one cycle earlier gives that cycle.
   * - ``wk_sched.sv:614`` queue-reset flush with the record on offer
     - A queue reset while the job's completion record is offered to the
       completion writer.
   * - ``wk_sched.sv:624`` queue-reset flush of a CtxReady job whose decode
       start is on the port
     - A queue reset while the decoder holds off the start of a loaded job
       of that queue.
   * - ``wk_sched_fetch.sv:177`` FLookupWait without ``lk_done``
     - Unreachable because the interleaver table answers every lookup in the
       first FLookupWait cycle, and the scheduler's testbench answers the
       same way.
   * - ``wk_sched_wb.sv:78`` write-back start held
     - Unreachable because ``start_valid`` is raised only while no write-back
       is active, and the write unit then always sits in WbIdle, which it
       leaves only on a start and reenters in the edge that raises ``done``.

Not run or not built
~~~~~~~~~~~~~~~~~~~~

The specification gives the decode and encode phases no watchdog window, so
phases 8 and 9 never appear in a record, and no run or cover point looks for
them.

The unit tests of the encoder and the soft-buffer manager
(``make test-enc``, ``make test-sb``) are not coverage runs, so the
``rtl/enc`` and ``rtl/sb`` figures count only what the other runs reach.

For the soft-output export the iterative-demapping loop of ``make
ber-bicm`` was run only at K=1024 and rate 1/2, the points of the
architecture, and not at other K or rates (Error-rate runs).
