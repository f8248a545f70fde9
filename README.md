# Wakefield-FEC

Wakefield-FEC is a turbo encoder and decoder subsystem for a satellite gateway
ASIC, written in SystemVerilog. It takes encode and decode jobs from four
descriptor rings in system memory over one AXI4 master. A decode job
de-rate-matches the burst's LLRs into a ping-pong input buffer, optionally
combined with the stored HARQ record of its process, decodes it on eight
radix-4 max-log-MAP decoders, or with the log-MAP correction when the
descriptor asks for it, writes the payload and, when it fails with HARQ
set, writes the buffer back as the process's record. An encode job adds the
CRC, runs both component encoders and rate-matches the result to packed bits.
Every job ends with a completion record. One 400 MHz clock runs the whole
block. The code is an 8-state parallel concatenated code (RSC 15/13, CRC-24,
almost regular permutation interleaver, circular-buffer rate matching) with
K from 256 to 8,192 bits and rates from 1/3 to 5/6. A descriptor bit selects
instead an 8-state double-binary tail-biting code for the job, encode or
decode (RSC 15 with redundancy 13 and 11 over couples, circulation states,
a couple interleaver with its own table bank, no tail bits).

This is release 1.3. It adds the soft-output export to release 1.2: a decode
job can write the extrinsic LLR of every position of its burst back to
memory for an iterative demapper. Release 1.2 added log-MAP correction as a
run-time option of each decode job to release 1.1, which added the
double-binary code and confined a response that memory holds to the job it
belongs to. CAPS reads 0x13803408 (0x13803402 at two decoders). Every unit is
built and tested as listed below, and what fails, is missed or is weak is in
`doc/known_issues.rst`.

```
            AXI4-Lite                                          irq[3:0]
               |                                                   ^
        +------v----------------+   fetch / completion   +---------+------+
        |  wk_regs_queues       |<---------------------->|  wk_sched       |
        |  rings, arbiter,      |                        |  validate, HARQ |
        |  slots, interrupts    |                        |  interlock,     |
        +----+------------------+                        |  buffers, wdog  |
             | completion writes                         +-+----+----+---+-+
        +----v-------------------------------------------+ |    |    |   |
AXI4 <->|  wk_dma: 256-bit master, per-client IDs/FIFOs  | |encode|load |decode
        +--+--------+---------+-----------+---------+----+ |    |    |   |
   payload | encoded| records ^  LLR bytes|     out ^      |    |    |   |
        +--v--------+--+ +----v-----+ +---v---------+--+   |    |    |   |
        |  wk_encoder  | |wk_softbuf|<+ wk_rate_recovery|<--+----+    |   |
        |  CRC, 2 RSC, | |header,   | | walk, combine,  | write-back   |   |
        |  rate match  | |CRC-32    | | read-out        |              |   |
        +------^-------+ +----------+ +---+---------^---+              |   |
               +-------------------------+|words    |read-back         |   |
                                     +---v---------+---+               |   |
        +--------------+   routes    |  wk_llr_mem     |               |   |
        |  wk_il_agen  |------------>|  LLR ping-pong, |               |   |
        |  table, walk,|             |  extrinsic A/B, |               |   |
        |  conflicts   |             |  crossbars      |               |   |
        +--------------+             +-------+---------+               |   |
                                             | steps                   |   |
                                     +-------v-------+   +-------------v---v+
                                     | wk_siso_array |<--| wk_iter_ctrl     |
                                     | 8 x radix-4   |   | CRC, stop,       |
                                     | max-log-MAP   |   | output store     |
                                     +---------------+   +------------------+
```

The encoder reads the job's table entry for its interleaved pass.

## What the block contains

- Decode jobs end to end through the real units, from a descriptor in ring
  memory to output bytes and a completion record, checked bit for bit against
  the C reference model (`make test-top`).
- HARQ: record read with the header and CRC-32 checks, saturating combination
  of the record with the burst, the repeated walk after a CRC-32 mismatch,
  write-back of a failed decode with the header last, and the per-process
  interlock. Incremental redundancy over all four redundancy versions,
  refused, stale and torn records, and errors, timeouts and resets in every
  record phase are tested at the top, with every written record compared
  byte for byte with the model's (`make test-top`, `make test-sb`).
- Encode jobs through the real scheduler and DMA, interleaved with decodes,
  bit for bit against the model's encoder and rate matching, including a
  loopback through the model's channel into a decode job, errors and resets in
  every phase. Each encoder payload buffer returns its job's result as soon as
  the job ends, so a failed encode never waits for an older one (`make
  test-top`, `make test-enc`).
- The decoder core (SISO array, memories, crossbars, address generator,
  iteration control) against the model at K from 256 to 8,192, early
  termination on and off, both stopping decoders, saturated and erased bursts,
  entries that are not contention-free (`make test-deccore`, `make test-siso`).
- Descriptor validation, DMA read and write errors, the watchdog and the
  4,000-cycle fault bound (which the two-decoder build can exceed, known
  issues), queue reset in mid-job, global reset in
  mid-traffic and resets of one cycle from random state, interrupt coalescing, strict and weighted arbitration, the
  full register map, aborts timed by the design's own state in the early and
  late windows of the record read, rate recovery, write-back, scheduler and
  descriptor fetch, and configuration changes in flight
  (`make test-top`, 250 runs on fixed seeds, 182 of the full build and 68
  of the two-decoder build, with HARQ, encode and export jobs, both codes
  and both decoder modes mixed into the random traffic).
- Held AXI responses: each client uses one of its two AXI IDs at a time and
  moves to the other when a request is aborted, one write burst is kept for
  completion records and one read burst for descriptor fetches, a job's
  watchdog does not count while it waits behind another live job's request,
  and a completion write held for WDOG_LIMIT cycles puts its queue in ERROR.
  Tested at the top with a held response on each of the eight clients of
  release 1.2 (the soft-output client's in se_held and se_two_held), two
  held on one client (output drain, LLR read, write-back payload, and two
  write-backs stopped in turn with both record write IDs held), held
  completion writes, the kept bursts, WDOG_LIMIT
  at 0 and responses reordered across IDs in random traffic of both codes
  (`make test-top`, the hr_* runs), and in the DMA, register and
  soft-buffer benches (`make test-dma`, `make test-regs`, `make test-sb`).
- Formal proofs of the FIFO, the completion slots and the fetch arbiter
  (unbounded), and of the DMA reads and writes and the scheduler's buffer
  ownership and process interlock (bounded), each property also as an
  assertion in both simulators (`make formal`, `doc/formal.rst`).
- Layout of the SISO array, the DMA and the whole block at two decoders,
  each routed clean, timed at both corners and proved equal to its RTL
  (`make pnr`, `syn/README.rst`), with the sign-off gaps of the known issues.

What fails, is missed or is weak is listed in `doc/known_issues.rst`: among
others the 4,000-cycle fault figures, which hold for the full build and not
for the two-decoder layout build, the rate-5/6 burst of redundancy version 3
alone, which does not decode, the iterative-demapping accuracy of the export
with the max-log decoder, jobs held back while several held responses fill
the shared outstanding budget, which wait for memory to answer, and 11
dropped vias and two crossings without a via in the whole block's supply
grid.

## Double-binary tail-biting code

- Decode and encode jobs of the double-binary code through every unit, bit
  for bit against the model at both builds (`make test-siso`, `make
  test-deccore`, `make test-il`, `make test-enc`, `make test-sched`, `make
  test-sb`), and 29 top-level runs that mix both codes on all four queues
  with HARQ, table bank commits, errors, watchdog expiry and resets (`make
  test-top`). A K that is a multiple of 448, which has no circulation
  state, is refused with field code 9.
- The symbol a-priori values are clipped to 58, the largest value that the
  model's exhaustive span search proves safe for the 10-bit modulo compare
  (`make span-db`). The span of every compare is asserted in simulation.
- A burst of redundancy version 1 or 2 alone at rate 1/2 does not decode,
  in the model itself (known issues).

## Log-MAP mode

- Descriptor bit LOG_MAP (word 0 bit 13) puts one decode job of either code
  in log-MAP mode, with the correction of a table of the metric gap (3, 2, 1
  or 0) at 4 units per nat in every max. Max-log jobs keep every bit of
  release 1.1. CAPS bit 12 advertises the mode, and an encode with the bit
  is refused with field code 10.
- Bit for bit against the model at both builds (`make test-siso`, `make
  test-deccore`, `make test-regs`, `make test-sched`) and in 39 top-level
  runs of both codes and modes, with HARQ, processes that change mode,
  errors, held responses, resets and aborts (`make test-top`). The span
  proof gives the double-binary clip R_L = 55 (`make span-logmap`).
- The correction closes the add-compare-select loop in one 2.5 ns cycle at
  the slow corner (`make synth`), and the half-iteration stays exactly at
  its figure. Log-MAP mode is within 0.2 dB of floating-point log-MAP at all
  eight accuracy points but is not better than max-log mode at four of them
  (`make ber MODE=logmap`, known issues).

## Soft-output export

- Descriptor bit EXPORT (word 0 bit 14) makes a decode job of either code
  and mode write E signed bytes to SOFT_ADDR (words 8 and 9) in burst order:
  the a-posteriori LLR of each position less the burst's own LLR, saturated
  to plus or minus 31, the binary tail at 0. A combining job is taken
  against its burst, not the combined LLR. CAPS bit 13 advertises it, and
  EXPORT on an encode is refused with field code 11 (interface
  specification, code definition).
- The parity LLRs come from four more trees in the SISO array's existing
  output stages, the export areas sit on macros beside the channel LLR
  banks, and one read-out walk feeds the record write-back and a fifth DMA
  write client (IDs 8 and 9). Every write client stops at its first error
  response. A read-out stopped by an error of its job, the decoded output's
  included, waits for every write it issued before the job's record, and a
  record payload already handed over whole still gets its header. The HARQ interlock ends with the record part of a read-out, so
  the next job of the process need not wait for the soft output.
- Bit for bit against the model in every unit bench that the export touches
  and in 86 top-level runs: both codes and modes, early stops, saturation,
  combining, write-back, errors at K=8192, errors of the decoded output
  beside held record and soft-output writes, held soft-output responses,
  watchdog expiry in phase 10, resets in the read-out, a repeated walk and
  random traffic (`make test-top`). Every soft-output burst is checked at
  the memory port as it happens, and every completion record other than a
  TIMEOUT must follow the responses of its job's output and record writes. The synthesized netlists of both sizes run
  exports of both codes from unknown state (`make gate-top`).
- The throughput targets hold with EXPORT on every job (`make perf`). The
  iterative-demapping accuracy target is missed with the max-log decoder,
  and in log-MAP mode the loop runs ahead of the floating-point one (`make
  ber-bicm`, known issues).

## Measured results

Every figure below names the make target that measured it. The throughput,
synthesis, layout, gate-level, coverage, mutant and `make ci` rows were
measured on the release 1.3 RTL. The coverage, mutant and `make ci` rows come
from one clean-clone `make ci` (through `.ci/run`, empty HOME) of main. The
`make synth`, whole-block layout and gate-level rows of release 1.3 are of the
release 1.3 RTL with the read-out stopped, not aborted, on an error of its
job. The SISO array and DMA layouts were run before the interlock's release
at the end of the record part, the abort after the walk and that stop, none
of which touches either unit. The error-rate rows of the BPSK
sweeps are of the release 1.2 model, whose decoder arithmetic the export did
not change, and the log-MAP gate-level row is of release 1.2. The layouts
ran beside other jobs, and their times are in `syn/README.rst`.

| figure | target | measured | make target |
|---|---|---|---|
| decoded bits per clock (K bits per job), K=6144, rate 1/3, 6 iterations, early termination off, 80-cycle memory latency | 1.0 | 1.124 | `make perf` |
| the same with COMBINE and a write-back on every job | 1.0 | 1.123 | `make perf` |
| the same with an encode job on another queue beside each decode | 1.0 | 1.124 | `make perf` |
| decoded bits per clock, K=512, same conditions | 0.45 | 0.575 | `make perf` |
| double-binary decoded bits per clock, K=6144 and K=512, same conditions | 1.0 and 0.45 | 1.085 and 0.471 | `make perf` |
| log-MAP decoded bits per clock, K=6144 and K=512, same conditions | 1.0 and 0.45 | 1.123 and 0.572 | `make perf` |
| log-MAP double-binary decoded bits per clock, K=6144 and K=512, same conditions | 1.0 and 0.45 | 1.087 and 0.473 | `make perf` |
| soft-output export on every job, decoded bits per clock, K=6144, binary and double-binary, max-log and log-MAP | 1.0 | 1.124, 1.086, 1.123 and 1.085 | `make perf` (se_perf_6144, se_db_perf_6144, se_lm_perf_6144, se_lm_db_perf_6144) |
| the same at K=512 | 0.45 | 0.518, 0.472, 0.521 and 0.472 | `make perf` (se_perf_512, se_db_perf_512, se_lm_perf_512, se_lm_db_perf_512) |
| export and write-back on every job, K=6144, binary | none | 1.124 | `make perf` (se_wb_perf_6144) |
| two decoders, K=6144 and K=512, binary and double-binary, max-log and log-MAP, without export | none | 0.301 and 0.239, 0.298 and 0.220, 0.301 and 0.239, 0.298 and 0.219 | `make perf` |
| the same with export on every job | none | 0.300 and 0.239, 0.298 and 0.219, 0.301 and 0.239, 0.298 and 0.219 | `make perf` |
| encoded information bits per clock, back-to-back encodes, rate 1/3, K=6144 and K=512 | none | 3.803 and 2.567 | `make perf` |
| the same for double-binary encodes | none | 3.808 and 2.550 | `make perf` |
| clocks per half-iteration, K=6144, both modes | K/16 + 40 = 424 | 424 | `make test-deccore` |
| clocks per double-binary half-iteration, K=6144, both modes | K/16 + 56 = 440 | 440 | `make test-deccore` |
| cycles added by a record refused on its CRC-32 (repeated walk), K=8192 | 4,000 | 3,352 | `make test-top` (`harq_walk`) |
| cycles added by a record refused on its CRC-32 in a stream of export jobs, K=6144 | 4,000 | 2,726 | `make test-top` (`se_walk_repeat`) |
| cycles from a soft-output or record write error at K=8192 to the job's end, both builds | 4,000 | 23 to 40 | `make test-top` (`se_write_errors`) |
| iterative demapping, fixed point with the exported bytes against floating point at BLER 1e-2, 16-QAM, K=1024, rate 1/2, four passes of four iterations, binary and double-binary | 0.2 dB | 0.415 and 0.352 dB in max-log mode (missed, known issues); 0.019 and 0.018 dB with the bytes weighted by 3/8 and 1/4 in the demapper; in log-MAP mode 0.151 and 0.155 dB ahead of floating point | `make ber-bicm` (doc/ber.rst) |
| the same at the combining point, two bursts (redundancy versions 0 and 2) | 0.2 dB | 0.950 and 0.947 dB in max-log mode (missed, known issues); 0.025 dB ahead of floating point in log-MAP mode (binary) | `make ber-bicm COMBINE=own` (doc/ber.rst) |
| gain of four demapping passes over one, same runs | none | 1.024 and 0.784 dB (1.420 and 1.110 dB with the bytes weighted by 3/8) | `make ber-bicm` |
| worst setup slack at the slow corner before layout, full size, 2,500 ps clock | 0 or more | +357.0 ps (descriptor fetch, end address of the LLR input) | `make synth` |
| the same for the add-compare-select loop with the log-MAP correction, full size, release 1.2 | 0 or more | +655 ps | `make synth` |
| SISO array at two decoders, placed and routed: setup and hold slack at WC / BC | 0 or more | +874 / +1,488 ps, +68 / +12 ps | `make pnr PNR_UNIT=siso2` |
| DMA, placed and routed: setup and hold slack at WC / BC | 0 or more | +544 / +1,221 ps, +31 / +6 ps | `make pnr PNR_UNIT=dma` |
| whole block at two decoders, placed and routed: setup and hold slack at WC / BC, router DRC violations | 0 or more, 0 | +396 / +881 ps, +45 / +11 ps, 0 | `make pnr PNR_UNIT=fec2` |
| supply grid of the whole block at two decoders: vias removed, crossings without a via | none | 11 at two spots, 2 (known issues) | `make pnr PNR_UNIT=fec2` |
| routed SISO array, DMA and whole block at two decoders, proved equal to their RTL | proof | proved, all three (18 s, 17 s and 253 s) | `make pnr PNR_UNIT=siso2`, `make pnr PNR_UNIT=dma`, `make pnr PNR_UNIT=fec2` |
| synthesized two-decoder netlist from unknown state: smoke test, and control outputs unknown after reset | pass, 0 | pass (gate_smoke with a double-binary decode and encode, 42 of 42 checks), 0 of 26,740 cycles | `make gate-top` |
| the same with write-backs and exports of both codes | pass, 0 | pass (134 of 134 checks), 0 of 30,009 cycles | `make gate-top` (gate_export) |
| the same with log-MAP decodes of both codes changing mode within a process, release 1.2 | pass, 0 | pass (lm_harq_mode_change, 185 of 185 checks), 0 of 104,346 cycles | `make gate-top GATE_RUN=lm_harq_mode_change:1` |
| synthesized eight-decoder netlist from unknown state, gate_smoke and gate_export | pass, 0 | pass (42 of 42 and 134 of 134 checks), 0 of 8,026 and 0 of 12,732 cycles | `make gate-top GATE_SIZE=full` |
| fixed point against floating-point log-MAP at BLER 1e-2, K=1024 rate 1/3 and 3/4, K=6144 rate 1/3 and 3/4 | 0.2 dB | 0.163, 0.185, 0.083 and 0.098 dB | `make ber`, `make ber E=1366`, `make ber K=6144`, `make ber K=6144 E=8192` |
| the same for the double-binary code | 0.2 dB | 0.151, 0.104, 0.123 and 0.132 dB | `make ber CODE=db`, with `E=1366`, `K=6144`, `K=6144 E=8192` |
| log-MAP mode against floating-point log-MAP at BLER 1e-2, the same four points, binary code (max-log mode beside) | 0.2 dB | 0.111, 0.197, 0.038 and 0.103 dB (0.991, 3.341, 0.904 and 3.147 dB against 1.043, 3.328, 0.949 and 3.142 dB) | `make ber MODE=logmap DECODERS=fixed`, with `E=1366`, `K=6144`, `K=6144 E=8192` |
| the same for the double-binary code | 0.2 dB | 0.146, 0.101, 0.123 and 0.147 dB (1.124, 3.008, 1.079 and 2.768 dB against 1.129, 3.011, 1.078 and 2.753 dB) | `make ber CODE=db MODE=logmap DECODERS=fixed`, with `E=1366`, `K=6144`, `K=6144 E=8192` |
| line and branch coverage of rtl/ | 90% | 99.2% and 98.6%, 152 of 152 cover points (266 runs, db_loopback_rv12 known) | `make coverage` |
| mutants killed | every row, at most 2 waived | 55 of 66 killed, the other 11 proved equivalent by tools (M03, M06, M09, M41, M42, M43, M44, M47, M51, M60, M63), none waived; rows M52 to M66 are drawn on the lines of releases 1.1 to 1.3 | `make mutants`, `make mutants-equiv` |
| `make ci` on a clean clone with an empty HOME, eight cores | half an hour | 1,224 s, and 2,858 s in an earlier run of the same RTL (known issues) | `make ci` (through `.ci/run`) |

The fixed-point against floating-point comparison is in `doc/ber.rst`, and
the formal proofs are in `doc/formal.rst`. Synthesis and layout details are in
`syn/README.rst`, and the tools that run them in `tools/README.rst`.

## Use

```
make ci        # every stage below side by side on all cores, as CI runs it
make lint      # Verilator -Wall and slang on both builds
make test      # unit and top-level tests, in two simulators
make elab      # synthesis read of the whole design: latches, loops, drivers
make formal    # SymbiYosys proofs
make coverage  # line, branch and cover-point coverage
make mutants   # deliberate test bugs on copies of the tree
make perf      # throughput runs, outside CI
make synth     # full-size synthesis and timing, outside CI
make pnr       # layout, outside CI (syn/README.rst)
make gate-top  # synthesized netlist (GATE_SIZE=fec2 or full) in the smoke and export tests from unknown state, outside CI
make ber       # fixed point against floating point on every core, outside CI
make ber-bicm  # iterative demapping with the soft output, outside CI
make span-logmap  # span proof of log-MAP mode, outside CI
make model     # protocol models, outside CI
```

`make ci` runs lint, elab, formal, coverage, mutants and the tests under one
`make -k -j` job server (`CI_JOBS`, all cores by default), with each
target's output kept together, so every stage reports before the run fails.
The top-level, decoder-core, interleaver, register, scheduler, SISO and
formal-harness tests take their verdicts from the coverage runs, which repeat
each of their runs with the same arguments, so those builds and runs happen
once. The other tests run as in `make test`. `make mutants` also runs the
equivalence proofs of the surviving mutants (`make mutants-equiv`).

The build needs Verilator 5.052, slang, SymbiYosys with Yosys, Python 3, a C
compiler, and the synthesis tool and second simulator named in
`tools/README.rst`. Simulator builds go through ccache when it is installed
(CI installs it). `make model` also needs the Debian package rumur. The two
parameters of `wk_fec` are `NumSiso` (8, or 2 for the reduced layout build)
and the package's `KMax` (8,192).

## Documents

- `doc/interface.rst`: ports, registers, rings, descriptor and completion
  formats, errors and resets.
- `doc/code.rst`: the code and the fixed-point decoder.
- `doc/units.rst`: units and their interfaces.
- `doc/harq_protocol.rst`: the soft-buffer record protocol and its models.
- `doc/design_review.rst`: review findings and what covers them.
- `doc/verification.rst`: the test plan, cover points and coverage.
- `doc/ber.rst`: fixed point against floating point.
- `doc/formal.rst`: the formal proofs.
- `doc/known_issues.rst`: failing checks, missed targets and weaknesses.
- `sw/include/wk_fec_regs.h`: the register header.
