Known issues
============

This list holds every check that fails today, every target that is missed and
every weakness we know of, one line and a reason each. A check named here
still runs. The Makefile passes its name to the tests (``KNOWN_FAILURES``),
which report it as KNOWN instead of failing. A release has none of the
missing features and no known data corruption or hang.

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
   * - cover point ``cp_timeout_encode`` (coverage)
     - The watchdog of an encode job in its encode phase never expires in
       the tests. In that phase the encoder waits on nothing outside itself,
       so only an internal fault could hold it. The watchdog stays as a guard
       against a hang.
   * - mutant M41 (``make mutants``)
     - Survives. The fault sets the scheduler's oldest-first pick to the last
       context instead of the first when no context is a candidate. Every
       user of the pick either checks its valid bit or loads a payload
       register that is loaded again, with a valid pick, in the cycle its
       valid goes high, so we believe it is equivalent. This was read by
       hand, not proved, and the two waivers the requirements allow are
       taken by M03 and M06.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - state
   * - 4,000-cycle fault rule in the two-decoder build
     - The cycle figures of the interface specification hold for the full
       build. In the two-decoder build every circular-buffer walk runs at
       two positions per clock, so a repeated walk at K=8192 adds 12,434
       cycles, and an LLR read error of a K=8192 job behind a long decode was
       seen to complete its record 5,904 cycles after the fault (top-level
       runs ``harq_walk`` and ``random_errors`` seed 312 with two decoders,
       outside CI). The full build adds 3,381 cycles for the repeated walk
       (``make test-top``, ``harq_walk``).
   * - whole block at two decoders, placed and routed
     - Missed after two attempts: 401 router DRC violations with the
       committed settings, and 288 with 4 um macro halos at 40% utilization,
       all at the pin edge of one 128 x 64 register-file macro of the
       interleaver table, whose power stripes start closer to its pins than
       those of the smaller register files. No sign-off timing and no
       equivalence check of the whole block exist (syn/README.rst). The SISO
       array and the DMA route clean and are proved equal to their RTL.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - weakness
     - state
   * - encode results in start order
     - The encoder hands results back in start order, so a failed encode
       job waits for an older encode in its other payload buffer, which may
       belong to another queue. Behind a K=8192 encode a payload read error
       reached the scheduler 3,089 to 3,195 cycles after the fault and a
       write error 1,852 to 1,936 cycles after (``make test-enc``). The wait
       is bounded only by the older job's own watchdog, so an older encode
       whose writes are slow but never stall for a whole watchdog window can
       push the failed job's record past 4,000 cycles.
   * - payload write error during a write-back
     - The write client reports an error only at the end of its request, so
       the read-out runs to its end before the write-back reports
       DMA_WRITE_ERROR (at most about 3,400 cycles at K=8192, inside the
       fault rule).
   * - write-back with an error on its first payload burst
     - When no payload burst lands, the record in memory stays the earlier,
       intact one, and the next job of the process combines with it without
       the failed job's burst (interface specification, HARQ records).
   * - formal proofs
     - The scheduler's buffer ownership has no formal proof. The DMA's read
       ID retirement and read byte order are proved to a bound of 16 steps
       for one client and 13 for two, at reduced bus sizes, and its write
       side has no proof (doc/formal.rst).
