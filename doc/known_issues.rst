Known issues
============

This list holds every check that fails today, every target that is missed and
every weakness we know of, one row each with its reason. A check named here
still runs. The Makefile passes its name to the tests (``KNOWN_FAILURES``),
which report it as KNOWN instead of failing. No feature of the release is
missing, and no data corruption or hang is known.

Failing checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - check
     - reason
   * - ``r56_rv3_alone`` (model test)
     - A rate-5/6 burst with redundancy version 3 does not decode on its own
       at high SNR, in the model and so in the RTL. At K=1024 no decoder
       decodes it with the default entry, not even floating-point
       full-trellis log-MAP (``make ber-window``), so there the cause is the
       entry and not the sub-window. With the same entry before its offset
       of 2, full-trellis and 64-step decoders reach BLER 1e-2 at 9.48 and
       10.09 dB, and 32-step sub-windows never do, in fixed or floating
       point. The requirements fix the sub-window at 32 steps. The burst
       decodes when combined with redundancy version 0. The code definition
       (Rate 5/6 from redundancy version 3 alone) gives the runs.

   * - ``db_loopback_rv12`` (top-level test)
     - A double-binary burst of redundancy version 1 or 2 sent alone at
       about rate 1/2 (K=320 to 4096) carries a quarter of the systematic
       bits, and the model does not decode it, although the block's encoded
       bits match the model's. The binary code decodes the same bursts. A
       probe outside the suite at K=576, E=1152, rv 1 failed 20 of 20 blocks
       in fixed point at 6, 10 and 20 dB Eb/N0 and 9, 10 and 20 of 20 in
       floating point, while the burst has full rank over the payload bits.
       We think the cause is the component code: Y and W of a couple both
       depend on A xor B and the state, so A and B are told apart only
       through later states, and the decoder has little to start from
       without systematic bits. The architecture allows moving where B
       enters, which has not been tried. Bursts that carry the systematic
       bits decode (db_loopback).

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - state
   * - log-MAP mode better than max-log mode at every accuracy point
     - At four of the eight points of the error-rate runs log-MAP mode
       crosses BLER 1e-2 no earlier than max-log mode: the binary code at
       rate 3/4 (3.341 against 3.328 dB at K=1024, 3.147 against 3.142 dB
       at K=6144) and the double-binary code at K=6144 (1.079 against 1.078
       dB at rate 1/3, 2.768 against 2.753 dB at rate 3/4). The differences
       are within the spread of the runs, and every point is within 0.2 dB
       of floating-point log-MAP (``make ber MODE=logmap``, error-rate runs,
       Log-MAP mode).
   * - 4,000-cycle fault rule in the two-decoder build
     - The cycle figures of the interface specification hold for the full
       build. In the two-decoder build every circular-buffer walk runs at
       two positions per clock, so a repeated walk at K=8192 adds 12,434
       cycles, and an LLR read error of a K=8192 job behind a long decode was
       seen to complete its record 5,904 cycles after the fault (top-level
       runs ``harq_walk`` and ``random_errors`` seed 312 with two decoders,
       outside CI). lm_random_kept_errors with two decoders, also outside
       CI, misses the rule at seeds 438 and 443 of eight tried (a
       DMA_WRITE_ERROR record 9,176 and 12,269 cycles after the fault). An
       error response on the burst re-read of a combining export's read-out
       takes effect only when the read-out takes the failed beat, no more
       than 64 bytes ahead of its walk, so at K=8192 with COMBINE, HARQ and
       EXPORT and an error on the third burst of the re-read the job ended
       4,365 to 7,609 cycles after the fault at two decoders, and up to 2,035
       cycles after it at eight (a probe outside the suite on the release
       RTL, not kept as a test). A wider probe of the present RTL, also
       outside the suite, with 1,710 runs a build (errors on the first three
       and a late burst of each piece, both codes, K=512 and 8192, every rv)
       saw the completion record's write response up to 7,682 cycles after
       the fault at two decoders and 2,066 at eight. The full build adds 3,352
       cycles for the repeated walk (``make test-top``, ``harq_walk``).
   * - half an hour for ``make ci``
     - The clean-clone ``make ci`` of this tree (``.ci/run``, empty HOME,
       eight cores, nothing else running) took 2,858 s, and its coverage
       stage alone 2,322 s, against 1,201 s and 1,198 s for an earlier
       release 1.3 tree. The coverage stage now repeats 266 runs, 35 more
       than then, among them the one-cycle reset runs with traffic after
       each reset, and we have not yet found where the rest of the time
       went. A first run of this tree beside a layout took 3,017 s (test
       plan, Results). A later clean-clone run of the same RTL, with three
       simulations beside it, took 1,224 s (coverage stage 1,150 s, mutant
       rows 3,158 CPU-s against 8,856), so the time varies by more than a
       factor of two between runs of one tree, and we have not found why.
       The aim is met in one run of three.
   * - BICM-ID accuracy of the export in max-log mode
     - In the iterative-demapping runs (16-QAM with set-partitioning labels,
       K=1024, rate 1/2, four passes of four iterations) the fixed-point loop
       with the max-log decoder crosses BLER 1e-2 0.415 dB (binary) and
       0.352 dB (double-binary) after the loop with floating-point log-MAP
       decoding and unquantized extrinsics, against 0.2 dB. At the combining
       point (two bursts, redundancy versions 0 and 2, the export against
       the burst's own LLR) it is 0.950 and 0.947 dB behind. A receiver that
       weights the soft-output bytes by 3/8 in its demapper comes within
       0.019 and 0.026 dB with one burst (0.018 dB for the double-binary
       code at 1/4), but stays 0.376 and 0.416 dB behind at the combining
       point, the best of the weights and burst scales that were run. Burst
       scales of 2 and 6 units per nat gained nothing. With the decoder in
       log-MAP mode the loop crosses 0.151 and 0.155 dB before the
       floating-point one with one burst, and 0.025 dB before it at the
       binary combining point, so the loss is the max-log decoder's and not
       the export's (``make ber-bicm``, error-rate runs, Iterative
       demapping with the soft-output export).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - weakness
     - state
   * - write-back with an error on its first payload burst
     - When no payload burst lands, the record in memory stays the earlier,
       intact one, and the next job of the process combines with it without
       the failed job's burst (interface specification, HARQ records).
   * - formal proofs
     - The scheduler's buffer ownership is proved to bounds of 15 steps with
       a short fetch model and 22 with the real fetch, at four contexts. The
       DMA's reads are proved to 16 steps for one client and 13 for two, and
       its writes to 11 to 17 steps (one watched byte to 13), at reduced bus
       sizes with write requests of up to 16 bytes. None of them is
       unbounded, and no liveness is proved (doc/formal.rst).
   * - descriptor fetch of every queue behind one read
     - The block fetches one descriptor at a time, so a descriptor read whose
       response is held stops the fetches of every queue until it completes
       or its watchdog expires (``make test-top``, config_wdog_lowered). With
       WDOG_LIMIT at 0, which turns every watchdog off, such a read holds
       them until a global reset, as it would hold its own job (interface
       specification, Rings).
   * - kept descriptor and completion bursts
     - One read burst is kept for the descriptor fetch and one write burst
       for the completion writes, and the client's own two IDs share it. A
       descriptor read or completion write that was given up with its
       burst held keeps the kept burst until its response comes. If the
       other clients then hold all 15 reads or 7 writes on held IDs too,
       the next descriptor read or completion record waits for the first of
       those responses, and no window counts that wait because its burst is
       not out yet. Found by reasoning about the budget, not seen in a run
       (units description, DMA clients).
   * - encoded-output writes in start order
     - The encoder's output engine serves its two payload buffers in start
       order, so a younger encode's output writes begin only after the older
       one's have been issued. Its result no longer waits, so a fault is
       reported within the bound (``make test-top``, encode_order runs).
   * - extra macro area of the register files
     - The interleaver table and the encoder stores use two rows of 64 x 64
       register files in place of one 128 x 64, because the platform's
       128 x 64 model does not route clean. This costs about two thirds more
       macro area for those arrays (``make synth``, syn/README.rst).
   * - layout sign-off gaps
     - The fast-corner timing of every layout skips one group of A-to-Y arcs
       of the XOR2 and XNOR2 cells (x1 and x2), which the fast library has
       and the linked slow library lacks, so paths through those arcs are
       not timed at BC. The supply grid of the whole block at two decoders
       still removes 11 vias at two spots and places no via at two
       crossings between M5 and M6 (``make pnr PNR_UNIT=fec2``). All four
       lie at the ends of short M5 straps that the grid adds by itself for
       ``fakeram_512x8`` tiles of the parity-2 export arrays and the
       channel LLR buffers. One spot loses 7 vias between M2 and M5, where
       a strap ends on part of an M2 rail, and the other 4 between M5 and
       M6, where a strap ends on part of an M6 strap. At the two crossings a
       strap overlaps the M6 strap by less than 0.04 um. The SISO array and
       the DMA have none, now that the row cut keeps macro pin ends and row
       ends clear of the M5 straps. No IR-drop analysis was run
       (syn/README.rst).
   * - equivalence time of the SISO array
     - One equivalence run of the SISO array at two decoders gave no answer
       within its 1,200 s budget on a loaded machine, and the rerun proved
       it in 26 s (``make pnr PNR_UNIT=siso2``). The cause of the first
       result is not known (syn/README.rst, Equivalence).
   * - a held record write response and the next write-back
     - An aborted write-back ends once the record write client is idle, and
       the scheduler holds the stopped job's process until its retired record
       writes are answered, so the next write-back of another process starts
       on the spare ID. The record write client shows only whether either ID
       is retired, so when two write-backs are aborted in turn with both IDs
       held, both processes stay held until neither ID is retired, and the
       next job of either may wait, in the interlock and without a window, for
       the other's late responses (``make test-top``, hr_two_record_writes).
       A write-back whose requests the client never took sets no hold, and
       hr_two_record_writes shows the next job of such a process loading while
       both responses are held. A request that the client took but that was
       stopped before any write reached memory still counts as issued.
   * - jobs behind a request that both AXI IDs refuse
     - Rate recovery, the record read, the output drain and the write-back
       withdraw a request that the client has not taken when its job is
       aborted, as the descriptor fetch and the encoder's engines do, and
       their checkers assert that only a stopped job's request is withdrawn.
       abort_record_read, hr_two_held (output drain), hr_two_held_llr and
       hr_two_held_writeback hold two responses on one client and show the
       jobs behind ending in turn with TIMEOUT, WDOG_LIMIT cycles apart, and
       the client serving again once the held responses are in (``make
       test-top``).
   * - a held record write and the next load
     - Rate recovery reads the buffer out for a write-back and loads jobs,
       one at a time. A read-out that stalls behind held record writes of its
       own write-back keeps the next load waiting, without a window of its
       own, until the write-back's window expires and stops the read-out. The
       delay is therefore at most one WDOG_LIMIT window and the few cycles of
       the read-out's stop (units description, Rate recovery). A read-out no
       longer starts while the record write client refuses its request.
       Found by reading the units, not by a test.
   * - jobs behind held bursts that fill the shared budget
     - Bursts of retired IDs count against the outstanding budget until
       memory answers them. One held response leaves room for every other
       client, but several held at once can fill the 15 shared reads or the 7
       shared writes (two retired IDs of one write client can hold all 7). A
       job whose burst is then held back waits without a window until the
       first of those responses arrives, so its delay is bounded by how long
       memory holds them and not by WDOG_LIMIT. A write-back held back that
       way also stalls rate recovery, and so every load, for as long. The
       job then completes exactly (``make test-top``, hr_reserve_write and
       hr_reserve_read). Counting that wait in the watchdog was tried and
       taken back, because it ended jobs of other clients whose own
       transfers were never late (db_watchdog).
   * - elaboration time of the SISO package
     - The relabelling of the double-binary states is found by a constant
       function at elaboration, which adds about 4.5 s to every simulator
       build that includes the SISO array.
   * - half-iteration margin
     - The two output stages that log-MAP mode added are paid by both modes,
       so a half-iteration at K=6144 now takes exactly its figure, 424
       clocks for the binary code (K/16 + 40) and 440 for the double-binary
       code (K/16 + 56), where release 1.1 left two clocks (``make
       test-deccore``). Another stage in the SISO array would miss both.
   * - burst scales within a HARQ process
     - lm_random_mixed and lm_random_errors draw the mode of each job, and
       its burst follows the mode's scale (4 units per nat in log-MAP mode, 2
       in max-log mode), so one process can combine bursts of both scales.
       The results stay bit-exact against the model. lm_random_kept and
       lm_random_kept_errors keep one mode and scale per process, as the
       interface specification asks for log-MAP bursts (``make test-top``).
       The testbench builds a preset record at the max-log scale even for a
       log-MAP process, which only matters where a process refuses it.
   * - log-MAP abort coverage
     - ``cp_lm_abort`` counts a decoder abort while a decoder works in
       log-MAP mode. lm_abort_watchdog and lm_abort_queue_reset time their
       abort from the probe 1,000 cycles into a K=6144 log-MAP decode of each
       code, and a coverage build of those runs alone at eight decoders hit
       the point twice per run. No watchdog can stop a job in its decode
       phase, so the watchdog run stops a job in its output drain while
       another log-MAP job decodes. A global reset never reaches the point,
       which is off while reset is asserted, so lm_abort_global_reset checks
       through the probe that a decode runs when the reset comes. The point
       cannot tell an abort of the decoding job from one of a job in its
       output drain.
   * - clocks of the two modes
     - lm_clocks shows equal clocks for a log-MAP and a max-log decode of the
       same burst from the decoder's start handshake to the release of its
       input buffer. ``make perf`` measures whole jobs of both modes at eight
       decoders against the targets, and at two decoders without a target:
       0.301 and 0.239 decoded bits per clock in both modes (binary, K=6144
       and 512), 0.298 in both modes and 0.220 against 0.219
       (double-binary, max-log against log-MAP).
   * - double-binary log-MAP clip
     - The span proof of log-MAP mode bounds the correction by 3 per step,
       which gives R_L = 55 (``make span-logmap``). No clip above 55 was
       shown to wrap a compare, because with the real table the search
       reaches 503 at R = 56 and 511 at R = 58, under 512. A closer proof
       could allow a larger clip, and the max-log clip of 58 is not
       available to log-MAP jobs until then.
   * - mutant proofs
     - The miters of M03, M06, M41, M47 and M60 list the registers they
       compare by hand, so a change of those units needs the list updated (a
       missing register makes the induction fail, never pass). M03, M06 and
       M41 close only with bitwuzla, and yices and the pdr engine gave no
       verdict within minutes. The parts of M41 for the iteration control and the
       encoder compare every register bit and port bit but no other wire,
       and the encoder's RAMs and the SISO decoders in the M09 array part
       are stubs (dv/mutants/README.rst gives why each is sound). The
       structural checks rest on the names that the Yosys SystemVerilog
       frontend gives interface nets when it keeps the hierarchy. A failing
       run of the M41 iteration-control part keeps trying its unproven bits.
       One deliberate fault failed it after 168 s and 2.8 GB, and two others
       gave no verdict within ten minutes, so a real failure may end only at
       the proof's time-out.
   * - jobs outside the job server of make ci
     - Some stages start more processes than the job slots they hold. The two
       top-level coverage builds compile four files each, a mutant proof
       starts all of its parts beside its own SymbiYosys run (M41 about
       seven processes), and the rows of test-deccore and test-il build with
       eight compilers. On a loaded machine the formal task dma:bmc_two took
       886 s against its 1,200 s limit, which would fail make ci. Found while
       timing make ci on a machine shared with other jobs.
   * - write-back hold rule
     - The rule that a write-back with no record write taken sets no hold is
       checked by assertions in the scheduler and soft-buffer checkers and by
       hr_two_record_writes, but not proved, because the scheduler's formal
       harness drives the new signal freely. The soft-buffer bench shows the refusal
       with a record write model that refuses every request, not with two
       retired IDs.
   * - mutants equivalent by elaboration
     - Four proved rows (M42, M43, M51, M63) are equivalent because
       elaboration gives the same logic, so they add nothing to the tests.
   * - export flag of the SISO array
     - The SISO array takes a job's EXPORT flag at its job start, as it takes
       the mode. A job start while the previous job's outputs are still in
       the pipeline would change the last exports of that job. The iteration
       control starts a job only when the array is idle or after an abort
       has drained it. The SISO array checker asserts it
       (``a_job_start_idle``, bound in ``make test-siso``, ``make
       test-deccore`` and ``make test-top``), but no proof covers it.
   * - stop input of the DMA write clients
     - A client takes ``stop`` only while it is busy with a request, not in
       its idle or accept cycle, so a user must hold it until ``done``. The
       stop and abort inputs reach the write arbiter through logic, so users
       drive them from registers (units description, DMA clients).
   * - export arrays read for every read-out
     - Every read-back of an input buffer also reads its export arrays,
       also for a write-back without export, which costs power. An export
       word that was never written reads as unknown in a gate-level run. In
       ``make gate-top`` (gate_export) the two write-backs without export
       right after reset read 1,024 such words on the two-decoder netlist
       and 192 on the eight-decoder netlist (``GATE_SIZE=full``, the same
       positions in wider words), and no unknown bit reached a port, a
       record, an output byte or a soft byte. Each run covers one write-back
       of each code at K=256 and one export of each code at K=512, not the
       random export traffic of the RTL runs. The scoreboard compares bytes
       and completion words with ``!==``, and gate_export also compares
       every output, written-back record and soft byte of its jobs itself
       (syn/README.rst, Gate level).
   * - WRITES_PENDING behind held soft-output responses
     - A job that times out in phase 10 carries WRITES_PENDING, as the
       interface specification states, also when it waited behind two held
       responses of the client and never issued a soft-output burst of its
       own. se_two_held checks the flag (``make test-top``). Firmware that
       sees it waits for WR_DRAIN although none of that job's writes is
       outstanding.
   * - soft-output checks of the top-level testbench
     - The port checks find a job's completion record by its ring slot in
       posting order, one record per 32-byte line, so they hold only for jobs
       posted through the testbench's own post task. A job dropped by a queue
       or global reset is closed to further soft-output bursts from the cycle
       in which the test takes note of the reset, and the window between the
       reset and that cycle is checked only by the reset tests' own count of
       bursts issued after the reset. cp_se_combine_saturated counts the bytes
       of combining exports whose builder kept the stored record: the crafted
       jobs of se_combine, every combining job built through export_harq, and
       random combining jobs without a write-back. Random combining jobs that
       write back have their saturated bytes checked against the model like
       every other byte, but they are not counted.
   * - size of two top modules
     - wk_rate_recovery.sv holds 653 lines of logic (746 in all) and
       wk_sched.sv 612 (720 in all), past the split at about 600 lines of
       logic that the team's style sets. Splitting them would move lines
       that mutant rows and coverage exclusions point at, and was left for
       a later release.
   * - area of the export
     - The export trees add about a quarter to the SISO array (``make
       synth-siso``, 230,628 cells against 184,255), the export area adds
       16 macros at full size and 36 at two decoders, and rate recovery's
       store gains eight export banks. At the same 45% utilization the die
       of the whole block at two decoders grows from 466.4 to 531.2 um
       square and that of the SISO array from 172.8 to 186.5 um square. All
       three layouts of release 1.3 route clean with no negative slack at
       either corner and are proved equal to their RTL (``make pnr``,
       syn/README.rst).
