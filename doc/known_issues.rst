Known issues
============

This list holds every check that fails today, every target that is missed and
every feature that is not built, one line and a reason each. A check named
here still runs in ``make test``. The Makefile passes its name to the tests
(``KNOWN_FAILURES``), which report it as KNOWN instead of failing. A release
has none of the missing features and no known data corruption or hang.

Failing checks
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - check
     - reason
   * - ``r56_rv3_alone`` (model test)
     - A rate-5/6 burst with redundancy version 3 does not decode on its own
       at high SNR with the specified 32-step sub-windows, in the model and so
       in the RTL. The same burst decodes with 64-step sub-windows, with a
       full-trellis decoder and when combined with redundancy version 0.
       The requirements fix the sub-window at 32 steps.

   * - cover points ``cp_flag_sb_discarded``, ``cp_timeout_descriptor``,
       ``cp_desc_abort``, ``cp_desc_spare_id``, ``cp_cq_full_q1`` to
       ``cp_cq_full_q3``, ``cp_qreset_aborts_load`` (coverage)
     - Never hit by the tests on main: no valid COMBINE job at the top, no
       descriptor response held past the watchdog, a full completion ring on
       queue 0 only, and no queue reset while a job loads
       (doc/verification.rst lists the reachable lines behind them).
   * - cover point ``cp_stop_odd_abandons`` (coverage)
     - Iteration control takes a stop on decoder 2 at the end of the next
       half-iteration, because the CRC of the odd half-iteration is final
       only after that half-iteration's last write. The result and the
       reported count are those of the code definition, but the abandon path
       never runs and the stop costs one half-iteration of time.

Missed or unmeasured targets
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - target
     - state
   * - fixed point within 0.2 dB of floating-point log-MAP at BLER 1e-2
     - Measured with ``make ber`` (doc/ber.rst): 0.163 dB at K=1024 rate 1/3,
       0.185 dB at K=1024 rate 3/4, 0.082 dB at K=6144 rate 1/3 on the
       previous default table. K=6144 rate 3/4 was not measured (a run needs
       well over an hour), and K=6144 rate 1/3 was not repeated on the
       current table.

Missing features
----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - encoder
     - Not built. An encode descriptor that passes validation ends with
       DESC_INVALID, field OPCODE.
   * - soft-buffer manager, combining and write-back
     - Not built. COMBINE and HARQ are accepted and the job decodes from the
       burst alone. A COMBINE job reports SB_DISCARDED. No record is read or
       written. The directed tests from the protocol models wait for it.
   * - formal proofs of the scheduler and the DMA
     - The scheduler's buffer ownership and the DMA's ID retirement have no
       formal proof yet (doc/formal.rst).
   * - encode jobs and HARQ in the top-level test
     - Untested for lack of the units above.

Sign-off runs
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - run
     - state
   * - layout of the DMA, and of the whole block at two decoders
     - Not run. The SISO array at two decoders was placed and routed with
       every net routed, no router DRC violation and positive setup and hold
       slack at both corners (``make pnr PNR_UNIT=siso2``, see syn/README.rst).
   * - equivalence of the routed netlist to the RTL
     - Not proved. The check on the routed SISO array gave no answer within
       ten minutes and was stopped.
   * - gate-level test and start from unknown state in the second simulator
     - Not run. The macros have no simulation models yet.
