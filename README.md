# Wakefield-FEC

Wakefield-FEC is a turbo decoder subsystem for a satellite gateway ASIC, written
in SystemVerilog. It takes decode jobs from four descriptor rings in system
memory over one AXI4 master, de-rate-matches each burst's LLRs into a ping-pong
input buffer, decodes it on eight radix-4 max-log-MAP decoders, and writes the
payload and a completion record per job. One 400 MHz clock runs the whole
block. The code is an 8-state parallel concatenated code (RSC 15/13, CRC-24,
almost regular permutation interleaver, circular-buffer rate matching) with
K from 256 to 8,192 bits and rates from 1/3 to 5/6.

```
            AXI4-Lite                                     irq[3:0]
               |                                              ^
        +------v----------------+   fetch / completion   +----+------+
        |  wk_regs_queues       |<---------------------->|  wk_sched  |
        |  rings, arbiter,      |                        |  validate, |
        |  slots, interrupts    |                        |  buffers,  |
        +----+------------------+                        |  watchdog  |
             | completion writes                         +--+------+--+
        +----v-----------------------------------------+   | load | decode
AXI4 <->|  wk_dma: 256-bit master, per-client IDs/FIFOs|   |      |
        +----+------------------------------------+---+   |      |
             | LLR bytes                           ^ out   |      |
        +----v-------------+  words   +------------+--+    |      |
        | wk_rate_recovery |--------->|  wk_llr_mem   |<---+      |
        +------------------+          |  LLR ping-pong|           |
                          routes      |  extrinsic A/B|           |
        +--------------+ -----------> |  crossbars    |           |
        |  wk_il_agen  |              +-------+-------+           |
        |  table, walk,|                      | steps             |
        |  conflicts   |              +-------v-------+   +-------v------+
        +--------------+              | wk_siso_array |<--| wk_iter_ctrl |
                                      | 8 x radix-4   |   | CRC, stop,   |
                                      | max-log-MAP   |   | output store |
                                      +---------------+   +--------------+
```

## What works on main

- Decode jobs end to end through the real units, from a descriptor in ring
  memory to output bytes and a completion record, checked bit for bit against
  the C reference model (`make test-top`).
- The decoder core (SISO array, memories, crossbars, address generator,
  iteration control) against the model at K from 256 to 8,192, early
  termination on and off, both stopping decoders, saturated and erased bursts,
  entries that are not contention-free (`make test-deccore`, `make test-siso`).
- Descriptor validation, DMA read and write errors, the watchdog and the
  4,000-cycle fault bound, queue reset in mid-decode, global reset in
  mid-traffic, interrupt coalescing, strict and weighted arbitration and the
  full register map (`make test-top`, 23 runs on fixed seeds).

## Not built yet

- The encoder: encode descriptors end with DESC_INVALID, field OPCODE.
- The soft-buffer manager: COMBINE and HARQ are accepted, but no record is
  read or written, and a COMBINE job reports SB_DISCARDED.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| decoded bits per clock, K=6144, rate 1/3, 6 iterations, early termination off, 80-cycle memory latency | 1.0 | 1.129 | `make perf` |
| decoded bits per clock, K=512, same conditions | 0.45 | 0.590 | `make perf` |
| clocks per half-iteration, K=6144 | K/16 + 40 = 424 | 422 | `make test-deccore` |
| worst setup slack at the slow corner before layout, full size, 2,500 ps clock | 0 or more | +483 ps | `make synth` |
| SISO array at two decoders, placed and routed: setup and hold slack at WC / BC | 0 or more | +1,270 / +1,662 ps, +68 / +14 ps | `make pnr PNR_UNIT=siso2` |
| fixed point against floating-point log-MAP at BLER 1e-2, K=1024, rate 1/3 and 3/4 | 0.2 dB | 0.163 and 0.185 dB | `make ber`, `make ber E=1366` |
| line and branch coverage of rtl/ | 90% | 98.7% and 97.0%, 56 of 65 cover points | `make coverage` |
| mutants killed | 30, at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |

The fixed-point against floating-point comparison is in `doc/ber.rst`, and
the formal proofs are in `doc/formal.rst`. Synthesis and layout details are in
`syn/README.rst`, and the tools that run them in `tools/README.rst`.

## Use

```
make ci        # what CI runs: lint, test, elab, formal, coverage and mutants (about 20 minutes)
make lint      # Verilator -Wall and slang on both builds
make test      # unit and top-level tests, in two simulators
make elab      # synthesis read of the whole design: latches, loops, drivers
make formal    # SymbiYosys proofs
make coverage  # line, branch and cover-point coverage
make mutants   # deliberate test bugs on copies of the tree
make perf      # throughput runs, outside CI
make synth     # full-size synthesis and timing, outside CI
make pnr       # layout, outside CI (syn/README.rst)
make ber       # fixed point against floating point, outside CI
make model     # protocol models, outside CI
```

The build needs Verilator 5.052, slang, SymbiYosys with Yosys, Python 3, a C
compiler, and the synthesis tool and second simulator named in
`tools/README.rst`. `make model` also needs the Debian package rumur. The two parameters of `wk_fec` are `NumSiso` (8,
or 2 for the reduced layout build) and the package's `KMax` (8,192).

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
- `doc/known_issues.rst`: failing checks, missed targets and missing features.
- `sw/include/wk_fec_regs.h`: the register header.
