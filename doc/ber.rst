Error-rate runs
===============

We measure what the fixed-point rules of the code definition cost by decoding
the same noisy bursts twice: once with the fixed-point decoder of the reference
model, which the RTL matches bit for bit, and once with a floating-point
log-MAP decoder. The figure we compare is the Eb/N0 at which each decoder
reaches a block error rate of 1e-2, and the gap is the fixed-point crossing
minus the floating-point one. The requirements allow 0.2 dB at K=1024 and
K=6144, rates 1/3 and 3/4, eight iterations. These runs are outside CI because
they take minutes to hours.

Set-up
------

Every block gets a random payload of K-24 bits and its CRC, and is encoded with
the default table entry for K. The burst is E positions of the circular buffer
from redundancy version 0, so E = 3K + 12 sends the whole buffer (rate 1/3)
and a smaller E punctures the parity (rate K/E). Rate 3/4 uses E = ceil(4K/3),
which is 1366 for K=1024 and 8192 for K=6144. The bits are sent as BPSK over
an AWGN channel.

Eb counts payload bits, so Es/N0 = Eb/N0 + 10 log10((K-24)/E). The channel
LLR of a received value y with noise variance sigma^2 is 2y/sigma^2. The
fixed-point decoder gets round(4 * 2y/sigma^2), which is saturated to a byte
and then to [-31, 31] on entry as the code definition requires. The
floating-point decoder gets 2y/sigma^2 unquantized. Both decoders see the same
noise samples for a given block.

Both decoders run the same number of full iterations, eight unless stated,
with early termination off. The fixed-point decoder uses eight windows. A
block is in error when any payload bit differs. Each Eb/N0 point stops after
100 block errors or 10,000 blocks. The sweep goes up in steps of 0.1 dB until
a point falls under 1e-2, and the crossing is interpolated linearly in log
BLER between the last two points.

Spreading a point over cores
----------------------------

Block n of the point at x dB is seeded with (round(100x) + 1000) * 2^32 + n,
which fixes its payload and its noise. The seed depends on nothing else, so
the worker count changes no block. Worker processes take blocks one at a time
and return each outcome as it is decoded. The outcomes are then counted in
block order, and the point stops at the block that brings the count to 100
errors, or at block 10,000. A point therefore uses exactly the same blocks on
one core as on eight, and an outcome that arrives for a block past the stop is
dropped. The fixed-point and floating-point sweeps share the workers, and a
free worker takes the next block of the sweep that has fewer blocks in flight.

For example, a sweep at K=256 and rate 1/3 with the fixed-point, the
floating-point and the eight-segment floating-point decoders gave the same
points, block counts and crossings (1.832, 1.691 and 1.750 dB) on one worker
and on four. That was the program behind ``make ber``, run as
``wk_ber ber -k 256 -e 780 -b 1.0 -d fixed,float,float-seg`` with ``-j 1``
and ``-j 4``.

Running a sweep
---------------

A run is started with ``make ber`` and these variables:

============  ==============================================  ==========
variable      meaning                                         default
============  ==============================================  ==========
``CODE``      ``db`` for the double-binary code               binary
``MODE``      ``logmap`` for the fixed-point decoder in       ``maxlog``
              log-MAP mode
``K``         block size                                      1024
``E``         burst length, which sets the rate               3K + 12,
                                                              3K for db
``ITER``      iterations                                      8
``SCALE``     fixed-point LLR scale                           4
``START``     first Eb/N0 point in dB, or one per decoder     0.5
              (fixed, then float)
``WORKERS``   worker processes                                all cores
``DECODERS``  ``fixed`` or ``float`` to run one curve         both
============  ==============================================  ==========

For example ``make ber K=6144 E=8192 START=2.4 WORKERS=4`` measures K=6144
at rate 3/4 on four cores. The run prints every point of both curves, one
summary line per decoder and the gap, and writes them to
``build/model/ber_k<K>_e<E>_i<ITER>_s<SCALE>.log``, with ``_logmap`` before
``.log`` in log-MAP mode and ``_fixed`` or ``_float`` when one curve is run. It
fails when a curve has no crossing within 40 points. After a max-log sweep of
both curves of the binary code the same target repeats the metric span search
of the code definition.

Every five minutes a run prints the errors counted so far in the open points,
and it prints the same lines when it is stopped with SIGTERM or Ctrl-C. A
stopped run can go on from its open points with one ``START`` value per
decoder (``START=3.0,2.6``), and the points it then gives are those of one
uninterrupted run. Note that such a run interpolates only between its own
points, so a crossing that falls between the two parts is worked out by hand
from both logs.

Results
-------

All runs below used eight iterations, LLR scale 4 and the default table as it
stands, with two workers at K=1024 and four at K=6144. They were first made
on the reference model of release 1.0. For release 1.1, whose model gained
the double-binary decoder in the same sources, all four were run again
uninterrupted from the default start of 0.5 dB with three workers (``make
ber``, ``make ber E=1366``, ``make ber K=6144`` and ``make ber K=6144
E=8192``), and every crossing came out the same to the last digit, because
each point decodes the same blocks.

======  ======  =====  ==========  ==========  ========  ============================================
K       E       rate   fixed (dB)  float (dB)  gap (dB)  command
======  ======  =====  ==========  ==========  ========  ============================================
1024    3084    1/3    1.043       0.880       0.163     ``make ber``
1024    1366    3/4    3.328       3.144       0.185     ``make ber E=1366 START=2.9``
6144    18444   1/3    0.949       0.866       0.083     ``make ber K=6144 START=0.6``
6144    8192    3/4    3.142       3.044       0.098     ``make ber K=6144 E=8192 START=2.4``
======  ======  =====  ==========  ==========  ========  ============================================

The floating-point curve at K=6144 and rate 3/4 falls slowly (2.42e-2 at
2.8 dB, 1.91e-2 at 2.9 dB, 1.28e-2 at 3.0 dB and 7.3e-3 at 3.1 dB), which
made it the longest run. The rate-1/3 row repeats the 0.082 dB that the entry
before the offset of 2 gave (0.940 and 0.857 dB then).

Both K=6144 runs were stopped once and resumed from their open points, so
their logs come in two parts. Every crossing falls within a second part, so
the runs computed them as usual.

Because the seed of a block does not depend on the first point, a later
``START`` only drops the points below it. Note that the margin at K=1024 and
rate 3/4 is small compared with the noise of the run. Near 1e-2 a point of 100
errors has a relative spread of about 10 %, which moves the interpolated
crossing by a few hundredths of a dB.

We looked at where the rate-3/4 loss goes by decoding the same 4,000 blocks
at K=1024 and 3.4 dB with modified copies of the model. These are the block
error counts:

=====================================================  ======
decoder                                                errors
=====================================================  ======
fixed point as defined (eight windows, 32-step         24
sub-windows)
fixed point, one window and no sub-windows             20
fixed point, log-MAP correction, no a-priori scaling   19
floating-point max-log-MAP, a-priori scale 3/4         17
floating-point log-MAP                                 12
=====================================================  ======

The full-trellis fixed-point decoder is close to floating-point max-log (20
errors against 17), so the quantization costs little. The rest is the split
into windows, whose boundary metrics come from the previous iteration, and the
max-log approximation. The log-MAP correction tried adds 3, 2, 1 or 0 to the
larger of two candidates when they differ by 0, 1 to 3, 4 to 8, or more (in
channel LLR units at scale 4), at every compare of the state metrics and of
the step-pair output, and passes the extrinsic on without the 3/4 scaling.
Note that La can then reach 127, for which the span search gives 567, so it
would need 11-bit state metrics. The code definition is unchanged, and these
comparison runs are not a make target.

Iteration counts other than eight were not run.

Double-binary code
------------------

``make ber CODE=db`` runs the same comparison for the double-binary
tail-biting code (code definition, Double-binary tail-biting code). The set-up
is the one above, with the default entry of the double-binary bank. The
circular buffer has 3K positions, so rate 1/3 is E = 3K (3072 and 18432), and
rate 3/4 is again E = ceil(4K/3) (1366 and 8192). The fixed-point decoder uses
eight windows and the a-priori clip R = 58, and its log is
``build/model/ber_db_k<K>_e<E>_i<ITER>_s<SCALE>.log``. The target runs no span
search after the sweep, which is ``make span-db`` (code definition, Span
bound).

The floating-point decoder is the symbol log-MAP decoder
``wk_db_decode_float``. Each component decoder runs the whole trellis of N
couples with exact symbol MAP: its recursions run on probabilities scaled to
sum 1 at every step, which is the log-sum-exp over all paths (max* with its
log correction). The tail-biting is handled by a wrap-around pre-run in every
half-iteration: the alpha at couple 0 is what the alpha recursion reaches over
the last 256 couples from uniform metrics, and the beta at couple N what the
beta recursion reaches over the first 256 couples (the whole block when N is
smaller). The decoders exchange the three symbol extrinsics of a couple
unscaled and unclipped, with the exchange of odd steps of the fixed-point
decoder, and the bit decisions come from decoder 2's symbol probabilities.
It runs eight iterations without early stop.

All four runs used eight iterations, LLR scale 4 and two workers, two runs at
a time on a two-core machine shared with other jobs, on the reference model
of commit deab454. Every gap is within the 0.2 dB of the requirements:

======  ======  =====  ==========  ==========  ========  ================================================
K       E       rate   fixed (dB)  float (dB)  gap (dB)  command
======  ======  =====  ==========  ==========  ========  ================================================
1024    3072    1/3    1.129       0.978       0.151     ``make ber CODE=db START=0.6 WORKERS=2``
1024    1366    3/4    3.011       2.907       0.104     ``make ber CODE=db E=1366 START=2.4 WORKERS=2``
6144    18432   1/3    1.078       0.956       0.123     ``make ber CODE=db K=6144 START=0.5 WORKERS=2``
6144    8192    3/4    2.753       2.621       0.132     ``make ber CODE=db K=6144 E=8192 START=2.2
                                                         WORKERS=2``
======  ======  =====  ==========  ==========  ========  ================================================

The K=1024 runs took about 4 minutes each and the K=6144 runs about 14
minutes. As for the binary code, a point of 100 errors near 1e-2 moves the
interpolated crossing by a few hundredths of a dB.

We looked at where the loss goes at K=1024 and rate 1/3 by decoding the same
2,000 blocks at 1.0 dB with modified copies of the model (not a make target).
These are the block error counts:

===========================================================  ======
decoder                                                      errors
===========================================================  ======
fixed point as defined (eight windows, 32-couple             64
sub-windows)
fixed point, one window, 32-couple sub-windows               56
fixed point, one window and no sub-windows                   40
floating-point max-log-MAP, a-priori scale 3/4, whole        36
trellis with the wrap-around pre-run
floating-point symbol log-MAP                                18
===========================================================  ======

The quantization costs little (40 against 36). The split into 32-couple
sub-windows, whose betas start from the previous iteration, costs the most,
and the max-log approximation the rest. In 400 blocks at 0.9 dB with one
window, a clip of 127 in place of R = 58 (and the span check off) changed no
count, with or without sub-windows, so the clip is not the cause either.

The double-binary search for the a-priori clip is ``make span-db``, with the
variables ``SPAN_R`` (the range of R to bisect, ``31,62``), ``SPAN_DEPTH``
(the deepest window, 4) and ``WORKERS`` (threads, 2). It fails when the R it
finds is not ``WK_DB_APR_CLIP``, and writes ``build/model/span_db.log``.

Log-MAP mode
------------

``make ber MODE=logmap`` puts the fixed-point decoder in log-MAP mode (code
definition, Log-MAP mode), with the a-priori scale of 3/4 as in max-log mode
and the double-binary clip R_L = 55. Everything else is the set-up above,
with LLRs at 4 units per nat, which is the scale that the correction table
assumes. The floating-point decoders do not depend on the mode, and every
block is seeded by its point and index alone, so we ran the fixed-point
curve only (``DECODERS=fixed``) and compare it with the floating-point
crossings of the tables above. As a check, the floating-point curves of
binary K=1024 at rate 1/3 and double-binary K=1024 at rate 3/4 were run
again on the same model (``make ber DECODERS=float START=0.6`` and ``make
ber CODE=db E=1366 DECODERS=float START=2.5``) and gave the same
crossings to the last digit (0.880 and 2.907 dB).

All eight runs used eight iterations, LLR scale 4 and four workers, one run
at a time on an eight-core machine shared with synthesis and simulation
jobs. Each command below also takes ``MODE=logmap DECODERS=fixed
WORKERS=4``:

======  ======  ======  =====  ============  ==========  ========  =============  ======================================
code    K       E       rate   log-MAP (dB)  float (dB)  gap (dB)  max-log (dB)   command
======  ======  ======  =====  ============  ==========  ========  =============  ======================================
binary  1024    3084    1/3    0.991         0.880       0.111     1.043          ``make ber START=0.6``
binary  1024    1366    3/4    3.341         3.144       0.197     3.328          ``make ber E=1366 START=2.8``
binary  6144    18444   1/3    0.904         0.866       0.038     0.949          ``make ber K=6144 START=0.6``
binary  6144    8192    3/4    3.147         3.044       0.103     3.142          ``make ber K=6144 E=8192 START=2.6``
db      1024    3072    1/3    1.124         0.978       0.146     1.129          ``make ber CODE=db START=0.6``
db      1024    1366    3/4    3.008         2.907       0.101     3.011          ``make ber CODE=db E=1366 START=2.5``
db      6144    18432   1/3    1.079         0.956       0.123     1.078          ``make ber CODE=db K=6144 START=0.6``
db      6144    8192    3/4    2.768         2.621       0.147     2.753          ``make ber CODE=db K=6144 E=8192
                                                                                  START=2.2``
======  ======  ======  =====  ============  ==========  ========  =============  ======================================

Every gap is within the 0.2 dB of the requirements, the binary K=1024 rate
3/4 point by 0.003 dB only. The max-log column repeats the fixed-point
crossings above, which the RTL still matches in max-log mode. The K=1024
runs took 1.3 to 5.3 minutes and the K=6144 runs 7 to 17 minutes.

Log-MAP mode gains the most in the binary code at rate 1/3 (0.052 dB at
K=1024 and 0.045 dB at K=6144), and little or nothing elsewhere. It is not
better than max-log mode at four points:

======  ======  =====  ============  =============
code    K       rate   log-MAP (dB)  max-log (dB)
======  ======  =====  ============  =============
binary  1024    3/4    3.341         3.328
binary  6144    3/4    3.147         3.142
db      6144    1/3    1.079         1.078
db      6144    3/4    2.768         2.753
======  ======  =====  ============  =============

The double-binary code gains 0.005 and 0.003 dB at K=1024. All these
differences are under the spread of a point of 100 errors, a few
hundredths of a dB, so the runs do not tell the two modes apart there. We
think two things keep the gain small. The loss analyses above put most of
the loss at rate 3/4 and in the double-binary code in the window split,
which both modes share. And the 3/4 scaling of the a-priori values, which
the requirements fix for both modes, is there to offset the optimism of
max-log, so in log-MAP mode it weakens the extrinsics.

For the second point we ran one comparison outside the make targets, on a
copy of the model whose a-priori scale is 1 in log-MAP mode (the clip R_L =
55 still applies, so the span proof holds, and the model's span check
passed on every compare). The double-binary code at K=1024 and rate 1/3,
with the blocks of ``make ber CODE=db START=0.6 MODE=logmap
DECODERS=fixed``, crossed 1e-2 at 1.099 dB, against 1.124 dB at scale 3/4
and 1.129 dB in max-log mode. Scale 1 therefore gains another 0.025 dB
there, which is also close to the spread of the run. The binary code was
not run at scale 1, because its a-priori values would then reach 127, for
which the span bound is above 511. The decoder does not offer scale 1.

Comparing window splits
-----------------------

``make ber-window`` sends one burst through the fixed-point decoder and
floating-point log-MAP decoders that differ from the full-trellis one only in
how they split the trellis. It exists for the rate-5/6 burst from redundancy
version 3, whose results are in the code definition (Rate 5/6 from redundancy
version 3 alone). The floating-point split decoders follow the boundary table
of the code definition with float metrics, and the decoders are:

=======================  ====================================================
decoder                  split
=======================  ====================================================
``fixed``                the fixed-point decoder, eight windows
``float``                full trellis
``float-sub32``          eight windows, 32-step sub-windows, boundaries from
                         the previous iteration
``float-sub64``          the same with 64-step sub-windows
``float-sub32-warm32``   32-step sub-windows whose beta starts 32 steps past
                         the sub-window end from uniform metrics, in every
                         iteration (the tail beta where that passes step K)
``float-seg``            eight windows without sub-windows
=======================  ====================================================

The target takes ``K``, ``E``, ``ITER``, ``WORKERS`` and these variables:

==============  =================================================  =================
variable        meaning                                            default
==============  =================================================  =================
``RV``          redundancy version                                 3
``E``           burst length                                       ceil(6K/5)
``SCALE``       fixed-point LLR scale                              2
``START``       first Eb/N0 point in dB                            5
``STEP``        distance between points in dB                      0.25
``DECODERS``    comma-separated list from the table above          the first five
``ENTRY``       table entry ``P,Q0,Q1,Q2,Q3`` instead of the       default entry
                default one
==============  =================================================  =================

The scale of 2 is the one of the model test that sends this burst. Before
the sweep the run prints the rank over GF(2) of the map from the K block bits
to the E burst bits, which is K when the burst determines the block. A curve
without a crossing is a result here, not a failure, and the run writes
``build/model/ber_window_k<K>_e<E>_rv<RV>_s<SCALE>.log``.

Default table
-------------

Entries 3 to 127 of the default table are almost regular permutations with the
dither of the reference thesis (*Classical turbo codes and interleaver
design*, section 3.4.2)::

    Q[r] = 4 * (alpha[r] * P + beta[r]) mod K,   alpha[r], beta[r] in 0..8,   alpha[0] = beta[0] = 0

Every Q then gets 2 added, which keeps the spread (see below). Because every Q
is 2 modulo 4 and P is odd, every entry is a bijection and meets the stronger
contention-free rule (all four Q have one parity). The generator
(``make model-table``) considers every P that is coprime with K and every
choice of alpha and beta, keeps the entries whose four Q are distinct and not
an arithmetic progression, since those make the permutation regular or close
to it, and takes the one with the largest minimum spread. At equal spread the
smaller P wins, and for one P the first (alpha[1], beta[1], alpha[2], beta[2],
alpha[3], beta[3]) in lexicographic order wins. The search is exhaustive with
branch and bound and takes under a minute on two cores. A plain enumeration of
every candidate at K=256 and K=320 picks the same entries.

The offset of 2 is for punctured bursts. Rate matching sends the parity of
sub-block columns 0, 16, 8, 24, 4 and 20 first, so a burst of rate 3/4 from
redundancy version 0 carries parity only for steps 0 modulo 4, in both codes.
With Q = 0 modulo 4 the interleaved code's step 4m carries a block bit that
is also 0 modulo 4, so both parities protect the same quarter of the block.
With the offset it carries a bit that is 2 modulo 4. At K=1024, rate 3/4 and
3.4 dB this lowered the fixed-point block errors from 39 to 24 in 4,000
blocks, and at K=6144, rate 3/4 and 3.1 dB from 18 to 11 in 1,000, each pair
decoding the same blocks. The offset has a cost at K=1024 for the rate-5/6
burst from redundancy version 3 (see the code definition).

The model test checks every entry again: it is valid, contention-free, has
four distinct Q of one parity that are not an arithmetic progression, and its
spread does not exceed sqrt(2K).

=====================================  =========================
property                               value
=====================================  =========================
entries with dither                    125 of 125
regular or arithmetic-progression Q    0
smallest spread / sqrt(2K)             0.866 (K=384)
mean spread / sqrt(2K)                 0.961
entries under floor(sqrt(2K))          113
=====================================  =========================

For example the K=1024 entry is P=27, Q=(2, 542, 118, 658), that is alpha =
(0, 5, 1, 6) and beta = (0, 0, 2, 2) plus the offset, with spread 42 against a
bound of 45.3.

Iterative demapping with the soft-output export
-----------------------------------------------

A receiver with a higher-order constellation can feed the soft output of a
decode job (interface specification, Soft-output export) back to its
demapper and decode again. ``make ber-bicm`` runs such a loop on the
reference model and compares the bit-exact fixed-point export with the same
loop around the floating-point log-MAP decoders, whose extrinsics are neither
quantized nor saturated. The requirements allow 0.2 dB between the two at a
block error rate of 1e-2 after four demapper passes, for each code.

Set-up
  Every block is encoded with the default entry for K=1024 and sent as one
  burst of E = 2K = 2048 bits from redundancy version 0 (rate 1/2). The burst
  goes through a fixed random bit interleaver (a Fisher-Yates shuffle from
  the model's generator, seed 0xB1C1D) and then four bits at a time onto
  16-QAM with unit average energy over an AWGN channel. Es/N0 = Eb/N0 +
  10 log10(4 (K-24)/E), with Eb counting payload bits.

Labelling
  We use the set-partitioning labelling below. The first label bit splits
  the constellation into two checkerboards, and each further bit halves the
  subset and raises its minimum distance by sqrt(2). When the demapper
  already knows three bits of a symbol, the two candidates left are then far
  apart, which is what iterative demapping needs. Gray labelling leaves them
  next to each other and gains little from the feedback (see below). The
  first label bit is the first of the four burst bits of the symbol.

  ======  ======  ======  ======  ======
  y \\ x   -3      -1      1       3
  ======  ======  ======  ======  ======
  3       1010    0110    1001    0101
  1       0010    1110    0001    1101
  -1      1000    0100    1011    0111
  -3      0000    1100    0011    1111
  ======  ======  ======  ======  ======

Demapper
  A max-log demapper gives the extrinsic LLR of each bit from the distances
  to the 16 points and the a-priori LLRs of the other three bits of the
  symbol, in nats. In the fixed-point loop its output is quantized to the
  burst byte format at 4 units per nat (round, then saturate to 127), the
  decoder saturates it to 31 on entry, and its a-priori input is the
  job's soft-output byte divided by 4. In the floating-point loop the
  demapper output goes to the decoder unquantized, and the a-priori input is
  the floating-point a-posteriori LLR less the burst's own LLR. Both loops
  use the same demapper in double precision, and the same noise for a given
  block.

Passes
  Each pass demaps the burst with the latest a-priori values (zero in the
  first pass) and decodes it as a new job of four iterations, early
  termination off. The fixed-point decoder runs in max-log mode on eight
  windows, with the export of the code definition (``wk_decode_export`` and
  ``wk_export_bytes``). The floating-point decoders are the full-trellis
  log-MAP decoders of the sweeps above, extended to give the a-posteriori
  LLR of every coded bit from the same half-iterations as the export (the
  last natural half for systematic and parity-1 bits, the last interleaved
  half for parity-2 bits). A block stops at the first pass whose payload is
  right, and is in error after n passes when none of passes 1 to n decoded
  it.

Counting
  Block n of the point at x dB uses the seed (round(100x) + 1000) * 2^32 + n,
  as in the sweeps above. Blocks are decoded in rounds of 240, spread over
  three worker processes, and a point stops after the round that brings the
  errors after four passes to 100, or at 60,000 blocks. Once a point is below
  1e-2 after four passes, the following points count the errors after one
  pass instead, up to the point where that curve falls below 1e-2 too. The
  sweep goes up in steps of 0.1 dB, and each crossing is interpolated in log
  BLER between the two points around it. Every round is counted whole, so
  the worker count changes no point: the first 480 blocks of the
  double-binary point at 6.3 dB gave 295, 29, 13 and 11 errors after one to
  four passes on one worker and on three.

Results
~~~~~~~

Each sweep took between 62 s and 537 s on three workers of the shared
eight-core machine, and each single point of the combining runs a few
seconds.

======  ==============  ==============  ========  ==============  ==============  ==========================================
code    fixed, 4        float, 4        gap (dB)  fixed, 1        float, 1        commands
        passes (dB)     passes (dB)               pass (dB)       pass (dB)
======  ==============  ==============  ========  ==============  ==============  ==========================================
binary  6.294           5.879           0.415     7.318           7.000           ``make ber-bicm START=5.5``,
                                                                                  ``make ber-bicm DECODER=float START=5.5``
db      6.386           6.034           0.352     7.170           6.919           ``make ber-bicm CODE=db START=5.5``,
                                                                                  ``make ber-bicm CODE=db DECODER=float
                                                                                  START=5.5``
======  ==============  ==============  ========  ==============  ==============  ==========================================

Both codes miss the target of 0.2 dB, by 0.215 dB (binary) and 0.152 dB
(double-binary). Four passes gain over one
pass 1.024 dB (binary) and 0.784 dB (double-binary) with the fixed-point
export, and 1.121 and 0.885 dB in the floating-point loop.

Most of the gap is already there in the first pass, before anything is fed
back: 0.318 dB for the binary code and 0.251 dB for the double-binary code.
That pass is a plain decode of four iterations of 16-QAM LLRs, so the loss
comes from the fixed-point max-log decoder at four iterations (the BPSK
sweeps above lose 0.163 dB at eight). The feedback adds about 0.1 dB to it.
Loss analyses outside the target's set-up show where:

======  =====================================================  =============  ===========  ===================================================
code    loop                                                   4 passes (dB)  1 pass (dB)  command
======  =====================================================  =============  ===========  ===================================================
binary  fixed point, max-log mode, as above                    6.294          7.318        ``make ber-bicm START=5.5``
binary  fixed point, log-MAP mode                              5.728          7.298        ``make ber-bicm MODE=logmap START=5.5``
binary  floating point, log-MAP                                5.879          7.000        ``make ber-bicm DECODER=float START=5.5``
db      fixed point, max-log mode, as above                    6.386          7.170        ``make ber-bicm CODE=db START=5.5``
db      fixed point, log-MAP mode                              5.879          7.152        ``make ber-bicm CODE=db MODE=logmap START=5.5``
db      floating point, log-MAP                                6.034          6.919        ``make ber-bicm CODE=db DECODER=float START=5.5``
======  =====================================================  =============  ===========  ===================================================

With the decoder in log-MAP mode the fixed-point loop crosses 1e-2 after
four passes before the floating-point loop, by 0.151 dB (binary) and
0.155 dB (double-binary), although its first pass is still 0.298 and
0.233 dB behind. So the export itself, with its saturation at 31 and its
bytes at 4 units per nat, loses nothing measurable in either code.
We think the gap of the target's set-up comes from the optimism of the
max-log extrinsics, which the demapper takes at face value. The receiver
choices below test that.

Receiver choices
~~~~~~~~~~~~~~~~

Two choices of the receiver leave the decoder and the exported bytes exactly
as the code definition gives them. The first is the scale at which the
demapper quantizes its LLRs to burst bytes. The interface specification
ties log-MAP jobs to 4 units per nat, while a max-log job takes the
demapper's own scale. The max-log decoder is invariant to that scale except
for its rounding and for the saturation at 31, which is 7.75 nats at 4 units
per nat. ``SCALE`` sets the units per nat, and the demapper divides the soft
output by the same number. The second is a weight on the soft-output bytes
as the demapper takes them back (``APRIORI``), which tempers the optimism of
max-log extrinsics much as the decoder's own scale of 3/4 does between its
half-iterations. Every configuration that was run is in the table, with
its gap to the floating-point loop after four passes (5.879 dB binary,
6.034 dB double-binary):

======  =============  ======  =============  ========  =====================================================
code    units per nat  weight  4 passes (dB)  gap (dB)  command
======  =============  ======  =============  ========  =====================================================
binary  4              1       6.294          0.415     ``make ber-bicm START=5.5``
binary  2              1       6.323          0.444     ``make ber-bicm SCALE=2 START=5.5``
binary  4              3/4     6.110          0.231     ``make ber-bicm APRIORI=0.75 START=5.5``
binary  4              5/8     6.036          0.157     ``make ber-bicm APRIORI=0.625 START=5.6 POINTS=11``
binary  4              1/2     5.949          0.070     ``make ber-bicm APRIORI=0.5 START=5.6 POINTS=11``
binary  4              3/8     5.898          0.019     ``make ber-bicm APRIORI=0.375 START=5.6 POINTS=11``
binary  4              1/4     5.946          0.067     ``make ber-bicm APRIORI=0.25 START=5.6 POINTS=11``
binary  2              3/8     5.948          0.069     ``make ber-bicm SCALE=2 APRIORI=0.375 START=5.6
                                                        POINTS=11``
binary  6              3/8     5.935          0.056     ``make ber-bicm SCALE=6 APRIORI=0.375 START=5.6
                                                        POINTS=11``
db      4              1       6.386          0.352     ``make ber-bicm CODE=db START=5.5``
db      4              1/2     6.118          0.084     ``make ber-bicm CODE=db APRIORI=0.5 START=5.6 POINTS=11``
db      4              3/8     6.060          0.026     ``make ber-bicm CODE=db APRIORI=0.375 START=5.6
                                                        POINTS=11``
db      4              1/4     6.052          0.018     ``make ber-bicm CODE=db APRIORI=0.25 START=5.6 POINTS=11``
db      4              1/8     6.188          0.154     ``make ber-bicm CODE=db APRIORI=0.125 START=5.6
                                                        POINTS=11``
db      2              3/8     6.092          0.058     ``make ber-bicm CODE=db SCALE=2 APRIORI=0.375 START=5.6
                                                        POINTS=11``
db      6              3/8     6.061          0.027     ``make ber-bicm CODE=db SCALE=6 APRIORI=0.375 START=5.6
                                                        POINTS=11``
======  =============  ======  =============  ========  =====================================================

The runs with ``POINTS=11`` stop at 6.6 dB, before the first pass reaches
1e-2. The weight cannot change the first pass, whose a-priori input is zero,
so its crossing is that of the unweighted run at the same scale (7.318 dB
binary and 7.170 dB double-binary at 4 units per nat, 7.325 dB binary at 2).
A shorter sweep gives the same counts as a longer one at the points they
share below the four-pass crossing, because every block's seed depends only
on its point and its number.

The scale gains nothing. At 2 units per nat both codes lose 0.03 to
0.05 dB against 4, and at 6 the binary code loses 0.037 dB while the
double-binary code is unchanged, so 4 units per nat, the scale of log-MAP
jobs, is also the right one for max-log jobs here. The weight is what closes
the gap. Its best value is 3/8 for the binary code and 1/4 for the
double-binary code, which bring the fixed-point loop within 0.019 dB and
0.018 dB of the floating-point loop. A weight of 3/8 serves both codes
(0.026 dB for the double-binary code) and costs the demapper two shifts and
an add. With it, four passes gain 1.420 dB (binary) and 1.110 dB
(double-binary) over one, so the first pass's loss of about 0.3 dB does not
carry through once the feedback is tempered. Note that the weights were
picked on the same blocks that measure them, so the best figures are a
little optimistic. Their neighbours are within about 0.05 dB in the binary
code.

These figures belong to a receiver that weights the soft output, which the
target's set-up does not. The target's own figures above stand as measured,
and the miss stays listed (known issues).

Combining
~~~~~~~~~

``COMBINE=own`` sends every block as two bursts of E = 2048, redundancy
versions 0 and 2, each through its own noise, and decodes their combination
as a job that combines with a stored record would. Each burst is demapped on
its own, and its a-priori input for the next pass is the soft output against
its own LLR, as the interface specification defines it (the job of one burst
combined with the other's record gives the same decoder input, so one decode
serves both). In the floating-point loop the two bursts' LLRs are added
without saturation, and each burst's a-priori input is the a-posteriori LLR
less that burst's own LLR. ``COMBINE=combined`` is the same loop with the
export taken against the combined LLR, that is X[p] alone, as a model-only
comparison. Eb counts the energy of both bursts, so Es/N0 = Eb/N0 + 10
log10(4 (K-24) / (2E)).

With two bursts the fixed-point loop is much further behind than with one.
The weight of 3/8 is again the best one, but the gap stays above 0.2 dB
with every weight and scale that was run:

======  =====================================  =============  ========  =========================================================
code    loop                                   4 passes (dB)  gap (dB)  command
======  =====================================  =============  ========  =========================================================
binary  floating point, log-MAP                3.740                    ``make ber-bicm COMBINE=own DECODER=float START=3.3
                                                                        POINTS=8``
binary  fixed point, max-log mode              4.690          0.950     ``make ber-bicm COMBINE=own START=4.3 POINTS=10``
binary  fixed point, max-log, weight 1/2       4.161          0.421     ``make ber-bicm COMBINE=own APRIORI=0.5 START=4.0
                                                                        POINTS=10``
binary  fixed point, max-log, weight 3/8       4.116          0.376     ``make ber-bicm COMBINE=own APRIORI=0.375 START=4.0
                                                                        POINTS=10``
binary  fixed point, max-log, weight 1/4       4.183          0.443     ``make ber-bicm COMBINE=own APRIORI=0.25 START=3.9
                                                                        POINTS=8``
binary  fixed point, max-log, weight 3/8,      4.203          0.463     ``make ber-bicm COMBINE=own SCALE=2 APRIORI=0.375
        2 units per nat                                                 START=4.0 POINTS=10``
binary  fixed point, max-log, weight 3/8,      4.122          0.382     ``make ber-bicm COMBINE=own SCALE=6 APRIORI=0.375
        6 units per nat                                                 START=4.0 POINTS=10``
binary  fixed point, log-MAP mode              3.715          -0.025    ``make ber-bicm COMBINE=own MODE=logmap START=3.6
                                                                        POINTS=10``
db      floating point, log-MAP                3.586                    ``make ber-bicm CODE=db COMBINE=own DECODER=float
                                                                        START=3.1 POINTS=8``
db      fixed point, max-log mode              4.533          0.947     ``make ber-bicm CODE=db COMBINE=own START=4.0 POINTS=10``
db      fixed point, max-log, weight 1/2       4.048          0.462     ``make ber-bicm CODE=db COMBINE=own APRIORI=0.5
                                                                        START=3.8 POINTS=10``
db      fixed point, max-log, weight 3/8       4.002          0.416     ``make ber-bicm CODE=db COMBINE=own APRIORI=0.375
                                                                        START=3.8 POINTS=10``
db      fixed point, max-log, weight 1/4       4.074          0.488     ``make ber-bicm CODE=db COMBINE=own APRIORI=0.25
                                                                        START=3.7 POINTS=8``
======  =====================================  =============  ========  =========================================================

No sweep reached the first-pass crossing, which with two bursts lies above
the points run. In log-MAP mode the fixed-point loop is 0.025 dB ahead of
the floating-point one (binary), so the export, with its saturation at 31
and the saturated combined LLR, again costs nothing measurable, and the loss
is that of the max-log decoder. We think it grows with two bursts because
they are decoded at an Es/N0 about 4.5 dB lower than one burst, where
max-log decoding falls further behind log-MAP decoding, and the weight
recovers only part of it.

The definition of the export against the burst's own LLR is compared at
one point per code and loop, where the export as specified is near 1e-2.
The counts against the burst's own LLR are the points of the sweeps above:

======  ======  =======  =================================  =================================  ========================================================
code    loop    Eb/N0    export against the burst's own     export against the combined LLR    commands
                         LLR
======  ======  =======  =================================  =================================  ========================================================
binary  fixed   4.6 dB   103 in 3,840 blocks, BLER 2.7e-2   136 in 480 blocks, BLER 0.28       ``make ber-bicm COMBINE=combined START=4.6 POINTS=1``
binary  float   3.7 dB   101 in 7,920 blocks, BLER 1.3e-2   142 in 480 blocks, BLER 0.30       ``make ber-bicm COMBINE=combined DECODER=float START=3.7
                                                                                               POINTS=1``
db      fixed   4.6 dB   100 in 17,040 blocks, BLER 5.9e-3  115 in 720 blocks, BLER 0.16       ``make ber-bicm CODE=db COMBINE=combined START=4.6
                                                                                               POINTS=1``
db      float   3.5 dB   100 in 4,800 blocks, BLER 2.1e-2   152 in 480 blocks, BLER 0.32       ``make ber-bicm CODE=db COMBINE=combined DECODER=float
                                                                                               START=3.5 POINTS=1``
======  ======  =======  =================================  =================================  ========================================================

Without feedback both bursts are lost at these points (every block or all
but a few fail the first pass). Taken against the combined LLR, the
a-priori value of each burst lacks what the other transmission says about
the same bit, and after four passes the block error rate is 10 times
(binary) and 27 times (double-binary) higher than with the export as
specified in the fixed-point loop, and 23 and 15 times higher in the
floating-point loop.

Gray labelling
~~~~~~~~~~~~~~

The same loop with Gray labelling (binary code, fixed point, ``make ber-bicm
LABEL=gray START=3.8``) crosses 1e-2 at 4.659 dB after one pass and at
4.487 dB after four, a gain of 0.172 dB against 1.024 dB with set
partitioning. Gray labelling therefore gains far less from the feedback, but
at K=1024 and rate 1/2 its first pass alone is 1.635 dB better than four
passes with set partitioning. With this code the gain of iterative
demapping with set partitioning does not make up for its weaker first pass,
which a receiver designer should know before choosing a labelling.
