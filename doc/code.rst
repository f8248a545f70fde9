Code definition
===============

This page defines the code that Wakefield-FEC encodes and decodes, and the
fixed-point decoder that the RTL and the reference model both implement. The
reference model follows this page bit for bit, and where the model and the RTL
disagree this page decides which one is fixed.

The component code, the MAP recursions and the almost regular permutation
follow *Classical turbo codes and interleaver design* (the reference thesis),
chapters on the turbo encoder, the MAP algorithm and interleaver design. The
block sizes, the CRC, rate matching and all fixed-point rules below are ours.

Block and bit order
-------------------

A code block has K bits, where K runs from 256 to 8,192 in steps of 64. The
last 24 bits are the CRC, so a payload has K-24 bits, which is always a whole
number of bytes. We number the block bits c[0] to c[K-1].

Payload bytes map to bits most significant bit first: c[8n+j] is bit 7-j of
payload byte n. Decoded output bytes use the same order. For example, a
payload that starts with byte 0xA0 has c[0]=1, c[1]=0, c[2]=1 and c[3] to c[7]
equal to 0.

CRC-24
------

The CRC polynomial is 0x864CFB (x^24 + x^23 + x^18 + x^17 + x^14 + x^11 +
x^10 + x^7 + x^6 + x^5 + x^4 + x^3 + x + 1). The register starts at 0xFFFFFF,
takes the payload bits c[0] to c[K-25] in order, is not reflected and gets no
final XOR. The 24-bit result is appended most significant bit first as c[K-24]
to c[K-1]. Running the same register over all K bits then leaves zero, and a
block passes its CRC exactly when that remainder is zero.

Because the register starts at all ones, a block of all zeros fails its CRC.
An erased burst therefore can never pass.

Component code
--------------

Both component encoders are the same 8-state recursive systematic
convolutional code with feedback polynomial 15 and forward polynomial 13
(octal, the most significant bit is the D^0 coefficient). In the usual
notation the feedback is 1 + D + D^3 and the forward polynomial 1 + D^2 + D^3.

The encoder keeps the three last feedback bits a1, a2 and a3 (a1 the newest)
and its state number is S = 4*a1 + 2*a2 + a3. For an input bit u:

====================  ==========================
quantity              value
====================  ==========================
feedback bit a        u xor a1 xor a3
parity bit c          a xor a2 xor a3
next state            4*a + 2*a1 + a2
====================  ==========================

Each encoder starts in state 0. After the K block bits it runs three tail
steps with u = a1 xor a3, which drives a to 0 and brings the encoder back to
state 0. Each tail step emits its input u as a systematic tail bit x and its
parity as z.

Encoder 1 takes c[0..K-1]. Encoder 2 takes the interleaved block
c'[i] = c[pi(i)]. The outputs are the systematic stream s[k] = c[k], the
parity streams p1[k] and p2[k] of encoders 1 and 2, and twelve tail bits in
this order:

=====  ======  ======  ======  ======  ======  ======
index  0       1       2       3       4       5
bit    x1[0]   z1[0]   x1[1]   z1[1]   x1[2]   z1[2]
index  6       7       8       9       10      11
bit    x2[0]   z2[0]   x2[1]   z2[1]   x2[2]   z2[2]
=====  ======  ======  ======  ======  ======  ======

Interleaver
-----------

The interleaver is an almost regular permutation

    pi(i) = (P*i + Q[i mod 4]) mod K

with 1 <= P < K and 0 <= Q[r] < K. The parameters for block size K are table
entry K/64-1 of a 128-entry table. Entries 0 to 2 are never used. The table
resets to the default table and firmware can overwrite any entry (see the
interface specification).

Bijection
  An entry is a bijection exactly when gcd(P, K) = 1 and the map
  r -> (P*r + Q[r]) mod 4 permutes 0..3. Because K is a multiple of 4, pi(i)
  mod 4 depends only on i mod 4 and equals (P*r + Q[r]) mod 4 for r = i mod 4,
  so the second condition makes the four residue classes land on four
  different classes. Inside one class, i = 4m + r maps to 4Pm + const, which
  runs over the whole class exactly when gcd(P, K/4) = 1. With P odd (needed
  for the mod-4 map to be a permutation) this is the same as gcd(P, K) = 1. An
  entry that is not a bijection, or whose P lies outside 1..K-1 or one of whose
  Q lies outside 0..K-1, is refused when it is committed and marked invalid,
  and a job whose entry is invalid ends with TABLE_INVALID.

Window property
  Let L = K/8. Because 4 divides L, (d*L + t) mod 4 = t mod 4, so

      pi(d*L + t) = (pi(t) + L*((P*d) mod 8)) mod K.

  The eight decoders (windows) therefore read the same offset pi(t) mod L of
  eight different segments in every step, and decoder d reads segment
  (seg(pi(t)) + P*d) mod 8, where seg(j) = floor(j/L). P is odd, so d -> P*d
  mod 8 is a permutation.

Contention-free condition
  A radix-4 step s reads positions 2s and 2s+1 of each window. Each segment
  bank is split into an even and an odd sub-bank by offset parity, and since
  L is even, offset parity equals position parity. P is odd, so
  pi(2s) mod 2 = Q[2s mod 4] mod 2 and pi(2s+1) mod 2 = (1 + Q[(2s+1) mod 4])
  mod 2. Step s is served in one cycle exactly when the two positions have
  different parity, that is when Q[2s mod 4] and Q[(2s+1) mod 4] have the same
  parity. An entry is contention-free for eight windows when it is a bijection
  and Q[0], Q[1] have the same parity and Q[2], Q[3] have the same parity. The
  default table meets the stronger rule that all four Q have one parity, so
  the even-step access always uses one sub-bank array. When all Q are odd,
  pi(2s) is odd and the even-step access is served by the odd array.

  For example, K=256, P=45, Q=(0,8,4,12) is contention-free. At step 0,
  decoder 0 reads pi(0)=0 (segment 0, even) and pi(1)=53 (segment 1, odd), and
  decoder 1 reads segments 5 and 6. The even-step and odd-step accesses need
  different crossbar rotations, which is why each direction has two
  crossbars.

Entries that are not contention-free
  A bijective entry that is not contention-free is accepted. Its job runs
  every interleaved half-iteration serialized, each step taking two clocks,
  and the completion carries IL_CONFLICT. Serializing costs K/16 clocks per
  full iteration, so the job's iteration limit is lowered to
  min(limit, floor(64000/K)), which keeps the added clocks within 4,000 (at
  K=8,192 the limit becomes 7). The decoded values are the same as for an
  unserialized decode with that limit. For example K=8192, P=1,
  Q=(0,1,3,0) is a bijection (the mod-4 map gives 0, 2, 1, 3) but Q[0] and
  Q[1] differ in parity.

Spread
  The minimum spread of an entry is the smallest ``|i-j|`` + ``|pi(i)-pi(j)|`` over
  pairs i != j, with both distances taken cyclically modulo K. The reference
  thesis bounds it by sqrt(2K) (chapter on interleaver design). The table
  generator maximizes it and the reference model reports it against the
  bound.

Rate matching
-------------

Each of the three streams of K bits goes through the same sub-block
interleaver: 32 columns, R = K/32 rows, written row by row and read column by
column in bit-reversed column order, with no filler bits. Output j of a
stream y is

    v[j] = y[(j mod R)*32 + BR5(floor(j/R))]

where BR5 reverses the five bits of the column number (0, 16, 8, 24, 4, ...).

The circular buffer has Ncb = 3K + 12 positions:

=======================  =========================
position                 content
=======================  =========================
j, j < K                 v_s[j]
K + 2j                   v_p1[j]
K + 2j + 1               v_p2[j]
3K + m, m < 12           tail bit m
=======================  =========================

A burst of E positions with redundancy version rv (0 to 3) starts at
k0 = rv*Ncb/4 (always an integer, because 4 divides Ncb) and its e-th position
is (k0 + e) mod Ncb. E runs from ceil(6K/5) to Ncb, so no position is sent
twice in one burst, and a burst whose k0 + E exceeds Ncb wraps to position 0.

An encode job writes the E burst bits packed most significant bit first,
ceil(E/8) bytes, with the unused low bits of the last byte zero.

For example K=256 gives R=8 and Ncb=780. Systematic position 9 is row 1 of
column BR5(1)=16, so it carries c[48]. With rv=3, k0=585 and E=308, the burst
covers positions 585 to 779 and then 0 to 112.

Channel LLRs
------------

A burst LLR is a signed byte, positive for a likely 0 (LLR = ln P(0)/P(1) in
the demapper's own scale). On entry it saturates to [-31, 31]. Positions of
the circular buffer outside the burst get LLR 0. When a job combines with a
stored soft buffer, each position becomes sat31(stored + new) when both
exist, and the one that exists otherwise. All saturations are symmetric, so
-32 never appears.

The decoder inputs are then read back through the sub-block interleaver:
Ls[k] for c[k], Lp1[k] and Lp2[k] for the parity of step k of each encoder,
and the twelve tail LLRs T[0..11] in tail-bit order.

Fixed-point decoder
-------------------

Half-iterations are numbered h = 0, 1, 2, ... An even h runs decoder 1 on the
natural trellis, an odd h runs decoder 2 on the interleaved trellis. Trellis
step t of decoder 2 carries bit c[pi(t)].

Inputs of a step
  For decoder 1 at step t: A[t] = Ls[t] + La1[t] and P[t] = Lp1[t]. For
  decoder 2: A[t] = Ls[pi(t)] + La2[t] and P[t] = Lp2[t]. La is 0 in h=0.
  ``|A|`` <= 126 and ``|P|`` <= 31.

Branch metric
  For a transition with input u and parity c:
  gamma_t(u, c) = (u == 0 ? A[t] : 0) + (c == 0 ? P[t] : 0).

State metrics
  Alpha and beta are 10-bit values modulo 1024. Addition wraps, and the
  comparison takes x >= y when (x - y) mod 1024 < 512. A radix-4 step
  computes

      alpha[t+2](s) = MAX over the four paths s'' -> s'
                      -> s of (alpha[t](s'') + gamma[t] + gamma[t+1])

      beta[t](s) = MAX over the four paths s -> s' -> s''
                   of (gamma[t] + gamma[t+1] + beta[t+2](s''))

  with every sum taken modulo 1024. There is no normalization step. The
  maximum is a value, so the order of the comparisons does not change it.

Span bound
  The modulo compare is correct when the four candidates of a state differ by
  less than 512. Within one step the branch metrics of the 16 transitions
  differ by at most ``|A|`` + ``|P|`` <= 157. Every state is reached from every state
  in exactly three steps, so the state metrics of one time differ by at most
  3 x 157 = 471. For the four candidates of one radix-4 compare we have no
  closed proof of the same bound. The reference model's breadth-first search
  over saturated input sequences (``make ber``, span search) finds 471 as the
  largest candidate span, and 567 when La may reach 127, which is why the
  a-priori value is limited to 95 by the 3/4 scaling below. The model also
  checks the span of every compare of every decode it runs and stops with an
  error if it ever reaches 512.

Initial values
  Decoder 1 and decoder 2 both start in state 0: at t=0 alpha(0) = 0 and
  alpha(s) = 896 (that is, -128) for s != 0. The penalty 128 respects the
  bound of 197 that keeps the first spans under 512. A uniform start sets
  every state to 0.

Tail beta
  For each job and each component code, the beta at step K is computed once
  from the tail LLRs by three radix-2 backward steps. beta[K+3](0) = 0 and
  beta[K+3](s) = 896 for s != 0. Step K+j (j = 0, 1, 2) uses A = T[2j] and
  P = T[2j+1] for code 1, and A = T[6+2j] and P = T[7+2j] for code 2, with no
  a-priori value. A radix-2 step is
  beta[t](s) = MAX over u of (gamma[t](u, c) + beta[t+1](next(s, u))).

Output of a step pair
  For t even, let the normalized metrics be
  an(s) = signed10((alpha[t](s) - alpha[t](0)) mod 1024) and
  bn(s) = signed10((beta[t+2](s) - beta[t+2](0)) mod 1024), where signed10
  maps 512..1023 to -512..-1. With exact integers,

      M(u1, u2) = max over the paths with inputs (u1, u2) of
                  an(s'') + gamma[t](u1, c1) + gamma[t+1](u2, c2) + bn(s)

      LLR[t]   = max(M(0,0), M(0,1)) - max(M(1,0), M(1,1))
      LLR[t+1] = max(M(0,0), M(1,0)) - max(M(0,1), M(1,1))

  The extrinsic is Le[t] = LLR[t] - A[t], saturated to [-127, 127] when it is
  written. The hard decision is 1 when LLR[t] < 0 and 0 otherwise.

A-priori scaling
  A stored extrinsic e becomes the next a-priori value
  ``La = sign(e) * floor((3*|e| + 2)/4)``, so ``|La| <= 95``. Decoder 1 of
  h >= 2 reads La1[k] = scale(LeA[k]). Decoder 2 reads La2[t] =
  scale(LeB[pi(t)]).

Extrinsic planes
  Decoder 1 writes its extrinsic and decision of step k to copy B at position
  k. Decoder 2 writes those of step t to copy A at position pi(t). Copy B
  therefore carries decoder 1's decisions and copy A decoder 2's, both in
  natural order.

Windows and boundaries
----------------------

Decoder d owns steps d*L to d*L + L - 1. Its segment is split into
sub-windows of 32 steps, sub-window w covering steps d*L + 32w up to
d*L + min(32w + 32, L) - 1. The last one has L mod 32 steps when that is not
zero (always 8, 16 or 24, because L is a multiple of 8). Within a sub-window
beta runs backward from the sub-window's end and alpha runs forward. Alpha
continues from one sub-window to the next inside the segment.

A component code's i-th half-iteration (i = floor(h/2), counting from 0) is
called iteration i of that code. Boundary metrics are stored per decoder and
per code in two banks, and iteration i writes bank i mod 2 and reads bank
(i-1) mod 2. Every boundary read in iteration i therefore returns the value
written in iteration i-1, whatever K and the pipeline timing.

==================================  =============================================
boundary                            start value
==================================  =============================================
alpha at step 0 (decoder 0)         state 0 start, in every iteration
alpha at d*L, d > 0                 uniform in iteration 0, else the alpha[d*L]
                                    that decoder d-1 reached in iteration i-1
beta at step K (decoder 7, last     tail beta of the code, in every iteration
sub-window)
beta at any other sub-window end e  uniform in iteration 0, else the beta[e]
                                    computed in iteration i-1 by the sub-window
                                    that starts at e
==================================  =============================================

For example with K=1024 (L=128), decoder 3's last sub-window ends at step
512, which is where decoder 4's first sub-window starts. In iteration 2 of a
code, decoder 3 starts that backward pass from the beta[512] that decoder 4
computed in iteration 1, even if decoder 4 has already written the iteration-2
value to the other bank.

Stopping and the reported count
-------------------------------

A job has an iteration limit N from 1 to 16 (lowered for an entry that is not
contention-free, see above), so at most 2N half-iterations run.

CRC(h) is the CRC-24 check of the decisions of half-iteration h in natural
order. HD(h) agrees with HD(h-1) when every decision of h equals the decision
that h-1 made for the same block bit. With early termination on, the decode
stops after half-iteration h when h >= 2, CRC(h) passes and HD(h) agrees with
HD(h-1). Otherwise it stops after h = 2N-1.

The delivered bits are the decisions of the last half-iteration that counts,
and the completion reports h+1 half-iterations and the CRC check of the
delivered bits. For an even h the delivered plane is copy B, and for an odd h
copy A. The CRC of an odd h is known only once h+1 has read all of copy A, so
the decoder takes that stop at the end of h+1, discards what h+1 wrote and
still reports h+1 half-iterations. For example a decode that stops on decoder
2 at h=3 reports 4 half-iterations and delivers copy A, and one that stops on
decoder 1 at h=4 reports 5 and delivers copy B.

A job ends with status OK when the delivered bits pass the CRC and with
CRC_FAIL otherwise.

Rate 5/6 from redundancy version 3 alone
----------------------------------------

A rate-5/6 burst from redundancy version 3 wraps around the end of the
circular buffer. For K=1024 and E=1229 it carries positions 2313 to 3083 and
then 0 to 457. Those are the parity of the odd sub-block columns except 1, 9,
17 and 25 (and part of 5), followed by the systematic bits of the even columns
except 30 (and part of 14). K=1024 fills the 32 columns exactly, so column c
holds the steps t = c modulo 32. Both codes therefore see a systematic value
only at even steps and a parity only at odd steps, and steps 1, 9, 17, 25 and
30 modulo 32 get nothing. Sent alone, this burst does not decode in the model
test at any of its five block sizes, with eight windows or two.

We sent the same bursts at K=1024 through the fixed-point decoder and through
floating-point log-MAP decoders that differ from each other only in how they
split the trellis (``make ber-window``, described with the error-rate runs).
The split decoders follow the boundary table above with float metrics and
uniform metrics in iteration 0. Every decoder ran eight iterations on the same
noise, with 100 errors or 10,000 blocks a point, from 5 to 14.75 dB in steps
of 0.25 dB, and the fixed-point decoder got the LLR scale 2 of the model test.
The table gives the Eb/N0 at which each reaches a block error rate of 1e-2.

=========================================  ================  ==================
decoder                                    default entry     entry without the
                                                             offset of 2
=========================================  ================  ==================
fixed point (32-step sub-windows)          none              none
float, 32-step sub-windows                 none              none
float, full trellis                        none              9.48
float, 64-step sub-windows                 none              10.09
float, 32-step sub-windows with a 32-step  none              none
warm-up from uniform metrics
=========================================  ================  ==================

The default entry is P=27, Q=(2, 542, 118, 658), and the other one is the
same entry before the offset of 2, Q=(0, 540, 116, 656). The runs were
``make ber-window`` and ``make ber-window ENTRY=27,0,540,116,656``.

With the default entry every decoder failed on every block, 4,000 blocks each
from 5 to 14.75 dB, the floating-point full-trellis decoder included. At
K=1024 the cause is then neither the sub-window length nor the boundary rule,
because turbo decoding of this burst does not converge with this entry however
the trellis is split. The burst still fixes the block, since the map from the
1024 block bits to the 1229 burst bits has rank 1024 over GF(2) (the target
prints it before the sweep), so a maximum-likelihood decoder would recover it.
The limit is the iterative decoding with this interleaver.

With the entry as it was before the offset of 2, the full-trellis decoder
reaches 1e-2 at 9.48 dB and the 64-step one at 10.09 dB, while every 32-step
decoder failed on every block up to 14.75 dB. The floating-point 32-step
decoder fails on every block like the fixed-point one, so the quantization is
not the cause. Starting each beta 32 steps further out from uniform metrics,
instead of from the saved boundary, does not help either, so for that entry
the cause is the 32-step sub-window itself and not the way its boundaries are
started.

The 32-step sub-window of the requirements stands, and the case stays in the
known issues. Other block sizes were not swept with this target.

Double-binary tail-biting code
==============================

A descriptor's CODE bit selects the double-binary tail-biting code in place of
the binary code above, for an encode job or a decode job. The block bits, the
CRC-24, the payload byte order, the LLR conventions and the stopping rules are
those of the binary code. This section gives what differs. It is the
definition the reference model follows, with worked examples from the model at
K=256 and K=576 at the end.

Couples and component code
--------------------------

The K block bits form N = K/2 couples (A[j], B[j]) = (c[2j], c[2j+1]),
j = 0 to N-1. Both component encoders are the same 8-state double-binary
circular recursive systematic code. With the state (a1, a2, a3) and the state
number S = 4*a1 + 2*a2 + a3 as for the binary code, a couple (A, B) gives

====================  ==========================
quantity              value
====================  ==========================
feedback bit a        A xor B xor a1 xor a3
redundancy Y          a xor a2 xor a3
redundancy W          a xor a3
next state            (a, a1 xor B, a2 xor B)
====================  ==========================

where a1, a2 and a3 are the bits before the step. The feedback is the binary
code's 15 and Y its forward 13, and W adds the forward polynomial 11. Every
state has four different successors, one per couple value, and with A = B = 0
the state runs through all seven non-zero states with period 7.

Circulation state
-----------------

Each encoder starts and ends in the same state, its circulation state Sc. The
encoder first runs over the N couples from state 0 and reaches S0. Because the
code is linear, Sc = (I + M^N)^-1 S0, where M is the zero-input step. M^7 = I,
so Sc depends only on N mod 7 and S0:

=========  ====  ====  ====  ====  ====  ====  ====  ====
N mod 7    S0=0  S0=1  S0=2  S0=3  S0=4  S0=5  S0=6  S0=7
=========  ====  ====  ====  ====  ====  ====  ====  ====
1          0     6     4     2     7     1     3     5
2          0     3     7     4     5     6     2     1
3          0     5     3     6     2     7     1     4
4          0     4     1     5     6     2     7     3
5          0     2     5     7     1     3     4     6
6          0     7     6     1     3     4     5     2
=========  ====  ====  ====  ====  ====  ====  ====  ====

When N mod 7 = 0, I + M^N is singular and there is no circulation state, so a
double-binary job whose K is a multiple of 448 is refused (interface
specification, Descriptor). There are no tail bits.

An encoder that starts in state 0 instead of Sc produces the same Y and W
streams except for the zero-input response of Sc, which it can add
afterwards: couple j then flips Y and W by the outputs of state M^j Sc with
A = B = 0, a pattern that repeats every 7 couples.

Couple interleaver
------------------

The interleaver permutes couples:

    pi(j) = (P*j + Q[j mod 4]) mod N

with 1 <= P < N and 0 <= Q[r] < N. Encoder 2 takes at step j the couple
pi(j), with A and B swapped when j is odd:

    (A'[j], B'[j]) = (A[pi(j)], B[pi(j)]) for even j, (B[pi(j)], A[pi(j)]) for odd j.

The parameters come from a second bank of 128 entries, the double-binary bank,
at entry K/64-1 as for the binary bank. An entry is a bijection exactly when
gcd(P, N) = 1 and r -> (P*r + Q[r]) mod 4 permutes 0..3, by the argument of
the binary code with N in place of K. An entry whose P lies outside 1..N-1 or
one of whose Q lies outside 0..N-1 is refused when it is committed, like one
that is not a bijection. The window property holds with
L' = N/8 = K/16 couples per window, because 4 divides L'::

    pi(d*L' + t) = (pi(t) + L'*((P*d) mod 8)) mod N.

A trellis step reads one couple per window, whose A and B lie at the same
offset of the even and odd sub-banks of one segment. Every double-binary
bijection is therefore contention-free, and its CF bit equals its OK bit.
L' is even, so j and j mod L' have the same parity, and the swap is the same
for the eight windows in every step. The minimum spread over couples is
reported against sqrt(2N).

Rate matching
-------------

The three streams of K bits are s[k] = c[k], p1[2j] = Y1[j], p1[2j+1] = W1[j],
p2[2j] = Y2[j] and p2[2j+1] = W2[j]. They go through the sub-block interleaver
of the binary code, and the circular buffer holds Ncb = 3K positions laid out
as for the binary code without the tail region. Redundancy version rv starts
at k0 = rv*Ncb/4 = 3*rv*K/4, and E runs from ceil(6K/5) to 3K. The decoder
inputs are Ls[k], Lp1[k] and Lp2[k] read back through the sub-block
interleaver as for the binary code.

Fixed-point decoder
-------------------

Half-iterations, extrinsic planes, decisions, CRC(h), agreement and the
stopping rule are those of the binary decoder. A trellis step is one couple.

Inputs of a step
  Decoder 1 at step j has LA = Ls[2j], LB = Ls[2j+1], LY = Lp1[2j] and
  LW = Lp1[2j+1]. Decoder 2 at step j reads couple c = pi(j): LA = Ls[2c] and
  LB = Ls[2c+1], exchanged when j is odd, LY = Lp2[2j] and LW = Lp2[2j+1].

Symbol extrinsics and a-priori values
  The extrinsic of a couple is kept as three 8-bit values, one per couple
  value xy = 01, 10 and 11 (x the value of A, y of B), each the log ratio of
  that value against 00, positive when xy is the more likely. Decoder 1 reads
  the values of copy A at couple j, and decoder 2 those of copy B at couple
  pi(j), with the values of 01 and 10 exchanged when j is odd. The stored
  value e becomes the a-priori value
  ``La(xy) = clip(sign(e) * floor((3*|e| + 2)/4), R)``, where clip limits
  to [-R, R]. La is 0 in h=0. R = 58 (see the span bound below).

Branch metric
  A transition with couple value xy and redundancy (Y, W) has

      gamma(xy, Y, W) = G(xy) + (Y == 0 ? LY : 0) + (W == 0 ? LW : 0)

  with G(00) = LA + LB, G(01) = LA + La(01), G(10) = LB + La(10) and
  G(11) = La(11). This equals the binary form, where each bit adds its LLR
  when it is 0, plus La(xy) for xy other than 00.

State metrics
  Alpha and beta are 10-bit values modulo 1024 with the binary code's modulo
  compare. One step computes

      alpha[j+1](s) = MAX over the four transitions s' -> s of
                      (alpha[j](s') + gamma[j])

      beta[j](s) = MAX over the four transitions s -> s' of
                   (gamma[j] + beta[j+1](s'))

Output of a step
  With the normalized metrics an(s) = signed10(alpha[j](s) - alpha[j](0)) and
  bn(s) = signed10(beta[j+1](s) - beta[j+1](0)), and exact integers,

      M(xy) = max over the transitions s -> s' with couple value xy of
              an(s) + gamma[j](xy, Y, W) + bn(s')

  The symbol value is Lambda(xy) = M(xy) - M(00), and the extrinsic is the
  symbol value less its a-priori and systematic parts:

      Le(01) = Lambda(01) - La(01) + LB
      Le(10) = Lambda(10) - La(10) + LA
      Le(11) = Lambda(11) - La(11) + LA + LB

  each saturated to [-127, 127] when written. The hard decisions are
  A = 1 when max(M(10), M(11)) > max(M(00), M(01)) and B = 1 when
  max(M(01), M(11)) > max(M(00), M(10)), and 0 otherwise. Decoder 1 writes
  the three values and both decisions to copy B at couple j. Decoder 2 writes
  them to copy A at couple pi(j), exchanging the values of 01 and 10 and the
  two decisions when j is odd, so both copies hold natural couples.

Span bound
  The four candidates of one compare must differ by less than 512. Within a
  step the 16 branch metrics differ by at most 2*31 + 2*31 + 2R, and the
  candidate spans depend on R. R = 58 is the largest value for which the
  model's span search (``make span-db``) proves every span under 512: the
  largest span is then exactly 511, in both directions, and R = 59 reaches
  515.

  Every path metric is a sum of step inputs, each with the coefficient 0 or
  1, so the difference of two candidates, a difference of two maxima of such
  sums, is monotone in every single input. Its largest value over
  [-31, 31] and [-R, R] is therefore taken with every input at an end, and
  the search uses the 128 combinations of LA, LB, LY and LW at +-31 and the
  three a-priori values at +-R. It bounds the span of alpha and of beta from
  both sides:

  * From above. Every metric vector of the decoder is the uniform start of
    iteration 0 taken through some t steps, counted across iterations
    through the saved boundaries. For t >= k >= 2, the survivor of a state
    passes through some state r at time t-k, every state is reached from r
    in k steps, and so every candidate difference is at most the same
    difference for the vector that starts at r alone and takes the same k
    steps. B(k) is the largest span over those vectors for every r and all
    128^k input sequences, and it does not grow with k. The compares at
    t < k are enumerated from the uniform start.
  * From below. A beam search from the uniform start keeps the 5,000 metric
    vectors with the largest next span at each of 24 steps. A span it finds
    is reached by a real input sequence.

  R passes when the bound from above is under 512, with B(k) for k up to 4,
  and fails when a span of 512 or more is reached. The search bisects from
  R = 31 to R = 62 and took 522 s on two threads of a shared two-core
  machine:

  =====  ==============================  ==============================  ========  ======
  R      alpha: reached / bound          beta: reached / bound           result    time
  =====  ==============================  ==============================  ========  ======
  31     403 / 403 (B(2))                372 / 403 (B(2))                pass      17 s
  62     527 reached at step 9           not run                         fail      9 s
  46     463 / 493 (B(2))                462 / 493 (B(2))                pass      16 s
  54     495 / 495 (B(4))                495 / 510 (B(3))                pass      204 s
  58     511 / 511 (B(4))                511 / 511 (B(4))                pass      260 s
  60     519 reached at step 9           not run                         fail      8 s
  59     515 reached at step 9           not run                         fail      8 s
  =====  ==============================  ==============================  ========  ======

  B(4) at R = 58 runs over the 3.1 million (alpha) and 3.5 million (beta)
  vectors that one state reaches in three steps. A plain enumeration of
  every metric vector reachable from the uniform start agrees where it
  finishes: 403 for alpha at R = 31 (261,501 vectors) and 527 at R = 62
  (3,065,793 vectors). At any R that is not a multiple of 31 the reachable
  vectors exceed 30 million within four steps, so that enumeration decides
  no other R. The same search bounds the difference of two metrics of one
  time: at R = 58 they lie within 302 (alpha) and 333 (beta) of each other,
  so the normalized metrics an and bn of the output stage are exact in 10
  bits (``make span-db SPAN_R=58,59``, 152 s). The model checks the span of
  every compare of every decode it runs, as for the binary code, and its
  saturated-input test reaches 473.

State relabelling
  The hardware keeps the double-binary metrics in the state slots of the
  binary radix-4 wiring. Slot h holds double-binary state phi(h) with
  phi = (0, 1, 7, 6, 3, 2, 4, 5) for h = 0 to 7. Then the radix-4 path p
  from slot h ends in the slot of the double-binary transition from phi(h)
  with couple value f(p), f = (00, 11, 10, 01) for p = 0 to 3, for every h.
  Every slot keeps its four predecessors, and the add-compare-select loop is
  shared. Only the branch metric that each candidate adds is selected by the
  code, and the four path maxima of the output stage give M(f(p)). Slot 0
  holds state 0, so normalization is unchanged.

Windows and the boundary ring
  Decoder d owns couples d*L' to d*L' + L' - 1, L' = K/16, split into
  sub-windows of 32 couples, the last one having L' mod 32 couples when that
  is not zero (always a multiple of 4). The reduced build of two decoders
  splits the block the same way with L' = K/4. The boundary table of the binary code
  holds with these sub-windows, except at the ends of the block, which close
  into a ring:

  ==================================  ==========================================
  boundary                            start value
  ==================================  ==========================================
  alpha at couple 0 (decoder 0)       uniform in iteration 0, else the alpha[N]
                                      that decoder 7 reached in iteration i-1
  beta at couple N (decoder 7, last   uniform in iteration 0, else the beta[0]
  sub-window)                         that decoder 0 computed in iteration i-1
  ==================================  ==========================================

  Boundaries come from the two-bank storage, so iteration i reads what
  iteration i-1 wrote, and no tail beta is computed.

Worked examples
---------------

The numbers below are printed by the reference model (``make model-examples``)
from the default double-binary bank. The payload bytes count up from 0x00, so
the first seven couples are zero, and what encoder 1 emits for them comes from
its circulation state alone. Each encoder first runs over the block from state
0 and reaches S0, then starts again from Sc and ends in Sc. The swap column is
1 on odd steps, where encoder 2 takes B before A.

For K=256, N = 128 and N mod 7 = 2. The payload is the 29 bytes 0x00, 0x01,
..., 0x1C, and its CRC-24 is 0x89AA9F. Entry 3 of the double-binary bank is
P=15, Q=(2, 18, 82, 34), with a minimum spread of 16 against sqrt(2N) = 16.0.
Both encoders end in the state they start from:

=======  ==  ==  ===================
encoder  S0  Sc  state after N steps
=======  ==  ==  ===================
1        4   5   5
2        2   7   7
=======  ==  ==  ===================

The first 8 couples, and the couple pi(j) that encoder 2 reads at step j:

==  =  =  ==  ==  =====  ====  ==  ==  ==  ==
j   A  B  Y1  W1  pi(j)  swap  A'  B'  Y2  W2
==  =  =  ==  ==  =====  ====  ==  ==  ==  ==
0   0  0  1   1   2      0     0   0   0   1
1   0  0  1   0   33     1     0   0   1   0
2   0  0  0   0   112    0     0   0   1   1
3   0  0  1   1   79     1     1   1   1   0
4   0  0  0   1   62     0     1   1   1   0
5   0  0  0   1   93     1     1   0   0   1
6   0  0  1   0   44     0     0   0   1   1
7   0  1  0   0   11     1     0   1   0   1
==  =  =  ==  ==  =====  ====  ==  ==  ==  ==

Ncb = 768 and R = 8. Redundancy version 3 starts at k0 = 576, so a burst of E
= 308 covers positions 576 to 767 and then 0 to 115. Its first position, 576 =
K + 2*160, carries v_p1[160]. That is row 0 of column BR5(20) = 5, so the bit
is p1[5] = W1[2] = 0.

For K=576, N = 288 and N mod 7 = 1. The payload is the 69 bytes 0x00, 0x01,
..., 0x44, and its CRC-24 is 0x28811D. Entry 8 of the double-binary bank is
P=23, Q=(2, 26, 266, 98), with a minimum spread of 24 against sqrt(2N) = 24.0.
Both encoders end in the state they start from:

=======  ==  ==  ===================
encoder  S0  Sc  state after N steps
=======  ==  ==  ===================
1        6   3   3
2        5   1   1
=======  ==  ==  ===================

The first 8 couples, and the couple pi(j) that encoder 2 reads at step j:

==  =  =  ==  ==  =====  ====  ==  ==  ==  ==
j   A  B  Y1  W1  pi(j)  swap  A'  B'  Y2  W2
==  =  =  ==  ==  =====  ====  ==  ==  ==  ==
0   0  0  1   0   2      0     0   0   0   0
1   0  0  1   1   49     1     0   0   1   1
2   0  0  1   0   24     0     0   0   0   1
3   0  0  0   0   167    1     1   0   1   0
4   0  0  1   1   94     0     0   1   1   0
5   0  0  0   1   141    1     0   1   0   0
6   0  0  0   1   116    0     0   0   0   0
7   0  1  0   1   259    1     0   0   1   1
==  =  =  ==  ==  =====  ====  ==  ==  ==  ==

Ncb = 1728 and R = 18. Redundancy version 3 starts at k0 = 1296, so a burst of
E = 692 covers positions 1296 to 1727 and then 0 to 259. Its first position,
1296 = K + 2*360, carries v_p1[360]. That is row 0 of column BR5(20) = 5, so
the bit is p1[5] = W1[2] = 0.

Log-MAP mode
============

A decode job with the descriptor's LOG_MAP bit set runs its decoders in
log-MAP mode, for either code. Every max of the decoder becomes max*, and
nothing else of this page changes: the inputs, the a-priori scaling of 3/4,
the extrinsic and decision formulas, the windows, boundaries, stopping rule
and reported count are those of max-log mode, except the double-binary
a-priori clip below. Max-log jobs are exactly as defined above.

Correction
----------

Metrics are in channel LLR units, which log-MAP mode takes to be 4 units per
nat (interface specification, Descriptor). For a gap d >= 0 between two
metrics the correction is T(d) = round(4 ln(1 + e^(-d/4))):

=========  ====
d          T(d)
=========  ====
0          3
1 to 3     2
4 to 8     1
9 and up   0
=========  ====

and ``max*(x, y) = max(x, y) + T(|x - y|)``. In max-log mode T is 0 everywhere,
so every formula below gives the max-log decoder.

Add-compare-select
  A state of a radix-4 step (alpha or beta, either code) has four candidates
  c0 to c3, formed as in max-log mode from the corrected metrics of the
  previous step. The new metric is cmax + T(cmax - c2nd), where cmax is the
  largest candidate and c2nd the largest of the other three (so a tie for the
  largest gives T(0) = 3). The other two candidates do not count. All sums
  and the gap are taken modulo 1024 under the span bound, so the gap is the
  exact difference.

Tail beta
  Each radix-2 step of the binary tail takes beta[t](s) = max* over u of
  (gamma[t](u, c) + beta[t+1](next(s, u))).

Boundaries
  Every metric that leaves a recursion, to the boundary storage, the ring,
  the tail beta or the output stage, is the corrected metric defined above.

Output stage
  The path sums are formed from an and bn as in max-log mode, with 12-bit
  exact integers. For each group g (the inputs (u1, u2) of a binary step
  pair, or the couple value xy of the double-binary code) let P(s) be the
  sum of the path of group g that starts in state s (the double-binary state,
  not the hardware slot). The group value is the fixed tree

      M(g) = max*( max*( max*(P(0), P(1)), max*(P(2), P(3)) ),
                   max*( max*(P(4), P(5)), max*(P(6), P(7)) ) )

  in that order, since max* is not associative. The binary code then takes

      LLR[t]   = max*(M(0,0), M(0,1)) - max*(M(1,0), M(1,1))
      LLR[t+1] = max*(M(0,0), M(1,0)) - max*(M(0,1), M(1,1))

  and the double-binary code Lambda(xy) = M(xy) - M(00), with A decided 1
  when max*(M(10), M(11)) > max*(M(00), M(01)) and B decided 1 when
  max*(M(01), M(11)) > max*(M(00), M(10)). Extrinsics, saturation and
  decisions follow max-log mode from these values.

A-priori values
  The binary a-priori value is scale(e) as in max-log mode. The
  double-binary symbol a-priori value is clip(scale(e), R_L) with
  R_L = 55 in log-MAP mode (R = 58 stays for max-log jobs).

Span bound
----------

The modulo compares of log-MAP mode need the candidates of every compare
within 511 of each other, as in max-log mode, but the span searches of the two
codes do not carry over. They try every input only at its two ends, which is
enough because a max-log candidate difference is monotone in each input. The
correction breaks that: max*(x, 0) - max*(x, 1) is 0, -1, -1, 0, -1, 0 and 0
for x = -3 to 3.

We therefore treat the correction that a state takes at a step as a free term
between 0 and 3. Every metric is then again a maximum of sums of inputs and
terms, each with the coefficient 0 or 1, and the real table is one choice of
the terms. A difference of two candidates k steps after a single state can
gain at most 3 per step on its larger side and loses nothing on the smaller
one, so it exceeds its max-log value by at most 3k. A radix-4 step of the
binary code counts as one step here, because it takes one correction per
state. The window argument of the double-binary span bound then gives, for
both codes and both directions:

* B(k) + 3k for every compare at t >= k, where B(k) is the max-log window
  bound after k steps from a single state. The window needs every state
  reached from every state in k steps, which holds from k = 2 for both
  trellises, and the search checks it at every depth.
* For t < k, the max-log spans of the starts after t steps, plus 3t. The
  double-binary code has the uniform start only. The binary code also has the
  state-0 start of alpha with its penalty of 128, and the tail beta, whose
  three radix-2 steps add 9 more. The compares of those radix-2 steps are
  bounded the same way.
* The bound is the smallest of these over k = 2 to 4.

A beam search from the same starts with the real table (5,000 vectors over 24
steps, as in max-log mode) gives a span that real inputs reach. A limit passes
when its bound is under 512, fails when a reached span is 512 or more, and is
undecided otherwise, which counts as not passing. The bound can only grow with
the limit, so a bisection finds the largest limit that passes.

The binary a-priori values keep the limit of 95 that the 3/4 scaling gives
(``|A|`` up to 126), with a bound of 477. For the double-binary code the
largest clip that passes is R_L = 55, the value of ``DbAprClipLogMap`` in the
package and of ``WK_DB_APR_CLIP_LOGMAP`` in the model. The runs of ``make
span-logmap``, in bisection order:

====================  =======================  =======================  =========  ======
limit                 alpha: reached / bound   beta: reached / bound    result     time
====================  =======================  =======================  =========  ======
binary ``|La|`` 95    471 / 477 (B(2) 471+6)   471 / 477 (B(2) 471+6)   pass       5 s
double-binary R = 46  463 / 499 (B(2) 493+6)   460 / 499 (B(2) 493+6)   pass       40 s
R = 58                511 / 523 (B(4) 511+12)  511 / 523 (B(4) 511+12)  undecided  315 s
R = 52                487 / 499 (B(4) 487+12)  487 / 507 (B(3) 498+9)   pass       139 s
R = 55                499 / 511 (B(4) 499+12)  499 / 511 (B(4) 499+12)  pass       237 s
R = 56                503 / 515 (B(4) 503+12)  503 / 515 (B(4) 503+12)  undecided  228 s
====================  =======================  =======================  =========  ======

The bisection stops at the first window depth that passes. The target then
repeats the proven limits over every depth up to 4, which gives the same span
bounds here and the smaller metric differences below. Note that no limit above 55 has been shown to fail: at R = 56 and
R = 58 the beam reaches 503 and 511 with the real table, and only the bound
reaches 512. A closer proof could therefore allow a larger R_L.

With the terms at zero, the binary figures also close the max-log proof that
the binary span bound leaves open, the tail beta included: B(2) is 471, the
span the max-log search reaches, and the starts stay below it (414 for alpha
and 450 for beta, terms included).

The same argument bounds the difference of two metrics of one time, which the
output stage normalizes. At the proven limits they differ by at most 293 in
both directions for the binary code, and by 308 (alpha) and 339 (beta) for the
double-binary code, so an and bn are exact in 10 bits. A path sum therefore
lies within +-900 for the binary code (two steps with ``|A|`` <= 126 and
``|P|`` <= 31 add at most 314) and within +-795 for the double-binary code (a
branch metric of at most 148 at R_L = 55). The trees add at most 3 per level
over four levels, three in M(g) and one for the LLR pair or the decision, so
no value exceeds 912 and 807, well inside 12 signed bits.

``make span-logmap`` fails when the binary limit of 95 does not pass, when the
first limit of its range (``SPAN_R``, 46 to 58 by default) does not pass or
the last one does, when either constant differs from the proven R_L, when an
output stage range is exceeded, or when the search runs out of memory. The
whole run took 1,179 s on two threads of a shared eight-core machine, beside
other jobs.

Checks in the model
-------------------

The reference model keeps every metric as an exact integer and stops a decode
with an error when the 10-bit arithmetic would differ from it. In both modes
the candidates of every compare must span less than 512, the modulo compares
must pick the exact winner, and every path sum and group value of the output
stage must fit in 12 signed bits. In log-MAP mode the modulo compares must
also pick the exact runner-up. The largest candidate span of every decode is reported,
and the model test prints it for the saturated-input runs of both modes
(``make test-model``).

Worked examples in log-MAP mode
-------------------------------

The numbers below are printed by the reference model (``make
model-examples``), which traces one step of half-iteration 0 of a log-MAP
decode of each code. Both blocks have K=256 and the payload bytes 0x00, 0x01,
..., 0x1C, sent whole (E = Ncb) over the model's channel at Es/N0 = -1 dB with
4 units per nat and noise seed 2, and decoded on eight windows. The traced step
is the first one of window 1. Alpha starts uniform there in iteration 0, so
every alpha candidate is a sum of branch metrics and can be checked from the
step inputs alone. The metrics are the model's exact integers, and their 10-bit
values are the same numbers modulo 1024 (a candidate of -6 is held as 1018).

Binary code, step pair 32
  The default entry for K=256 is P=5, Q=(2, 66, 182, 126). The step inputs
  are A[32] = -9, A[33] = 5, P[32] = -11 and P[33] = 28, with no a-priori
  value in h=0. A candidate labelled s''.u1u2 is the path from state s'' with
  inputs u1 and u2. For example, path 1.10 leaves state 1 with u1 = 1 and
  parity 1, which adds nothing, and reaches state 0, where u2 = 0 gives
  parity 0 and adds A[33] + P[33] = 33.

  =====  ===================================  ===  =========  ===  =  =========
  state  candidates                           max  runner-up  gap  T  alpha[34]
  =====  ===================================  ===  =========  ===  =  =========
  0      0.00 13, 1.10 33, 2.01 -9, 3.11 -11  33   13         20   0  33
  1      4.10 -6, 5.00 -4, 6.11 28, 7.01 8    28   8          20   0  28
  2      0.11 28, 1.01 8, 2.10 -6, 3.00 -4    28   8          20   0  28
  3      4.01 -9, 5.11 -11, 6.00 13, 7.10 33  33   13         20   0  33
  4      0.01 -20, 1.11 0, 2.00 24, 3.10 22   24   22         2    2  26
  5      4.11 17, 5.01 19, 6.10 5, 7.00 -15   19   17         2    2  21
  6      0.10 5, 1.00 -15, 2.11 17, 3.01 19   19   17         2    2  21
  7      4.00 24, 5.10 22, 6.01 -20, 7.11 0   24   22         2    2  26
  =====  ===================================  ===  =========  ===  =  =========

  States 4 to 7 have a runner-up 2 below the winner, so they gain T(2) = 2.
  The backward step of the same pair starts from beta[34] = (411, 414, 414,
  411, 437, 428, 430, 417), and a candidate labelled u1u2.s'' ends in state
  s'':

  =====  ======================================  ===  =========  ===  =  ========
  state  candidates                              max  runner-up  gap  T  beta[32]
  =====  ======================================  ===  =========  ===  =  ========
  0      00.0 424, 01.4 417, 10.6 435, 11.2 442  442  435        7    1  443
  1      00.6 415, 01.2 422, 10.0 444, 11.4 437  444  437        7    1  445
  2      00.4 461, 01.0 402, 10.2 408, 11.6 447  461  447        14   0  461
  3      00.2 410, 01.6 449, 10.4 459, 11.0 400  459  449        10   0  459
  4      00.7 441, 01.3 402, 10.1 408, 11.5 445  445  441        4    1  446
  5      00.1 410, 01.5 447, 10.7 439, 11.3 400  447  439        8    1  448
  6      00.3 424, 01.7 397, 10.5 433, 11.1 442  442  433        9    0  442
  7      00.5 413, 01.1 422, 10.3 444, 11.7 417  444  422        22   0  444
  =====  ======================================  ===  =========  ===  =  ========

  For the output of the pair, alpha[32] gives an(s) = 0 for every state and
  beta[34] gives bn = (0, 3, 3, 0, 26, 17, 19, 6). The table lists the path
  sums P(s) of each group (u1, u2) by start state s, the four max* of the
  first level of the tree, the two of the second and the group value M:

  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  group  P(0)  P(1)  P(2)  P(3)  P(4)  P(5)  P(6)  P(7)  pairs           halves  M
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  0,0    13    4     50    -1    30    -1    13    2     13, 50, 30, 13  50, 30  50
  0,1    6     11    -9    38    -9    36    -14   11    12, 38, 36, 11  38, 36  40
  1,0    24    33    -3    48    -3    28    22    33    33, 48, 28, 33  48, 34  48
  1,1    31    26    36    -11   34    -11   31    6     32, 36, 34, 31  37, 36  39
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==

  In group (1,1), for example, max*(31, 26) = 31 + T(5) = 32 and
  max*(37, 36) = 37 + T(1) = 39. The pair then gives
  LLR[32] = max*(50, 40) - max*(48, 39) = 50 - 48 = 2 and
  LLR[33] = max*(50, 48) - max*(40, 39) = 52 - 42 = 10, so the extrinsics
  are Le[32] = 2 - (-9) = 11 and Le[33] = 10 - 5 = 5, and both decisions are
  0.

Double-binary code, couple 16
  Entry 3 of the double-binary bank is P=15, Q=(2, 18, 82, 34). The inputs of
  couple 16 are LA = -9, LB = 5, LY = -11 and LW = 3, with no a-priori values
  in h=0. A candidate labelled s'.xy is the transition from state s' with
  couple value xy (x the value of A). For example, 1.10 goes from state 1 to
  state 0 with Y = W = 1 and adds G(10) = LB = 5.

  =====  ===================================  ===  =========  ===  =  =========
  state  candidates                           max  runner-up  gap  T  alpha[17]
  =====  ===================================  ===  =========  ===  =  =========
  0      0.00 -12, 1.10 5, 6.01 -6, 7.11 -11  5    -6         11   0  5
  1      2.00 -1, 3.10 -6, 4.01 -17, 5.11 0   0    -1         1    2  2
  2      2.11 3, 3.01 -20, 4.10 -3, 5.00 -4   3    -3         6    1  4
  3      0.11 -8, 1.01 -9, 6.10 8, 7.00 -15   8    -8         16   0  8
  4      0.10 5, 1.00 -12, 6.11 -11, 7.01 -6  5    -6         11   0  5
  5      2.10 -6, 3.00 -1, 4.11 0, 5.01 -17   0    -1         1    2  2
  6      2.01 -20, 3.11 3, 4.00 -4, 5.10 -3   3    -3         6    1  4
  7      0.01 -9, 1.11 -8, 6.00 -15, 7.10 8   8    -8         16   0  8
  =====  ===================================  ===  =========  ===  =  =========

  The backward step starts from beta[17] = (401, 391, 409, 413, 396, 397,
  445, 417), and a candidate labelled xy.s' ends in state s':

  =====  ======================================  ===  =========  ===  =  ========
  state  candidates                              max  runner-up  gap  T  beta[16]
  =====  ======================================  ===  =========  ===  =  ========
  0      00.0 389, 01.7 408, 10.4 401, 11.3 405  408  405        3    2  410
  1      00.4 384, 01.3 404, 10.0 406, 11.7 409  409  406        3    2  411
  2      00.1 390, 01.6 425, 10.5 391, 11.2 412  425  412        13   0  425
  3      00.5 396, 01.2 389, 10.1 385, 11.6 448  448  396        52   0  448
  4      00.6 441, 01.1 374, 10.2 406, 11.5 397  441  406        35   0  441
  5      00.2 405, 01.5 380, 10.6 442, 11.1 391  442  405        37   0  442
  6      00.7 402, 01.0 395, 10.3 421, 11.4 385  421  402        19   0  421
  7      00.3 398, 01.4 390, 10.7 425, 11.0 390  425  398        27   0  425
  =====  ======================================  ===  =========  ===  =  ========

  The output stage takes an(s) = 0 and bn = (0, -10, 8, 12, -5, -4, 44, 16).
  Here P(s) is indexed by the double-binary start state, not by the hardware
  slot:

  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  group  P(0)  P(1)  P(2)  P(3)  P(4)  P(5)  P(6)  P(7)  pairs           halves  M
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  00     -12   -17   -11   -5    40    4     1     -3    -11, -4, 40, 2  -3, 40  40
  01     7     3     24    -12   -27   -21   -6    -11   8, 24, -20, -5  24, -5  24
  10     0     5     -10   -16   5     41    20    24    6, -9, 41, 25   6, 41   41
  11     4     8     11    47    -4    -10   -16   -11   9, 47, -3, -10  47, -2  47
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==

  The symbol values are Lambda(01) = 24 - 40 = -16, Lambda(10) = 41 - 40 = 1
  and Lambda(11) = 47 - 40 = 7, so Le(01) = -16 + LB = -11,
  Le(10) = 1 + LA = -8 and Le(11) = 7 + LA + LB = 3. A is decided 1 because
  max*(41, 47) = 48 exceeds max*(40, 24) = 40, and B is decided 1 because
  max*(24, 47) = 47 exceeds max*(40, 41) = 43.

The model test also runs iteration 0 of both codes through a second decoder,
written from this page apart from the model's decoder, once with the table and
once with a table of zeros. Its outputs must equal those of the model's
log-MAP and max-log decoders on the same bursts (``make test-model``).

Soft-output export
==================

A decode job with EXPORT set hands back, for every position of its burst, the
extrinsic LLR of that coded bit (interface specification, Soft-output
export). This section defines the code extrinsic X[p] of every circular-buffer
position p, which the block computes during the decode, and the bytes that
are then written. The reference model computes both (``wk_decode_export`` and
``wk_export_bytes``), and the RTL must match them bit for bit.

The export adds no recursion. It reuses the path sums that the output stage
already forms for the extrinsics, groups them a second time by the coded bits
that are not information bits, and reduces each group with the same tree as
the existing groups. Every max below is ``max*`` in log-MAP mode and plain max
in max-log mode, exactly as in the output stage, and sat31 limits to
[-31, 31].

Binary code
-----------

For the step pair t, t+1 of a half-iteration, with the path sums
P(u1, u2; s) of the output stage (an(s) plus both branch metrics plus the bn
of the end state) and LLR[t], LLR[t+1] as defined there:

Systematic
  XS[t] = sat31(LLR[t] - Ls[t]) and XS[t+1] = sat31(LLR[t+1] - Ls[t+1]),
  where Ls is the channel systematic LLR of the step, not the input A that
  includes the scaled a-priori value. XS therefore equals
  sat31(La + Le), with Le taken before its saturation to [-127, 127].

Parity
  The 32 paths of the step pair are grouped by their parity bits (c1, c2)
  instead of their inputs. From a given start state the map from (u1, u2)
  to (c1, c2) is a bijection, so each parity group again holds exactly one
  path per start state, and its value Mp(c1, c2) is the group tree of the
  output stage (pairs of start states 0-1, 2-3, 4-5, 6-7, then the halves,
  then the root) applied to the same path sums, re-indexed. Then

      Pp[t]   = max(Mp(0,0), Mp(0,1)) - max(Mp(1,0), Mp(1,1))
      Pp[t+1] = max(Mp(0,0), Mp(1,0)) - max(Mp(0,1), Mp(1,1))

  and XP[t] = sat31(Pp[t] - P[t]), XP[t+1] = sat31(Pp[t+1] - P[t+1]), where
  P is the channel parity LLR that this half-iteration reads (Lp1 for
  decoder 1, Lp2 for decoder 2).

  The paths of each parity group, labelled s''.u1u2 by start state:

  ========  =============================================
  (c1, c2)  paths, start states 0 to 7
  ========  =============================================
  0,0       0.00 1.01 2.11 3.10 4.11 5.10 6.00 7.01
  0,1       0.01 1.00 2.10 3.11 4.10 5.11 6.01 7.00
  1,0       0.11 1.10 2.00 3.01 4.00 5.01 6.11 7.10
  1,1       0.10 1.11 2.01 3.00 4.01 5.00 6.10 7.11
  ========  =============================================

The twelve tail positions have no output unit and export 0.

Double-binary code
------------------

For couple j of a half-iteration, with the four symbol maxima M(xy) of the
output stage and LA, LB, LY, LW as the step reads them:

Systematic
  XS[2j]   = sat31(max(M(00), M(01)) - max(M(10), M(11)) - LA)

  XS[2j+1] = sat31(max(M(00), M(10)) - max(M(01), M(11)) - LB)

  Both are positive for a likely 0. The four maxima are the ones the hard
  decisions already compare.

Parity
  The 32 branches of the couple are grouped by their redundancy (Y, W). Each
  group holds exactly eight branches, but not one per start state, so the
  tree of a group is taken over its eight path sums an(s) + gamma + bn(s')
  in the order of the branch index n = 4s + xy, pairing the first and
  second, third and fourth and so on, then the halves, then the root. That
  gives MY(Y, W), and

      YP = max(MY(0,0), MY(0,1)) - max(MY(1,0), MY(1,1))
      WP = max(MY(0,0), MY(1,0)) - max(MY(0,1), MY(1,1))

  with XP[2j] = sat31(YP - LY) and XP[2j+1] = sat31(WP - LW).

  The branches of each group in tree order, labelled s.xy with s the
  double-binary start state (not the hardware slot of the State
  relabelling, so the RTL must order its sums by these labels):

  ======  =============================================
  (Y, W)  branches, leaves 1 to 8
  ======  =============================================
  0,0     0.00 0.11 1.00 1.11 4.01 4.10 5.01 5.10
  0,1     2.01 2.10 3.01 3.10 6.00 6.11 7.00 7.11
  1,0     2.00 2.11 3.00 3.11 6.01 6.10 7.01 7.10
  1,1     0.01 0.10 1.01 1.10 4.00 4.11 5.00 5.11
  ======  =============================================

The new trees are bounded like the existing ones, since they take the same
path sums and have the same depth, so the 12-bit range of the output stage
holds for them (Log-MAP mode, Span bound). The model checks every path sum
and tree value against the 12-bit range as before, and checks in every step
that each binary parity group has one path per start state and each
double-binary redundancy group eight branches.

Which half-iteration is exported
--------------------------------

Every natural half-iteration writes its XS and XP values as the systematic
and parity-1 planes, indexed by the block bit (the natural step). Every
interleaved half-iteration writes its XP values as the parity-2 plane in its
own step order, which is the order of Lp2. The interleaved half's XS values
are computed but never exported. The last write of each plane stands.

Every half-iteration that runs counts, including the natural half-iteration
h+1 after which a stop on decoder 2 at h is taken (Stopping and the reported
count). Its decisions are discarded, but its systematic and parity-1 values
are exported. A stop on decoder 1 at h exports h and h-1. At the iteration
limit there is no extra half, and the last two half-iterations are exported.

======================  ====================  ========
end of the decode       systematic, parity 1  parity 2
======================  ====================  ========
stop on decoder 1 at h  h                     h-1
stop on decoder 2 at h  h+1                   h
limit, h = 2N-1         h-1                   h
======================  ====================  ========

Positions and bytes
-------------------

X[p] is the plane value of the decoder input that position p holds, the
inverse of the read-back through the sub-block interleaver (Channel LLRs).
For p < K, X[p] is the systematic plane at the bit that p carries. For
K <= p < 3K, position K + 2i carries the parity-1 plane and K + 2i + 1 the
parity-2 plane, at the step that column i carries. X[p] = 0 for the binary
tail, p >= 3K.

For burst byte j the position is p = (k0 + j) mod Ncb. With B[j] the burst
byte saturated to [-31, 31] and C[p] the decoder's input LLR at p (combined
or not), the soft-output byte is

    S[j] = sat31(X[p] + C[p] - B[j])

and S[j] = 0 at the binary tail. Without combining, C[p] = B[j] and the byte
is X[p].

Export examples
---------------

The numbers below are printed by the reference model (``make
model-examples``) from the bursts of the log-MAP examples: K=256, payload
bytes 0x00 to 0x1C, E = Ncb at Es/N0 = -1 dB, noise seed 2, eight windows,
half-iteration 0. Each table lists the path sums of the four export groups
by start state (binary) or in branch order (double-binary), the tree's pairs
and halves, and the group value.

Binary code, step pair 32
  The step reads Ls = (-9, 5) and P = (-11, 28), with no a-priori value, so
  XS is the extrinsic itself. In max-log mode bn = (0, 3, 5, -2, 29, 20, 22,
  7) and the information groups give LLR[32] = 2 and LLR[33] = 12. The
  parity groups are:

  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  group  P(0)  P(1)  P(2)  P(3)  P(4)  P(5)  P(6)  P(7)  pairs           halves  Mp
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  0,0    13    13    39    51    37    29    11    11    13, 51, 37, 11  51, 37  51
  0,1    9     7     -1    -11   -3    -13   -13   5     9, -1, -3, 5    9, 5    9
  1,0    33    33    53    41    31    39    31    31    33, 53, 39, 31  53, 39  53
  1,1    27    29    -9    1     -11   -1    25    7     29, 1, -1, 25   29, 25  29
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==

  For example, the path from state 0 with inputs (0, 0) has parity bits
  (0, 0) and keeps its sum 13 at state 0 of group (0,0), and the path from
  state 3 with inputs (1, 0) also has parity bits (0, 0), so its sum 51
  lands at state 3 of the same group. The re-indexing is fixed by the
  trellis and is the same in every step.
  Pp[32] = max(51, 9) - max(53, 29) = -2 and Pp[33] = max(51, 53) -
  max(9, 29) = 24, so XP = (-2 - (-11), 24 - 28) = (9, -4) and
  XS = (2 - (-9), 12 - 5) = (11, 7).

  In log-MAP mode, with bn = (0, 3, 3, 0, 26, 17, 19, 6):

  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  group  P(0)  P(1)  P(2)  P(3)  P(4)  P(5)  P(6)  P(7)  pairs           halves  Mp
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==
  0,0    13    11    36    48    34    28    13    11    15, 48, 35, 15  48, 35  48
  0,1    6     4     -3    -11   -3    -11   -14   2     8, -2, -2, 2    8, 3    9
  1,0    31    33    50    38    30    36    31    33    35, 50, 37, 35  50, 39  50
  1,1    24    26    -9    -1    -9    -1    22    6     28, 0, 0, 22    28, 22  29
  =====  ====  ====  ====  ====  ====  ====  ====  ====  ==============  ======  ==

  For example max*(13, 11) = 13 + T(2) = 15 and max*(8, 3) = 8 + T(5) = 9.
  Pp[32] = max*(48, 9) - max*(50, 29) = 48 - 50 = -2 and Pp[33] =
  max*(48, 50) - max*(9, 29) = 52 - 29 = 23, so XP = (9, -5). With
  LLR = (2, 10) from the log-MAP example, XS = (11, 5).

Double-binary code, couple 16
  The couple reads LA = -9, LB = 5, LY = -11 and LW = 3. In max-log mode the
  symbol maxima are M(00) = 41, M(01) = 25, M(10) = 42 and M(11) = 48, so
  XS[32] = max(41, 25) - max(42, 48) + 9 = 2 and XS[33] = max(41, 42) -
  max(25, 48) - 5 = -11. The redundancy groups, in branch order:

  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==
  Y, W   1st  2nd  3rd  4th  5th  6th  7th  8th  pairs            halves  MY
  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==
  0,0    -12  5    -17  9    -27  6    -21  42   5, 9, 6, 42      9, 42   42
  0,1    25   -10  -11  -16  2    -16  -2   -11  25, -11, 2, -2   25, 2   25
  1,0    -11  12   -5   48   -6   21   -11  25   12, 48, 21, 25   48, 25  48
  1,1    8    0    4    5    41   -4   5    -10  8, 5, 41, 5      8, 41   41
  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==

  YP = max(42, 25) - max(48, 41) = -6 and WP = max(42, 48) - max(25, 41) =
  7, so XP = (-6 + 11, 7 - 3) = (5, 4).

  In log-MAP mode the symbol maxima are 40, 24, 41 and 47 (Worked examples
  in log-MAP mode), so XS[32] = max*(40, 24) - max*(41, 47) + 9 =
  40 - 48 + 9 = 1 and XS[33] = max*(40, 41) - max*(24, 47) - 5 =
  43 - 47 - 5 = -9. The redundancy groups:

  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==
  Y, W   1st  2nd  3rd  4th  5th  6th  7th  8th  pairs            halves  MY
  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==
  0,0    -12  4    -17  8    -27  5    -21  41   4, 8, 5, 41      9, 41   41
  0,1    24   -10  -12  -16  1    -16  -3   -11  24, -11, 1, -2   24, 3   24
  1,0    -11  11   -5   47   -6   20   -11  24   11, 47, 20, 24   47, 25  47
  1,1    7    0    3    5    40   -4   4    -10  8, 7, 40, 4      10, 40  40
  =====  ===  ===  ===  ===  ===  ===  ===  ===  ===============  ======  ==

  YP = max*(41, 24) - max*(47, 40) = 41 - 48 = -7 and WP = max*(41, 47) -
  max*(24, 40) = 48 - 40 = 8, so XP = (4, 5).

Soft-output bytes of a combining job
  A binary job with K=256, redundancy version 3 (k0 = 585) and E=308 is
  combined with a stored record from a rate-1/3 burst of redundancy version 0
  (Es/N0 = -4 dB, seed 2), the job's own burst being sent at -1 dB with seed
  3. It runs one iteration in max-log mode and passes its CRC. The read-out
  writes the wrapped piece first (bytes 195 to 307 from positions 0 to 112),
  then bytes 0 to 194 from positions 585 to 779:

  ===  ===  ======  ===  ======  ===  ===  ===
  j    p    stream  B    stored  C    X    S
  ===  ===  ======  ===  ======  ===  ===  ===
  195  0    sys     17   4       21   31   31
  196  1    sys     19   -9      10   2    -7
  197  2    sys     7    6       13   7    13
  198  3    sys     -3   -7      -10  5    -2
  200  5    sys     31   13      31   0    0
  209  14   sys     25   7       31   25   31
  210  15   sys     -31  -6      -31  -11  -11
  0    585  par2    -18  0       -18  -20  -20
  1    586  par1    6    3       9    9    12
  2    587  par2    -30  -10     -31  -26  -27
  3    588  par1    9    0       9    14   14
  183  768  tail    31   9       31   0    0
  184  769  tail    7    12      19   0    0
  ===  ===  ======  ===  ======  ===  ===  ===

  Byte 196 shows why the export is taken against the burst's own LLR: the
  stored LLR of -9 pulls the position towards 1, and S = 2 + 10 - 19 = -7
  passes that on to the demapper, while X alone would say 2. At bytes 200,
  209 and 210 the combined LLR saturates (13 + 31, 7 + 25 and -6 - 31), so
  the byte keeps only what survived the saturation: 0 + 31 - 31 = 0 and
  25 + 31 - 25 = 31. Bytes 183 and 184 are tail positions and are 0.

The model test checks the export in several ways (``make test-model``). A
second implementation written from this page, beside the log-MAP reference
decoder, must give the same XS and XP in every step of both half-iterations
of iteration 0, for both codes and modes. A whole decode with the export
must give the same payload and counts as one without it, and the same X as
the step fields of the last natural and interleaved half-iterations, at
K = 256, 1024, 6144 and 8192 and in runs that stop on decoder 1, on decoder
2 and at the limit. The soft-output bytes are checked against a separate
walk in read-out order, with and without combining, in every redundancy
version and with raw burst bytes up to 127.
