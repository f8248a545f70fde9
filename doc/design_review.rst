Design review
=============

Each row is a failing case found in the architecture, with its severity,
what was changed, and the tests or runs that check the fix.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - DR-1
     - K=256, P=45, Q=(0,8,4,12): at one step the even-step and odd-step
       accesses of a window need different crossbar rotations, so one
       rotation feeds a decoder the wrong LLR while no sub-bank collides.
       With all Q odd the even and odd arrays also swap roles.
     - breaks function
     - Even-step and odd-step crossbars in each direction, each with its own
       base per step, plus the parity swap. The conflict detector also checks
       that each lane maps to the segment of its position.
     - ``make test-deccore``: committed entries P=45 at K=256, P over L at
       K=1024, all Q odd at K=1024 and 2048, bit-exact. Lane-to-segment
       check in hardware and as an assertion (``make test-il``, forced
       misroute)
   * - DR-2
     - K=1024: decoder 4 overwrites the beta at step 512 in the current
       iteration before decoder 3 reads it for its last sub-window, so
       decoder 3 mixes iterations. Near K=320 to 512 the outcome depends on
       pipeline depth.
     - breaks bit-exactness
     - Boundary metrics in two banks selected by iteration parity, so every
       read in iteration i returns iteration i-1 (code definition, Windows
       and boundaries).
     - ``make test-siso``: K=256, 320, 384, 448, 512, 1024, 1088, 6144 and
       8192 over four to six iterations, bit-exact against the model
   * - DR-3
     - Two jobs of one HARQ process: the younger one waits inside the rate
       recovery unit on the interlock while the older one needs the same unit
       for its write-back. Both time out.
     - hang
     - The interlock holds the younger job while it is staged, before it
       takes a buffer or the loader, and write-back read-out has priority
       over loads.
     - ``make model`` (both protocol models, no violation), and ``make
       test-top`` runs ``harq_dr3`` and ``harq_back_to_back``
   * - DR-4
     - The output pass reads two bits per segment per clock, so in-order
       bytes leave at 2 bits per clock and both throughput targets are
       missed (0.75 and 0.44 bits per clock).
     - breaks a target
     - An output reorder store of one lane bank per segment, filled at 16 bits
       per clock and drained in byte order while the next job decodes.
     - ``make perf``: 1.124 and 0.575 bits per clock on the release 1.2
       RTL, 1.129 and 0.590 before its two added output stages. ``make
       test-deccore``: output bytes at K=320 and 1088
   * - DR-5
     - A K=8192 decode with 16 iterations runs about 17,700 cycles. A
       no-progress watchdog short enough for the 4,000-cycle bound times out
       healthy jobs waiting behind it.
     - breaks function
     - The watchdog counts only while a job waits on its own AXI responses or
       a unit handshake (interface specification, Errors, watchdog and fault
       timing).
     - ``make test-top``, test watchdog: a K=8192 16-iteration decode with
       jobs queued on every queue, none times out
   * - DR-6
     - Decoder 2's CRC for half-iteration h is only known during h+1, from
       decisions read in reverse step order.
     - count mismatch
     - A second set of CRC lanes after the reversal buffer, and the stop
       rule and count of the code definition (Stopping and the reported
       count).
     - ``make test-deccore``: stops on decoder 1 and on decoder 2 at K=512
       and 1024, counts against the model
   * - DR-7
     - With a-priori values up to 127 the four radix-4 candidates of a state
       can span 567, over the 511 that the 10-bit modulo compare allows.
     - breaks function
     - Extrinsics saturate to 8 bits when written and are scaled by 3/4 when
       read, so ``|La|`` is at most 95 and the span at most 471. The start
       penalty is 128, under the 197 limit.
     - ``make test-model`` checks the span of every compare of its decodes,
       saturated inputs included (largest 471), ``make ber`` ends with the
       span search, and ``make test-siso`` and ``make test-deccore`` run
       saturated cases bit-exact against the model
   * - DR-8
     - A read error of a job queued behind a long decode of the same queue
       can only be reported after that decode, about 18,000 cycles later. A
       refused record or a serialized conflict yields status only at the end
       of a decode.
     - breaks a target
     - The bound is defined from the fault at the ports to the record written
       when no older job of the queue is pending, else to the record complete
       in its slot. A fault that the job survives adds at most 4,000 cycles.
     - ``make test-top``, tests errors and random_errors: each fault's
       record measured against 4,000 cycles, with and without an older job
       of the queue pending

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - R2-1
     - Process 5: an old failed packet's record stays valid after later
       packets decode without touching it. A new packet with the same
       new-data flag whose first job failed on a read error combines with the
       old record, and the mixture may be written back.
     - data corruption
     - A 16-bit packet sequence number in the descriptor and the record
       header, covered by the record CRC. A record whose SEQ differs is
       refused (interface specification, HARQ records).
     - the message model finds the combination without SEQ in the check
       (``make model``), and ``make test-top`` runs ``harq_seq``
   * - R2-2
     - After a TIMEOUT, the late response of the stopped job's burst blocks
       the next job on the same AXI ID, which then times out too.
     - breaks function
     - The DMA retires the ID of an aborted request until it drains and
       gives the client a spare ID, and late bursts hold no FIFO space of the
       next request.
     - ``make test-top``, test late_response; ``make test-dma``, responses
       held 4,000 cycles after an abort
   * - R2-3
     - A TIMEOUT completion is written while a write of the job is still
       outstanding. Firmware reuses the buffer and the late write corrupts
       the next job.
     - data corruption
     - TIMEOUT records do not wait for write responses, carry
       WRITES_PENDING when some are missing, and WR_DRAIN shows when the
       stopped jobs' writes have all returned. Firmware must not reuse the
       buffers until then.
     - ``make test-top``, test write_pending: WRITES_PENDING set and
       WR_DRAIN falling to 0 when the response comes
   * - R2-4
     - K=8192, P=1, Q=(0,1,3,0) is a bijection that collides in every
       interleaved step, so serializing adds 512 clocks per iteration and
       4,096 to 8,192 over a decode, past the 4,000-cycle bound.
     - breaks a target
     - A job whose entry is not contention-free runs with its iteration
       limit lowered to min(limit, floor(64000/K)), 7 at K=8192 (code
       definition, Interleaver).
     - ``make test-model``, ``make test-deccore`` (K=8192, 14
       half-iterations, IL_CONFLICT) and ``make test-top``, test validation

Review of the double-binary tail-biting codes
---------------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - DB-1
     - Channel LLRs of A, B, Y and W at +-31 and symbol a-priori values at
       +-R. A search over reachable metric vectors finds candidate spans of
       403 at R = 31 and at least 527 at R = 62 and 659 at R = 95, so the
       binary code's a-priori range of 95 makes the 10-bit compare keep the
       wrong survivor.
     - breaks function
     - The symbol a-priori values are clipped to R = 58 before the branch
       metrics, the largest value that the model's span search proves keeps
       every compare under 512 (code definition, Span bound). Metrics stay
       10 bits.
     - ``make span-db`` (R = 58 passes with 511, R = 59 reaches 515);
       ``make test-siso`` and ``make test-deccore``, double-binary decodes
       with saturated LLRs and extrinsics and the clip taken, bit-exact, with
       the span assertion bound in both and in ``make test-top``; ``make ber
       CODE=db`` at the four points (Error-rate runs)
   * - DB-2
     - A 32-couple sub-window takes 32 clocks, so the fill grows from 40 to
       56 clocks, and the budget puts double-binary K=512 at 0.4499 bits per
       clock against 0.45.
     - misses a target on paper
     - Double-binary rows in the throughput budget and runs in ``make
       perf``. The built array filled a double-binary half-iteration in 51
       clocks, 53 with the two output stages of release 1.2, so the overlap
       of the first backward pass with the previous drain was not needed.
     - ``make perf``, db_perf_512 (0.471) and db_perf_6144 (1.085) on the
       release 1.2 RTL, 0.482 and 1.089 before its two added output stages;
       ``make test-deccore``, 88 clocks per half-iteration at K=512 against
       88 and 440 at K=6144 against 440 (86 and 438 before)

Review of the held responses
----------------------------

The first plan for held responses ran two requests of one client at once, on
its two AXI IDs. The review showed that every client's return storage,
credits and done reporting, the completion writer's order and the process
interlock assume one request per client, so the plan was changed to keep one
request per client and to fix what the watchdog counts instead (interface
specification, AXI IDs and held responses).

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - HR-1
     - Queue 0's descriptor fetch goes out on ID 0 and queue 1's on ID 1 two
       cycles later, and memory returns ID 1 first. One return FIFO per
       client fills in arrival order, so each queue's context is built from
       the other's descriptor, and an error on the older ID after the client
       has moved on is lost.
     - breaks function
     - One request per client stays, so one ID carries the responses of one
       request at a time.
     - ``make test-top``: hr_random_reorder and hr_random_reorder_errors,
       random traffic of both codes on four queues with responses reordered
       across IDs, every output and record against the model
   * - HR-2
     - With two IDs on the completion client, queue 1's B response comes
       first and moves queue 0's producer index before queue 0's record has
       landed, and an SLVERR is charged to the wrong queue.
     - breaks ordering
     - As HR-1.
     - ``make test-top``: hr_random_reorder runs, with the completion order
       of every queue checked, and hr_completion and hr_completion_reset for
       the completion IDs
   * - HR-3
     - X (queue 0, PID 7, COMBINE) fetches first and its read is held. Y
       (queue 1, PID 7) fetches on the other ID, finds no live older job of
       PID 7 and reads the record, and X then checks only older contexts, so
       both jobs read and write record 7 at once.
     - breaks function
     - As HR-1: the descriptor fetch stays serial.
     - ``make test-top``: harq_dr3_held_fetch, the interlock run with a held
       descriptor read
   * - HR-4
     - Job A holds 6 write bursts on one ID and job B the last 2 on the other,
       and both are held. No AW can issue, so no completion record is
       written on any queue. The read side stops descriptor fetches the same
       way.
     - breaks a target
     - One of the 8 write bursts is kept for completion records and one of
       the 16 read bursts for descriptor fetches, and a completion write held
       for WDOG_LIMIT cycles puts its queue in ERROR and retires its ID.
     - ``make test-top``: hr_reserve_write, hr_reserve_read, hr_wdog_off,
       hr_completion, hr_completion_reset, hr_two_held; ``make test-dma``, retired IDs
       holding all 15 shared reads and 7 shared writes; ``make formal``, the
       DMA tasks with a property for each kept burst; ``make test-regs``,
       held completion writes
   * - HR-5
     - A's output response is held at t0 and B's at t0 + 30 on the other ID.
       B's window starts only when A expires, so B ends about 4,070 cycles
       after its responses stopped.
     - minor
     - With one request per client, B's request starts only after A has
       ended, and its window counts from then. The specification states the
       delay that a held response adds to the jobs behind it.
     - ``make test-top``: hr_two_held (both builds) and hr_output, each held
       job's record measured against 4,000 cycles from the end of its window

Review of the log-MAP correction
--------------------------------

The log-MAP option of release 1.2 went through the same review as the
double-binary codes, with the code definition, the error-rate runs and the
SISO array's RTL read for facts. It showed the two serious and three minor
faults below. The correction table, the mode change between jobs (uniform
metrics in iteration 0 and the tail beta of each job), the binary start
penalty with the correction (195 against 197), the loop's slack for one
carry-save level and the room at K=512 for about six added stages were
checked and held.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - LM-1
     - The span searches try every input only at its two ends, which holds
       for max-log because a candidate difference is monotone in each input.
       With the table, max*(x, 0) - max*(x, 1) for x = -3 to 3 is 0, -1, -1,
       0, -1, 0 and 0, so the widest span can lie at an input that the search
       never tries. At the double-binary R = 58 the span already reaches
       511, and one more unit wraps the compare.
     - breaks function
     - The proof takes the correction of each state and step as a free term
       from 0 to 3, so the span after k steps is at most the max-log bound
       plus 3k, and both codes get the check (code definition, Log-MAP mode,
       Span bound). The binary limit of 95 passes with a bound of 477. The
       double-binary clip of log-MAP mode is R_L = 55, above the 46 to 54
       that the review estimated from the two-step bound (493 + 6 = 499 at
       R = 46), because the proof takes the smallest bound over window
       depths 2 to 4, and at depth 4 R = 55 gives 499 + 12 = 511. Max-log
       jobs keep R = 58.
     - ``make span-logmap`` (binary 95 and R_L = 55 pass, R = 56 is
       undecided at 515); ``make test-model``, the model's span check of
       every compare in both modes, with saturated inputs of both codes in
       log-MAP mode (largest spans 471 and 467); the span assertion of the SISO checker in log-MAP mode
       (``a_span``, and ``a_span_max`` for the carried term) in ``make
       test-siso``, ``make test-deccore`` and ``make test-top``; saturated
       log-MAP cases of ``make test-siso`` (both codes at K=256 to 8192) and
       ``make test-deccore`` (both codes at K=1024)
   * - LM-2
     - The first plan let the specification switch log-MAP mode to an
       a-priori scale of 1, while the requirements fix the 3/4 scale.
     - breaks a requirement
     - The scale is 3/4 in both modes, and the decoder offers no other. A
       run at scale 1 may appear in the error-rate runs as a comparison in
       the model only.
     - ``make ber MODE=logmap``, the fixed-point decoder in log-MAP mode at
       the 3/4 scale and 4 units per nat, against the floating-point log-MAP
       decoder (Error-rate runs, Log-MAP mode)
   * - LM-3
     - The table fits only 4 units per nat. At 2 units per nat, which the
       project's rate-5/6 model test uses, it overshoots the true correction
       at every gap by more than max-log's own error.
     - minor
     - The interface specification (Descriptor) states the 4 units per nat
       that the table assumes and says that bursts at another scale should
       be decoded in max-log mode.
     - log-MAP runs at 4 units per nat: the noisy decodes of ``make
       test-model``, ``make test-siso`` (AWGN cases), ``make
       test-deccore``, every log-MAP job of ``make test-top`` (max-log jobs
       keep 2 units per nat) and ``make ber MODE=logmap``
   * - LM-4
     - One pipeline depth for both modes means that max-log jobs pay the
       added output stages too, about 24 clocks per job, and double-binary
       K=512 falls from 0.482 to about 0.471 bits per clock.
     - minor
     - The cost is accepted. The output unit has eight stages in both
       modes, two more than max-log had, and the throughput figures are
       measured again.
     - ``make perf``, all runs on one commit: binary K=6144 and 512 at
       1.124 and 0.575 bits per clock in max-log mode and 1.123 and 0.572 in
       log-MAP mode (lm_perf_6144, lm_perf_512), double-binary at 1.085 and
       0.471 in max-log mode and 1.087 and 0.473 in log-MAP mode
       (lm_db_perf_6144, lm_db_perf_512), against 1.0 and 0.45; ``make
       test-top`` lm_clocks and ``make test-deccore`` mode_clock_count (the
       same clocks in both modes)
   * - LM-5
     - The segment-end alpha is taken combinationally from the
       add-compare-select, so adding the term there puts a second adder in
       the loop's cycle, and the beta written to the reversal buffer lacks
       the term.
     - minor
     - The segment-end and ring alphas are formed one cycle later from the
       registered metric and term, the beta to the reversal buffer and the
       boundary storage carries its term, and the term is zero at the first
       step of a recursion.
     - ``make test-siso``, log-MAP jobs of both codes bit-exact at K=256 to
       8192, across sub-window and segment boundaries and the double-binary
       ring, with mode changes between jobs; ``make synth`` for the loop at
       the slow corner (Synthesis and layout, Results). On the release 1.2
       RTL the loop's worst path at WC ends at a forward term register with
       +655 ps at full size, and at a backward one with +655 ps in ``make
       synth-siso``, where the tail unit's beta is the array's worst path
       with +625 ps. The loop path is also the worst one of the synthesis
       estimate (+6 ps). The mutant row M09, which loads the segment-end
       alpha in every advancing cycle, survives ``make test-siso`` since the
       mode was added and is proved equivalent (``make mutants-equiv-M09``,
       with the three hand-over assertions of the SISO checker as its
       assumptions).

Review of the soft-output export
--------------------------------

The soft-output export of release 1.3 went through the same review, with
the requirements and the whole architecture read and cases worked through
its export section. It showed the three serious faults and the minor one
below.

.. list-table::
   :header-rows: 1
   :widths: 6 34 10 28 22

   * - id
     - failing case
     - severity
     - fix
     - tests
   * - SE-1
     - Binary K=6144 with early termination stops on decoder 2 at h=5. If
       half-iteration 6 were abandoned once the CRC is known, the
       systematic and parity-1 exports still in the output pipeline would
       keep the values of half-iteration 4 and the rest those of 6, by a
       count that depends on pipeline depths.
     - breaks bit-exactness
     - Half-iteration h+1 runs to its end, as the iteration control already
       did, and its decisions are not delivered. After a stop on decoder 2
       at h, systematic and parity-1 come from h+1 and parity-2 from h. A
       stop is decided only after the last write of a half-iteration, and
       the next one is started only from there, so no half-iteration is
       cut short except by an abort, which ends the job.
     - ``make test-deccore`` (export cases that stop on decoder 1, on
       decoder 2 and at the limit, both codes and modes, with a check of the
       half-iterations each job started); ``make test-top`` se_stop at both
       builds, every exported byte against the model
   * - SE-2
     - K=8192, a failed HARQ decode with EXPORT. The read-out writes 24,620
       record bytes and 24,588 export bytes through seven shared write
       bursts at an 80-cycle response, about 4,700 clocks. An error on the
       first soft-output burst, reported at the end of the request as the
       record write client did, surfaces about 4,600 cycles after the fault.
     - breaks a target
     - Every write client reports an error at its first error response,
       issues no further burst of the request and ends once the bursts
       already issued have their responses. The read-out stops at the first
       error of either write client or of the burst read. Jobs that export
       and write back are measured without a throughput target.
     - ``make test-top`` se_write_errors (SLVERR and DECERR on the first and
       a late soft-output burst and on a record write of a shared read-out
       at K=8192, both builds, each within 4,000 cycles); ``make test-dma``
       and the DMA formal tasks client_soft and bus_soft (no burst after an
       error or a stop); ``make test-sched`` (rate recovery bench); ``make
       perf`` se_wb_perf_6144
   * - SE-3
     - A position sent twice, stored LLR 12, burst LLR 4, code extrinsic 6.
       The a-posteriori LLR is 22, and exporting it less the combined LLR
       gives 6 where the burst's demapper should get 18. With stored 25 and
       burst 20 the combined LLR saturates at 31, so software cannot add the
       stored value back.
     - breaks function
     - The export is taken against the burst's own LLR. A job that combines
       and exports reads its burst again during the read-out and writes
       sat31(X + C - B).
     - ``make test-top`` se_combine (stored and burst LLRs chosen so that
       the combined LLR saturates, and a refused record) at both builds;
       ``make test-model`` (the two examples of the interface
       specification); ``make ber-bicm`` combining point (Error-rate runs)
   * - SE-4
     - With exports on every job at K=6144, the previous job's read-out,
       the load and the repeated walk after a CRC-32 mismatch come to about
       6,900 clocks against a job period of about 5,500.
     - minor
     - The budget states the cost. The delay stays within the 4,000 cycles
       that a survived fault may add.
     - ``make test-top`` se_walk_repeat, a CRC-32 mismatch in a stream of
       export jobs at K=6144, adds 2,726 cycles against 4,000
