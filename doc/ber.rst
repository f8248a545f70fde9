Error-rate runs
===============

We measure what the fixed-point rules of the code definition cost by decoding
the same noisy bursts twice: once with the fixed-point decoder of the reference
model, which the RTL matches bit for bit, and once with a floating-point
log-MAP decoder. The figure we compare is the Eb/N0 at which each decoder
reaches a block error rate of 1e-2, and the gap is the fixed-point crossing
minus the floating-point one. These runs are outside CI because they take
minutes to hours.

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

Both decoders run eight full iterations with early termination off. The
fixed-point decoder uses eight windows. A block is in error when any payload
bit differs. Each Eb/N0 point stops after 100 block errors or 10,000 blocks.
The sweep starts at 0.5 dB and goes up in steps of 0.1 dB until a point falls
under 1e-2, and the crossing is interpolated linearly in log BLER between the
last two points.

A run is started with ``make ber`` and these variables:

=========  ========================================  =========
variable   meaning                                   default
=========  ========================================  =========
``K``      block size                                1024
``E``      burst length, which sets the rate         3K + 12
``ITER``   iterations                                8
``SCALE``  fixed-point LLR scale                     4
``START``  first Eb/N0 point in dB                   0.5
=========  ========================================  =========

For example ``make ber K=6144 E=8192`` measures K=6144 at rate 3/4. The run
prints every point of both curves, one summary line per decoder and the gap,
and writes them to ``build/model/ber_k<K>_e<E>_i<ITER>_s<SCALE>.log``. It
fails when either curve has no crossing within 40 points. After the error-rate
sweep the same target repeats the metric span search of the code definition.

Results
-------

All runs below used the default table described in the next section, eight
iterations and LLR scale 4. The two decoders run as two processes in
parallel, so the wall time is that of the slower floating-point decoder.

======  ======  =====  ==========  ==========  ========  =========  ===========================
K       E       rate   fixed (dB)  float (dB)  gap (dB)  wall time  command
======  ======  =====  ==========  ==========  ========  =========  ===========================
1024    3084    1/3    1.035       0.884       0.151     9.3 min    ``make ber``
1024    1366    3/4    3.428       3.213       0.216     17.1 min   ``make ber E=1366``
6144    18444   1/3    FIXED6144   FLOAT6144   GAP6144   TIME6144   ``make ber K=6144``
======  ======  =====  ==========  ==========  ========  =========  ===========================

The requirements allow the fixed-point decoder 0.2 dB against the
floating-point log-MAP decoder. K=1024 at rate 3/4 misses that by 0.016 dB.
Note that the margin is within the run's own noise: near 1e-2 a point of 100
errors has a relative spread of about 10 %, and the fixed-point curve is flat
there (1.04e-2 at 3.4 dB and 0.91e-2 at 3.5 dB), so the interpolated crossing
can move by several hundredths of a dB with other seeds.

At rate 3/4 the loss does not come from the channel LLR width or the
a-priori scaling. Decoding the same 4,000 blocks at 3.4 dB with modified copies
of the model gave these block error counts:

=====================================================  ======
decoder                                                errors
=====================================================  ======
fixed point as defined (eight windows, 32-step         39
sub-windows)
fixed point, one window and no sub-windows             27
fixed point, 64-step sub-windows                       32
fixed point, a-priori scale 7/8 instead of 3/4         34
fixed point, LLR scale 2 instead of 4                  35
floating-point max-log-MAP, a-priori scale 3/4         26
floating-point log-MAP                                 14
=====================================================  ======

The full-trellis fixed-point decoder is as good as floating-point max-log, so
the quantization costs nothing measurable. Read against the slope of the
curves, the split into eight windows and 32-step sub-windows, whose boundary
metrics come from the previous iteration, costs about 0.1 dB, and the max-log
approximation itself the rest. Neither the window split nor the 32-step
sub-window can change under the requirements, so closing the gap needs the
log-MAP correction term in the decoder. A first try that added a three-entry
correction only to the state-metric compares gave 42 errors, no better than
the plain maximum, so that change is not yet found. These comparison runs are
not a make target.

Not run
-------

K=6144 at rate 3/4 (``make ber K=6144 E=8192``) was not run, because the
floating-point decoder takes about 0.15 s a block at K=6144 and a run needs
over an hour. Iteration counts other than eight were not run.

Default table
-------------

Entries 3 to 127 of the default table are almost regular permutations with the
dither of the reference thesis (*Classical turbo codes and interleaver
design*, section 3.4.2)::

    Q[r] = 4 * (alpha[r] * P + beta[r]) mod K,   alpha[r], beta[r] in 0..8,   Q[0] = 0

Because every Q is a multiple of 4 and P is odd, every such entry is a
bijection and meets the stronger contention-free rule (all four Q have one
parity). The generator (``make model-table``) considers every P that is
coprime with K and every choice of alpha and beta, keeps the entries whose
four Q are distinct and not an arithmetic progression, since those make the
permutation regular or close to it, and takes the one with the largest
minimum spread. At equal spread the smaller P wins, and for one P the first
(alpha[1], beta[1], alpha[2], beta[2], alpha[3], beta[3]) in lexicographic
order wins. The search is exhaustive with branch and bound and takes under a
minute on two cores.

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

For example the K=1024 entry is P=27, Q=(0, 540, 116, 656), that is alpha =
(0, 5, 1, 6) and beta = (0, 0, 2, 2), with spread 42 against a bound of 45.3.
