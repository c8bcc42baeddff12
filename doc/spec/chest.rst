Channel Estimator
=================

``vz_chest`` turns the frequency-domain bus into received values with an
aligned channel estimate per item. Estimates live on the grid of spacing
G = D/3 in one RAM word per grid point that holds every antenna. A preamble
writes every grid point, and each data symbol updates the grid points of its
own pilots with a recursive time filter. Frequency interpolation is cubic
over the two nearest grid points on either side, so the output runs about
three grid spans behind the input. A stored estimate is aligned to the current symbol on
its read path: it is rotated by the phase ramp and the common phase that have
built up since it was written, and shifted by the change of block exponent.
The RAM is never swept. Second-order trackers predict the phase and timing
slope of each symbol from the previous ones. Per symbol the unit measures the
noise of every antenna, derives the combiner weights and reports an SNR.

The unit accepts one item in every cycle and never stalls its input. It is
split into ``vz_chest_est`` (pilot update and item output), which holds
``vz_chest_frame`` (item count, kind, reference product) and
``vz_chest_align`` (estimate RAM, alignment), ``vz_chest_stats`` (pilot
sums), ``vz_chest_track`` (trackers, alignment set), which holds
``vz_chest_seed`` (rate seeds), ``vz_chest_angle`` (normalization and
CORDIC of the pilot sums) and ``vz_chest_noise`` (noise, weights, SNR),
``vz_chest_interp`` (grid-span delay, interpolation) and four generated
constant tables.

Ports
-----

The table lists the ports. ``ce_g_exp`` is an addition to the top-level port
list.

=====================  ===============  ====  ===================================================
Port                   Width            Dir   Meaning
=====================  ===============  ====  ===================================================
clk, rst_n             1                in    clock, asynchronous reset (active low)
fft_valid/sos/eos      1                in    FD item, first and last item of a symbol
fft_sc                 SC_W             in    subcarrier k, two's complement (checked only)
fft_ant                2                in    antenna of the item (checked only)
fft_i, fft_q           16               in    mantissa of the received value
fft_desc               DESC_W           in    descriptor, valid with fft_sos
in_ant_en              NUM_ANT          in    enabled antennas
reg_ce_tf_shift        3                in    time-filter shift k (weight 2^-k)
reg_ce_noise_floor     16               in    noise floor, LSB² of the FD mantissa
ce_valid/sos/eos       1                out   output item, first and last of a symbol
ce_sc, ce_ant          SC_W, 2          out   subcarrier and antenna of the item
ce_kind                2                out   KIND_GUARD, KIND_DATA, KIND_PILOT or KIND_PRE
ce_r_i, ce_r_q         16               out   received mantissa, unchanged
ce_h_i, ce_h_q         16               out   aligned channel estimate, same scale as ce_r
ce_desc                DESC_W           out   descriptor, valid with ce_sos
ce_w_man, ce_w_exp     16, 6 per ant.   out   combiner weight, valid with ce_sos
ce_g_exp               6                out   combined-gain exponent, valid with ce_sos
ce_snr_valid           1                out   one pulse per symbol
ce_snr_seq             SEQ_W            out   sequence number of the reported symbol
ce_snr                 16               out   SNR in dB, Q8.8, two's complement
=====================  ===============  ====  ===================================================

Item Kinds and Reference Values
-------------------------------

The unit counts k and the antenna itself from ``fft_sos``. A bound checker
compares the count with ``fft_sc`` and ``fft_ant``. The reference value p(k)
comes from the LFSR of the reference sequence, reset at every ``fft_sos`` and
stepped once per subcarrier. Preamble items at even used subcarriers are
``KIND_PRE``. Odd used subcarriers of a preamble carry zero and are reported
as ``KIND_GUARD``. In a data symbol with stagger phase s = (j - 1) mod 3 the
pilots are ``KIND_PILOT``, the other used subcarriers ``KIND_DATA``. Subcarrier
0 and the subcarriers beyond Ku are ``KIND_GUARD`` and carry h = 0.

The least-squares value of an item is LS = p(k)·r, with -(-32768) saturated
to 32767.

Estimate Storage
----------------

Grid point g (a multiple of G with \|g\| <= Ku) is stored at address
(g >> log2 G) mod 2^(LOG2_NMAX-1). A word holds NUM_ANT complex values of 16
bits each (antenna a at bits 32a, in-phase in the lower half). The grid
phase of g is (g/G) mod 3, so the pilots of stagger phase s are exactly the
grid points of phase s other than 0. Subcarrier 0 has no stored value (see
Frequency Interpolation).

Per grid phase p the unit keeps the label of the symbol that last wrote it:
timing phase R(p), common phase P(p), block exponent b(p) and the noise ratio
v(p) of the stored value. A preamble sets R = R0 (its measured slope, see
Preamble Slope), P = 0, b = its block exponent and v = 1.0 for all three
phases. The block exponent is the descriptor's
signed 6-bit field as the FFT writes it, and only differences of it are used.

Alignment
---------

Phases are 32-bit words in units of 2^-32 cycle. R is a phase per subcarrier,
so a window move of m samples adds m·2^(32-log2 N). The move is the
descriptor's signed 12-bit field, and the product is taken modulo 2^32, which
is exact for every move because only multiples of it by integer subcarriers
are used. A positive move means a
window placed m samples later, which multiplies the spectrum by
exp(+j2πkm/N). At the start of a data symbol the unit predicts

- Rpred = Rpost + ρR + move·2^(32-log2 N),
- Ppred = Ppost + ρP,

and for each phase p forms dR(p) = Rpred - R(p), dP(p) = Ppred - P(p) and
db(p) = b(p) - bexp, clamped to ±15. The stored value w of grid point g is
rotated by θ = dP(p) + g·dR(p) (modulo 2^32). The table index is the 10-bit
phase φ = round(θ/2^22) mod 1024. Cosine and sine come from a quarter-wave
table T(i) = round(65536·sin(2πi/1024)), i = 0 to 256, with the usual
quadrant symmetry. With re = wi·c - wq·s and im = wi·s + wq·c the aligned value
is sat16((x + 2^(sh-1)) >> sh) with sh = 16 - db(p), for x = re and im.

Pilot Update
------------

For a pilot of a data symbol the new value is
h_new = sat16(h + ((LS - h + r) >> k)) per component, with h the aligned value,
k = ``reg_ce_tf_shift`` and r = 2^(k-1) (r = 0 for k = 0, which stores LS). The
noise ratio of the phase follows v' = v - (v >> (k-1)) + (v >> 2k) + (1 >> 2k)
in Q0.16 (v' = 1.0 for k = 0). A preamble stores LS at every grid point. A
non-pilot grid point keeps its stored value and uses its aligned value.

Frequency Interpolation
-----------------------

Every item is interpolated in a frame from which the timing slope R of its
symbol has been removed. Each grid value is turned back by g·R,
interpolated and turned forward by k·R, so a pure delay, the window backoff
included, is interpolated exactly. R is Rpred of a data symbol with a valid
estimate. A preamble uses R = 0, because its own slope R0 is known only after
its last item and its estimates carry no data. Symbols without a valid
estimate also use R = 0, and their h is 0 in any case.

The rule is 4-point Lagrange interpolation from the two nearest grid points
below k and the two nearest above it. Subcarrier 0 is not a grid point for
this purpose, because it has no stored value. At a band edge, where one side
has a single grid point, the other side gives three. An item at k has the
left grid point gL = k - f with f = k mod G, and its four grid points
g(i) = gL + G·e(i) follow from the stencil of the item. The table gives the
offsets e(i) of each stencil.

=============  ==========================  ==============  ==========
Stencil        Items                       e(0) to e(3)    Max \|Π\|
=============  ==========================  ==============  ==========
0 (inner)      every other item            -1, 0, 1, 2     0.56
1 (low edge)   gL = -Ku                    0, 1, 2, 3      1.00
2 (high edge)  gL >= Ku - G                -2, -1, 0, 1    1.00
3              gL = -2G                    -1, 0, 1, 3     0.94
4              gL = -G                     -1, 0, 2, 3     4.00
5              gL = 0                      -2, -1, 1, 2    4.00
6              gL = G                      -2, 0, 1, 2     0.94
=============  ==========================  ==============  ==========

The weight of grid point i is the Lagrange weight
L(i) = Π(j≠i) (f/G - e(j)) / (e(i) - e(j)). The weights come from a
constant table of 18-bit values with 2^16 = 1.0, indexed by
stencil·32 + (log2 G - 1)·8 + f. Each weight is rounded to the nearest
integer, and the largest weight of a row takes the residue, so every row
sums to exactly 2^16. An item on a grid point (f = 0) therefore gets its
value unchanged, and a flat frame is reproduced exactly. The largest sum of
the magnitudes of a row is 1.67 (stencils 4 and 5).

The values v(g) are the aligned (and for pilots updated) grid values of the
current symbol. Each is turned to the phase of k with m(i) = k - g(i):

- θ = \|m\|·R (modulo 2^32), rounded to the 10-bit phase φ and looked up as
  for Alignment (c, s), with s negated for m < 0,
- ai = (c·vi - s·vq + 2^15) >> 16 and aq = (s·vi + c·vq + 2^15) >> 16,
- h = sat16((Σ L(i)·a(i) + 2^15) >> 16) per component.

\|m\| is at most 24, and a takes 18 bits without saturation. A tap of
weight 0 beyond the high band edge (item Ku) reads a stale word and
contributes nothing. Guard items carry h = 0.

Two bounds hold. Against Σ L(i)·v(g(i))·exp(j·m(i)·R) with exact weights and
phases, h is off by at most Σ \|L(i)\|·(π/1024 + 2^-16)·\|v(g(i))\|
+ 2^-14·V + 2 LSB, with V the largest \|v(g(i))\|. The terms come from the
table phases, the weight rounding and the roundings of a and h. Against the
channel itself, exact grid values give an interpolation error of at most
max\|Π\|·G^4·M4/24, with Π the product Π(f/G - e(i)) of the table above and
M4 the largest fourth derivative over k of the channel in the frame of R.
For paths of gains c(p) at delays τ(p) and the slope's delay τR, M4 is at most
Σ \|c(p)\|·(2π\|τ(p) - τR\|/N)^4. Next to subcarrier 0 (stencils 4 and 5)
the bound is about seven times that of an inner span.

The table compares the two rules on the channel of
``top/qam1024_two_path_backoff`` at N 256, D 24 and backoff 32 with exact
grid values, as the worst error in dB of the peak response
(``make study-chest``, two antennas).

=============  ======================  ==========  =========
Rule           Next to 0 (\|k\| < 2G)  Band edges  Elsewhere
=============  ======================  ==========  =========
linear         -27.4                   -38.9       -38.7
cubic          -48.2                   -59.9       -64.8
=============  ======================  ==========  =========

Items are held until the item (3G+1)·NUM_ANT places later has entered, which
makes v(gL + 3G) available. After the last item of a symbol the held items
drain at one per cycle. The output follows the item that releases it by 23
cycles.

A symbol that starts while the previous one drains is held further ahead.
When a D 24 symbol is followed by a D 6 symbol at the least gap of 16 cycles,
the lead on the large build is 84 items, or twelve grid words, and it lasts
for the whole symbol because four antennas bring one item per cycle. The grid
words therefore wait in a queue of 16 words on the large build. On the small
build the input brings one item per two cycles, the lead falls back to the
threshold, and the queue of 8 words never holds more than five.

Phase and Slope Trackers
------------------------

Per data symbol the unit sums over the pilots z(k) = Σa (LS·conj(h) >> u(a))
and Sφ = Σk z(k). LS·conj(h) is exact in 33 bits per part, and each part is
shifted by the weight shift u(a) of its antenna (arithmetic, see Antenna
Weights) before the antennas are added. Each z(k) is rounded to Zt = sat18((z + 2^15) >> 16), and
Sd = Σk Zt(k)·conj(Zt(k - λ)) pairs pilots λ = D·2^q subcarriers apart, with
q = log2 N - log2 G - 5 (λ is about N/10, so the slope is measured over a
tenth of the band). The pair across subcarrier 0 in stagger phase 0 is
skipped. Both sums are normalized so that neither part reaches 2^21 (shift by
the bit length of the larger part minus 21, arithmetic) and are passed through
the shared CORDIC (24-bit input and angle, 22 stages) in vectoring mode. A
zero vector gives angle 0 and magnitude 0.

The errors are eP = angle(Sφ)·2^8 and eR = (angle(Sd)·21846) >> (log2 N + 3)
in the 32-bit units above. The trackers are second order. A usable symbol
(see Usable Symbols) updates them as follows:

- Rpost = Rpred + (eR >> 2), ρR = ρR + (eR >> 4),
- Ppost = Ppred + (eP >> 2), ρP = ρP + (eP >> 4).

A data symbol that is not usable advances by prediction only. It sets
Rpost = Rpred and Ppost = Ppred and keeps both rates.

The rule is that a tracker applied one symbol late must carry the change per
symbol as a state of its own and add it to the next prediction. A first-order
loop (ρ = 0) leaves a constant error equal to the drift per symbol. At 5 ppm,
N = 4,096 and L = 1,024 this is 0.0256 sample per symbol and limits the
band-edge EVM near -17 dB, while the second-order loop removes it within
about 15 symbols.

The trackers assume consecutive symbols, so the rates survive a preamble only
when every symbol since the last valid preamble followed its predecessor. A
symbol breaks the sequence when its sequence number (modulo 2^16) is not that
of the previous symbol to reach the unit plus one, or when it carries
``FLAG_LOCK_FIRST``. Symbols of every kind count, aborted and tracking-only
ones included, and the first symbol after a reset breaks the sequence. At a
preamble that is not aborted the rates restart from zero when no preamble was
valid before, or when a symbol since the last valid preamble broke the
sequence, the preamble itself included. Otherwise, when its N or L differs from
that of the last valid preamble, both rates are converted to the new symbol
length (see Rate Conversion). The break takes effect at that preamble only,
and a data symbol before it still predicts with the old rates. A preamble that follows a tracking-only symbol seeds ρR and ρP instead
(see Slope Rate Seed and Common-Phase Rate Seed), and a rate whose seed is
dropped then stays at zero.

Sequence numbers keep counting across a loss of lock, and a symbol issued
without a window never reaches the unit. A new lock whose first region is not
windowed therefore leaves a gap in the numbers. When the first region is
windowed as a tracking-only symbol and no issued window was cancelled at the
loss, the numbers run on without a gap, and ``FLAG_LOCK_FIRST`` of the first
region marks the lock. Without the rule, rates learned on a false lock would
carry into the first frame of the next one.

Every preamble sets Rpost to its slope R0 and clears Ppost. The labels of
phase s take Rpost, Ppost and bexp after the update, so those of a symbol that
is not usable take Rpred and Ppred. Its pilots were written aligned to the
prediction.

Usable Symbols
--------------

The trackers learn only from symbols whose pilots carry signal. A data symbol
that updates its estimate is usable when

    T = 2·s + L2(n) + min(L2(ΣE) - L2(Emax), L2(a)) ≥ Q_USE,

with s the L2 difference of the symbol's SNR report (Noise, Weights and SNR)
before its conversion to dB,

    s = L2(M) + 1024·sh - 737 + L2(65536 + v) - 16384 - L2(ΣE),

where M is the CORDIC magnitude of Sφ, sh its normalization shift and v the
noise ratio of the phase before its update. s is -2^30 when Sφ is zero, and
L2(ΣE) is 0 when ΣE is zero. n is the number of pilots per antenna, a the
number of enabled antennas, Emax the largest E >> u(a) of the enabled
antennas (the terms of ΣE, 0 when none is enabled) and Q_USE the constant of
Tracker Gate Calibration. L2(a) is 0, 1,024, 1,631 and 2,048 for one to four
antennas, and 0 when none is enabled. T is held in 34 bits, two's complement.

T is log2 of n·a·ρ², a measure of Sφ against its own noise. When the pilots
carry noise alone, \|Sφ\| is of the order of √(n·a) times the noise and the
stored value, so n·a·ρ² stays bounded whatever the level of that noise, while
for a symbol with signal it grows with n·a. The bound holds for a sum of a
antennas of equal weight. Weights that no longer match the noise make fewer
antennas count, and ΣE over its largest term limits a to the number that
count. The tail of the bound is heaviest at the fewest pilots, which sets
Q_USE.

A symbol that is not usable still writes its pilots through the time filter,
because the decision is known only after its last item. Its noise, noise
ratio v, weights and SNR report follow as for any other symbol. Later data
symbols of the same frame use those pilots. The next preamble rewrites every
grid point.

Rate Conversion
---------------

ρR is the slope change per symbol, ε·2^32·(N + L)/N for a sampling-clock
offset ε, and ρP is the common-phase change per symbol, which grows with
N + L for a carrier offset. A change of N or L at a preamble converts both,
so that the drift per sample carries over. With Lcode = L/8, the index
i = Lcode·2^(12 - log2 N) = 512·L/N lies within 0 and 128. With i0 and n0 the
index and log2 N of the last valid preamble and i1 and n1 those of the
current one,

- F = RT(i0)·(512 + i1), with RT(i) = round(2^25/(512 + i)),
- ρR' = (ρR·F + 2^24) >> 25,
- ρP' = (ρP·F + 2^(t-1)) >> t, with t = 25 - n1 + n0,

with arithmetic shifts of the signed 32-bit rates, taken modulo 2^32. RT is a
generated constant table of 129 entries of 17 bits (65,536 for i = 0), and F
lies below 2^27. A seed taken at the same preamble replaces the converted
rate. A preamble with the N and L of the last valid one keeps the rates
unchanged.

Preamble Slope
--------------

The FFT window starts up to the backoff before the prefix end, and the
channel delay adds to that, so the estimates carry a linear phase in k. R
holds it in absolute terms from the preamble on, so that Rpred is the slope
of the current symbol. A preamble sums
C = Σk Σa (LS(k)·conj(LS(k - 2)) >> u(a)) over the even used subcarriers k
whose neighbour k - 2 is used on the same side of subcarrier 0, and all
antennas, with each part of each product shifted by the weight shift of its
antenna (Antenna Weights).
C is normalized and passed through the CORDIC as Sφ is (the same register
and steps). With its angle α in 24-bit units, R0 = α·2^7 (modulo 2^32), half
the angle per two subcarriers. The slope enters the alignment only through
differences R - R(p). Its absolute value sets the frame of the frequency
interpolation. Two
subcarriers apart the angle is unambiguous up to a delay of N/4, beyond the
N/(2G) that the grid can resolve at all.

Slope Rate Seed
---------------

At 5 ppm and N 4,096 the window drifts by about 0.026 sample per symbol,
which turns a band-edge pilot by about 0.065 rad per symbol. A 1024-QAM
corner point cannot carry that, so ρR must be right before the first data
symbol. The frame found at lock is not demodulated, but its data symbols
whose window start has not passed are delivered with ``FLAG_TRAIN`` set. The
unit measures the slope change between the last of them and the next
preamble and seeds ρR with it. Seeds are taken over the whole sampling-clock
offset range of the receiver (see Sampling-Clock Offset in the signal
format), up to half a sample per symbol.

A symbol with ``FLAG_TRAIN`` set and j other than 0 is tracking-only. It
leaves no item, grid word, weight or SNR report, and it changes neither the
trackers nor the labels. Unless ``FLAG_ABORT`` is also set, its pilots (the
grid points of its stagger phase s other than 0) are written to the estimate
RAM as LS values, and the unit records s, N, L, D, bexp and the distance
d = K + 1 - j to the next preamble, with K and j from the descriptor. The
record is valid for d = 1, 2 or 4 only, which divide by a shift. The move sum
M is cleared. Every later symbol other than a preamble adds
move·2^(32-log2 N) to M, an aborted tracking-only symbol included.

The record also holds two sequence numbers (descriptor field seq, modulo
2^16), the target number, which is the symbol's own number plus d, and the
expected number, which is its own number plus 1. Every later symbol must
carry exactly the expected number, which then advances by one. A symbol with
any other number voids the record. A preamble seeds when it is not aborted,
the record is valid, its own sequence number equals both the expected and the
target number, and its N, L and D equal the recorded ones. An L that differs
would scale the measured drift by (N + L)/N of the wrong prefix, so both
seeds are dropped.

Window control numbers every issued symbol, windowed or not, and a symbol
issued without a window never reaches the unit. Every such symbol between the
record and its preamble therefore voids the record through the gap in the
numbers, whatever its move, including a symbol that had no move and would not
have changed M. The same holds for the preamble itself, so a later preamble
never takes the stale record.

A seeding preamble reads the stored value at every grid point g of phase s
other than 0 and aligns it as described in Alignment, with

- dR = M + move·2^(32-log2 N), the preamble's own move included,
- dP = 0,
- db = bexp of the record - bexp, clamped to -15 and 0.

Only angles are taken from the seed, so the stored value is never scaled up.
A positive db would saturate large stored values in 16 bits and clip their
phase, and the scale of z does not matter to the seed.

With h the aligned value and LS the preamble's value at g,
z(g) = Σa (LS·conj(h) >> u(a)), each part shifted by the weight shift of its
antenna (Antenna Weights). Zt and Sd follow Phase and Slope Trackers with the
seed lag λs in place of λ,

    λs = D·2^(q + f'),  f' = min(q + 2 - log2 d, LOG2_NMAX - 6) - q,

which is 3N/(8d) wherever the lag buffer of the statistics holds it. Pairs
that far apart barely overlap at d of 1. At the trackers' lag λ every
interior grid point would enter two pairs, the noise of the chain would
cancel along it, and the seed would rest on the few points at the band edges,
where the drift's own interference is largest. The slope change of d symbols
turns a pair by at most 2π·(d/2)·λs/N = 0.375π within the supported offset
range, so noise has a margin of 0.625π before the angle of Sd wraps. The
pairs that would use the missing grid point 0 in stagger phase 0 are skipped
as at λ. The table lists where the buffer holds the lag below 3N/(8d).

=====  =================================  ===================
Build  N and D                            λs at d of 1
=====  =================================  ===================
large  4,096 with D 6                     λ (3N/32)
large  4,096 with D 12, 2,048 with D 6    2λ
small  2,048 with D 6                     λ
small  2,048 with D 12, 1,024 with D 6    2λ
=====  =================================  ===================

The seed error is e = eR >> f' (arithmetic), which is eR formed for the lag
λs, and the seed is ρ = e >> log2 d. e takes the place of eR in Common-Phase
Rate Seed. ρR takes the seed when the plausibility bound, the SNR floor and
the seed gate below all pass. Otherwise the seed is dropped, and ρR follows
the rate rule as at any other preamble. The preamble itself is processed as
usual, and every preamble clears the record.

**Preamble S/N.** The gate predicts the noise of the seed from the S/N of the
seeding preamble,

    s = L2(ΣA - ΣE) - L2(ΣE)

in Q.10 log2 units, with ΣA and ΣE the weighted sums of the preamble over the
enabled antennas (Noise, Weights and SNR, A over the even used subcarriers,
E over the odd ones). The subtraction is exact in 48 bits. The odd subcarriers
carry the noise and the interference of the drift within the symbol, so s
counts both as noise. When ΣA ≤ ΣE the seed is dropped. When ΣE = 0 and
ΣA > 0, s is the constant S_SAT = 32,767, so that the gate passes on the SNR.
The SNR report of the preamble is not changed by this and stays (S + N)/N.

**Pair power.** The statistics also sum the pair power

    P = Σ (\|Zt(k)\|² + \|Zt(k - λs)\|²)

over the pairs of Sd, exact in 48 bits. The two points of a pair λs apart
often differ in power, and a pair of a strong and a weak point carries the
noise of the weak one. With the noise of z taken as equal at every point,
the angle of Sd has a variance of about P²/(2·n·a·ρs·\|Sd\|²) rad², where n
is the number of pairs, a the number of enabled antennas and ρs = 2^(s/1024)
the per-antenna S/N. For pairs of equal power this is 2/(n·a·ρs), and it
grows as the powers of the two points of the pairs part. The noise of z
grows with its power, so the equal-noise form overstates the variance on
channels with fades, and the gate is conservative there.

**Seed gate.** Let α be the CORDIC angle of Sd in 24-bit units (the angle
from which eR is formed), M and sh the CORDIC magnitude of Sd and its
normalization shift, so that L2\|Sd\| = L2(M) + 1024·sh - 737. The gate
forms

- pair term = 2·L2\|Sd\| - 2·L2(P) + 2048,
- base = L2(n) + L2(a) + s + pair term,
- significance = 2·L2(\|α\|) + base,
- precision = base + 2048·(log2 d + f'),

and passes when s ≥ S_FLOOR, M > 0 and either significance ≥ Q_SIG or
precision ≥ Q_ABS, with the calibrated constants of Seed Calibration. The
pair term is 0 for pairs of equal power. L2 is the logarithm of Noise,
Weights and SNR, and \|α\| of -2^23 is 2^23. A zero Sd gives M = 0 and
seeds nothing.

The significance rule takes a seed that is large against its noise,
α² ≥ k²·σ², with the factors of the angle unit and of σ² folded into Q_SIG.
Such a seed is better than zero rates even with an error of some tens of
percent. The precision rule takes a seed whose predicted band-edge rate
error (Ku/λs)·σ/d = (13/3)·σ/(d·2^f') is small in absolute terms, so a small
drift measured at a high SNR is seeded although its angle is small. The SNR
floor drops seeds whose noise the prediction no longer describes.

The terms are formed in the finisher steps of the table. Every L2 value lies
below 49,152, L2(n) is at most 12,282 (n < 2^12), L2(a) at most 2,059,
L2(\|α\|) at most 23,563 and L2(M) at most 24,575. s lies within ±49,146
and sh is at most 27, so the pair term lies within ±2^17, significance and
precision lie within ±2^18, and all three are held in 20 bits, two's
complement, as are Q_SIG and Q_ABS.

==============================  ===========================  ======
Term                            Width                        Step
==============================  ===========================  ======
ΣA - ΣE, ΣE = 0                 49 bits, flag                5
ΣA > ΣE                         flag                         6
L2(ΣA - ΣE), L2(ΣE)             16 bits                      9, 10
L2(n), L2(a)                    14 and 12 bits               11, 12
s                               17 bits, two's complement    13
L2(P)                           16 bits                      14
base without the pair term      20 bits, two's complement    14
SNR floor decision              flag                         15
\|α\|                           24 bits                      29
L2(\|α\|)                       15 bits                      33
L2(M)                           15 bits                      34
pair term                       20 bits, two's complement    35
significance, precision         20 bits, two's complement    36
ρR takes its seed               flag                         37
==============================  ===========================  ======

**Plausibility bound.** The bound passes when -B(N) < ρ < B(N) with
B(N) = 2^min(22, 32 - log2 N), one sample per symbol for N of 1,024 and more.
Within the supported range \|ρ\| stays below half of 2^(32 - log2 N), so a
seed at the bound measures an offset far outside it.

Common-Phase Rate Seed
----------------------

The input stage is still removing the carrier offset error of acquisition
when the first frame is demodulated, so the common phase turns from symbol to
symbol (about 0.013 rad per symbol at N 4,096). The same record therefore
seeds ρP. The phase of Σz(g) carries the common-phase change ΔP and, through
the power centroid of the channel in k, the slope change eR. The slope is
removed to first order before the angle is taken, because
z(g)·(1 - j·2π·g·e·2^-32) has the phase ΔP alone, with e the seed error of
Slope Rate Seed.

Over the grid points g of the seed the unit sums z(g) and the rounded
values Zt(g) of Slope Rate Seed:

- Z0 = Σg z(g),
- Z1 = Σg g·Zt(g),

each part exact in 48 and 40 bits (two's complement). With e the seed error
of Slope Rate Seed, before the shift by log2 d,

- c = (e·51472) >> 16 (arithmetic, 51472 = round(2π·2^13)),
- Ur = Re(Z0)·2^13 + c·Im(Z1),
- Ui = Im(Z0)·2^13 - c·Re(Z1),

in exact integer arithmetic. Z0 is summed at full precision, because it
carries the phase itself, while Z1 enters only through the correction. U is
normalized so that neither part reaches 2^21 (shift by the bit length of the
larger part minus 21, arithmetic) and passed through the shared CORDIC after
Sφ and Sd. A zero vector gives angle 0. With its angle β in 24-bit units the
seed is ρP = (β·2^8) >> log2 d (arithmetic, modulo 2^32).

The first-order removal is exact only for a power profile symmetric in g, and
its error grows quickly with the band-edge turn x = 2π·\|e\|·Ku·2^-32 of the
slope change. Near x = 4.3 rad on a flat channel Re(U) passes through zero and
the seed takes the wrong sign. ρP therefore takes the seed only when
-E(N) ≤ e ≤ E(N), with E(N) = floor(x_max·2^32/(2π·Ku)) from the table of
Seed Calibration.

**Common-phase gate.** ρP has a gate of its own, formed as the seed gate of
Slope Rate Seed. It uses the CORDIC angle β of U in 24-bit units and the
number m of grid points summed into Z0, which are the grid points of phase s
other than 0. With ρs as in the seed gate the angle of Z0 has a variance of
about σP² = 1/(m·a·ρs) rad². Each z(g) enters Z0 once, so Z0 has neither
overlapping pairs nor pairs of unequal power, and the noise of Z0 grows with
its total power alone, which s measures. The gate forms

- baseP = L2(m) + L2(a) + s,
- significanceP = 2·L2(\|β\|) + baseP,
- precisionP = baseP + 2048·log2 d,

and passes when significanceP ≥ Q_SIG_P or precisionP ≥ Q_ABS_P, with the
calibrated constants of Seed Calibration. The significance rule takes a seed
whose angle is large against σP, and the precision rule a seed whose
predicted error σP/d is small in rad per symbol. \|β\| of -2^23 is 2^23, and
β is 0 when U is zero.

The constants and the floor S_FLOOR_P are calibrated on their own. The slope
removal carries the noise of e into β through the power centroid of the
channel in g, which σP leaves out.

ρP takes the seed when all of the following hold:

- the preamble seeds (the record rules of Slope Rate Seed),
- ΣA > ΣE and s ≥ S_FLOOR_P, the common-phase floor,
- the plausibility bound on ρ passes,
- -E(N) ≤ e ≤ E(N),
- the common-phase gate passes.

This is independent of the decision on ρR. A drift too small to be
significant still leaves its measured e, and the slope removal uses that e in
either case. The range test is made on the measured e as well. When ρR is not
seeded, e can lie within ±E(N) while the true slope change lies beyond it, so
the removal is then used beyond x_max. The calibration sets hold such seeds
(offsets up to 400 ppm at every SNR), and they count against P_BAD like any
other. Because E(N) lies below B(N) for every N, the plausibility bound
never drops a seed that passes the range test, and it is listed for
completeness. Otherwise ρP follows the rate rule of Phase and Slope Trackers.
The seed is written before the next symbol starts (see Mode Changes, Errors
and Reset).

m is counted where Z0 is summed. It is at most 555 (N 4,096, D 6) and is held
in 12 bits, and L2(m) is at most 9,338. The ranges of the other terms are
those of the seed gate, so baseP, significanceP and precisionP lie within
±2^17 and are held in 18 bits, two's complement, as are Q_SIG_P and Q_ABS_P.
The common-phase terms are formed in the finisher steps of the table. The
L2 unit is the one of the seed gate.

==============================  ===========================  ======
Term                            Width                        Step
==============================  ===========================  ======
L2(m)                           14 bits                      13
baseP                           18 bits, two's complement    14
precisionP                      18 bits, two's complement    15
precisionP decision             flag                         16
floor, bound and range of e     flag                         36
\|β\|                           24 bits                      63
L2(\|β\|)                       15 bits                      67
significanceP                   18 bits, two's complement    68
ρP takes its seed               flag                         69
ρP written                      32 bits                      70
==============================  ===========================  ======

The datapath is sized for the values that a taken seed can have, with
x_max at most 0.4 rad. Then \|e\| ≤ E(256) < 2^22 and \|c\| < 2^21, so c is
formed from the low 23 bits of e and held in 22 bits (two's complement). Z1
lies within ±2^17·Σ\|g\| < 2^36, so \|c·Z1\| < 2^54, and Z0 lies within
±2^33 per grid point, so \|Z0\|·2^13 < 2^56 and U fits 57 bits. When e lies
outside ±E(N), c, U and β are of no consequence and may wrap.

Seed Calibration
----------------

The SNR floor S_FLOOR, the gate constants Q_SIG and Q_ABS, the floor S_FLOOR_P
and constants Q_SIG_P and Q_ABS_P of the common-phase gate and the largest
band-edge turn x_max of the common-phase seed are chosen on channel
realizations that no test uses (``dv/unit/chest/seed_gate_study.py``) and then
fixed. The study
runs the seed arithmetic of Slope Rate Seed and Common-Phase Rate Seed on
model spectra. The slope part takes about 40 minutes on two processes and
the common-phase part (``--phase``) about as long. ``--short`` takes 30 seeds
per cell, and ``--check --small`` measures the constants with the seed lags of
the small build.

A seed is bad when its band-edge rate error \|ρ - ρtrue\|·2π·Ku·2^-32
exceeds the band-edge turn \|ρtrue\|·2π·Ku·2^-32 that zero rates would
leave plus E_FLOOR, half the phase margin of a 1024-QAM corner point. Such a
seed is worse than no seed. In every cell of the set at most a fraction
P_BAD of all seeds may be taken and bad. Among the constants that meet this
criterion the study takes those that take the most good seeds over the whole
set, with S_FLOOR at least 0 dB, and then measures them on a second set drawn
in the same way from other realizations. The criterion was fixed before the
study was run.

A cell is one combination of N (256, 1,024 and 4,096), D (6 and 24), 1 or 4
antennas, SNR (-10, -3, 0, 2, 3, 5, 10, 15, 20 and 30 dB and noiseless), d
(1, 2 and 4), offset band (0, 0 to 50, 50 to 200 and 200 to 400 ppm within
the supported range, and the top tenth of the supported range, of either
sign) and channel kind (flat, two-path, exponential, and two paths of equal
power 1 to 1.5 samples apart, which leave one fade in the band). The lag
buffer is that of the large build. Each seed draws its own realization of
the channel, an L of
N/32, N/8 or N/4 among those for which the band lies in the supported range,
a stagger phase, a delay and a common-phase step of up to 0.02 rad per
symbol. The drift within a symbol turns subcarrier k by up to π·k·ε on
either side. In a data symbol this is modelled as interference of
(π·k·ε)²/3 of the subcarrier's power. In a preamble, whose odd subcarriers
carry no signal, the even subcarriers receive (π·k·ε)²/12 and the odd ones
(π·k·ε)²/4 of the power of the neighbouring signal.

x_max is the largest multiple of 0.05 rad, at most 0.4, for which no
noiseless seed with x ≤ x_max has a common-phase rate error above E_PHASE,
a third of the common-phase rate that the seed removes at N 4,096. These
seeds see a pure delay change, without the interference of the drift within
the symbol, so that only the first-order slope removal is measured.

The table gives the criterion and the calibrated values.

===========  ==========================================================
Value        Result
===========  ==========================================================
E_FLOOR      0.016 rad per symbol (criterion)
P_BAD        0.01 (criterion)
E_PHASE      0.004 rad per symbol (criterion)
S_SAT        32,767 (s when ΣE = 0, not calibrated)
S_FLOOR      0 (0.0 dB)
Q_SIG        49,049 (\|α\| ≥ 4.3·σ)
Q_ABS        20,502 (predicted band-edge rate error 0.0059 rad per symbol)
S_FLOOR_P    850 (2.5 dB)
Q_SIG_P      49,613 (\|β\| ≥ 7.3·σP)
Q_ABS_P      14,959 (predicted common-phase rate error 0.0063 rad per symbol)
x_max        0.40 rad
===========  ==========================================================

The table lists E(N) for the calibrated x_max.

=======  ==========
N        E(N)
=======  ==========
256      2,629,097
512      1,314,548
1,024    657,274
2,048    328,637
4,096    164,318
=======  ==========

The calibration set holds 100 seeds per cell in 7,392 cells (the 200 to
400 ppm band lies outside the supported range at N 4,096). The constants take
259,835 of its 500,746 good seeds. On the second set 259,814 of 739,200 seeds
are taken, 25 of them bad, and one cell exceeds P_BAD with 2 bad seeds of 100
(N 256, D 6, four antennas, 30 dB, d 1, no drift, flat channel). With the
seed lags of the small build the second set gives 256,266 seeds taken, 20 of
them bad, and the same cell beyond P_BAD. The table gives the share of the
good seeds of the second set that are taken with the lags of the large
build, pooled over the other cell dimensions.

=========  ======  =========  ==========  ===========  =====
SNR        0 ppm   0-50 ppm   50-200 ppm  200-400 ppm  limit
=========  ======  =========  ==========  ===========  =====
0 dB       0.000   0.027      0.063       0.064        0.080
2 dB       0.000   0.119      0.301       0.258        0.430
3 dB       0.000   0.146      0.348       0.298        0.487
5 dB       0.000   0.194      0.439       0.363        0.572
10 dB      0.000   0.306      0.578       0.524        0.721
15 dB      0.000   0.393      0.650       0.663        0.824
20 dB      0.039   0.475      0.727       0.820        0.913
30 dB      0.522   0.680      0.904       0.964        0.983
noiseless  1.000   0.995      0.990       0.987        0.991
=========  ======  =========  ==========  ===========  =====

No seed is taken at -10 and -3 dB. A good seed without drift has an error
below E_FLOOR, and most of them are dropped because they are not significant.
The criterion costs the weak cells their seeds. Of the 2,640 cells from 10 dB
up with drift, 507 take less than a tenth of their good seeds. They are
mostly at N 256, where a quarter to all of the cells from 10 to 20 dB lose
their seeds, and at N 1,024 with one antenna or D 24 up to 20 dB, where up to
half of the cells do. These frames start from zero rates.

With x ≤ x_max the pure-delay seeds have a common-phase rate error of at most
0.0031 rad per symbol.

S_FLOOR_P, Q_SIG_P and Q_ABS_P are calibrated in the same way, after the slope
constants, on two further sets of the same cells. The common-phase gate has
a floor of its own, because its model leaves out the noise that e carries
into β through the power centroid of the channel in g, and that noise grows
faster than the model towards 0 dB. With the slope floor of 0 dB the
significance rule would have needed \|β\| ≥ 16.6·σP. In these sets the
common-phase step is drawn up to 0.02 rad per symbol for half of the seeds
and from 0.02 to 0.2 rad per symbol for the other half, which covers the
carrier-offset residual of acquisition. A common-phase seed is bad when
\|ρP - ρtrue\| exceeds \|ρtrue\| + E_FLOOR, both in rad per symbol, and the
same P_BAD applies. The constants take 114,724 of the 480,288 good seeds of
the calibration set. On the second set 114,801 of 739,200 seeds are taken,
26 of them bad, and no cell exceeds P_BAD (114,809 and 24 with the seed lags
of the small build). Of the seeds taken 55,574 are taken without the slope
seed. The table gives the share of the good seeds of
the second set that are taken, pooled over the other cell dimensions.

=========  ======  =========  ==========  ===========  =====
SNR        0 ppm   0-50 ppm   50-200 ppm  200-400 ppm  limit
=========  ======  =========  ==========  ===========  =====
2 dB       0.006   0.003      0.001       0.001        0.000
3 dB       0.144   0.064      0.008       0.003        0.001
5 dB       0.273   0.120      0.015       0.005        0.001
10 dB      0.360   0.186      0.043       0.014        0.003
15 dB      0.556   0.339      0.100       0.034        0.014
20 dB      0.765   0.526      0.192       0.079        0.028
30 dB      0.978   0.741      0.360       0.166        0.080
noiseless  1.000   0.766      0.389       0.226        0.120
=========  ======  =========  ==========  ===========  =====

No common-phase seed is taken at 0 dB and below. Most seeds of the upper
offset bands are dropped by the range test on e, because their band-edge
turn exceeds x_max.

Noise, Weights and SNR
----------------------

Logarithms are Q.10 values L2(x) = 1024·m + LT(i), where m is the position of
the leading one of x, i the next six bits and LT(i) =
round(1024·log2(1 + (i + 0.5)/64)). L2(0) = 0. For each antenna the unit sums
the pilot residual E = Σ\|LS - h\|² and the pilot power A = Σ\|LS\|² over the
n pilots. ΣE and ΣA are the sums over the enabled antennas of E >> u(a) and
A >> u(a) (48 bits), with the weight shifts of Antenna Weights. Each term is
shifted one finisher step before it is added, so the sums are complete at
step NUM_ANT + 1, the step at which the seed gate first reads them.
The measured noise is

- data symbol: λmeas = L2(E) - L2(n) - L2(65536 + v) + 16384, with v the ratio
  of the phase before its update, which removes the stored estimate's own
  noise,
- preamble: λmeas = L2(E) - L2(n), with E summed over the odd used
  subcarriers, which carry noise only, and A over the even ones.

The smoothed value λ is set by a preamble and follows
λ = λ + ((λmeas - λ) >> 2) on data symbols (20-bit, arithmetic shift). At each
symbol start λ moves by 2048·(bexp_prev - bexp), so it is always in units of
the current mantissa. The floor is λfl = L2(``reg_ce_noise_floor``).

The weight of the next symbol uses λ' = max(λ, λfl):
x = 1024·g - λ', I = x >> 10, ``ce_w_man`` = ET(x[9:4]) with
ET(j) = round(32768·2^(j/64)), and ``ce_w_exp`` = 15 - I, so that
w = ``ce_w_man``·2^-``ce_w_exp`` = 2^g/σ². An exponent below 0 gives 0 with
mantissa 65535, one above 63 gives 63. Disabled antennas, preambles and
symbols without a valid estimate carry mantissa 0 and exponent 63.

g is the combined-gain exponent ``ce_g_exp``. After each symbol
t(a) = L2(A) - L2(n) - max(λ, λfl) over the enabled antennas and
g = 11 - (max t >> 10) - ceil(log2 n_en), clamped to ±24. The mean combined
gain then lies between 2^8 and 2^12, which leaves 18 dB of headroom in 18
bits. The post-combining SINR is G·2^-g.

The SNR of a data symbol is 10·log10(\|Sφ\|(1 + v)/ΣE) over the enabled
antennas, the mean per-antenna SNR. The magnitude is the CORDIC output with
its gain (L2 = 737) and normalization shift removed. A preamble reports
10·log10(ΣA/ΣE), which is (S + N)/N. The Q8.8 value is
(L2 difference·771 + 512) >> 10, saturated to 16 bits. A zero residual gives
0x7FFF. Symbols without a valid estimate, aborted symbols and data symbols
before the first preamble report 0x8000. Every symbol other than a
tracking-only one produces exactly one report.

Antenna Weights
---------------

The sums over antennas that steer every antenna are weighted. These are z of
the trackers, C of the preamble slope, z(g) of the seeds, and ΣA and ΣE of
the SNR and the seed gates. Antenna a enters with the weight 2^-u(a), the
maximum-ratio weight against the antenna of least noise rounded to a power of
two. An antenna that carries no usable signal takes the largest shift. At
every preamble the unit notes for each antenna whether its
t(a) = L2(A) - L2(n) - max(λ, λfl), log2 of (S + N)/N per pilot of that
preamble, is at least 1,024 (S/N of 0 dB). At the start of every symbol,
with λ'(a) = max(λ(a), λfl) as for the combiner weights,

- an enabled antenna below that mark takes u(a) = 15 while some enabled
  antenna reaches it,
- λmin is the smallest λ'(a) of the other enabled antennas,
- u(a) = (λ'(a) - λmin) >> 10, clamped to 15, for those antennas.

A dead antenna, or a silent one with far less noise than the live one, adds
its noise to the sums without signal, and the second would otherwise set
λmin and shift the live antenna down. Noise alone reaches the mark in about
one preamble in 10^4 at N 256, where t of noise alone has a standard
deviation of about 0.2 in log2 over the 104 even and 104 odd subcarriers.

u counts whole steps, so antennas of equal noise keep u = 0 unless their
smoothed λ differ by a factor of two. Every u is 0 when no antenna is enabled,
and from a reset or a change of the antenna enables until a preamble has been
processed, so that each enabled antenna has been measured. The shifts hold
until the next symbol start. A disabled antenna carries zero from the input
stage and adds nothing. The first preamble after a reset or an enable change
therefore sums with equal weights.

With weights in proportion to 1/σ², Σa w·S / Σa w·N is the mean of the
per-antenna S/N of the antennas that carry signal. The SNR reports and the
preamble S/N s keep that meaning, and L2(n) + L2(a) + s of the seed gates
becomes the S/N of a maximum-ratio sum. With equal noise and signal on every
antenna every u is 0 but for rare excursions of λ, which gives the sums of
equal weights on which Seed Calibration was made. Where an antenna carries
no signal the seed gates now see the sums without it.

Tracker Gate Calibration
------------------------

Q_USE is chosen on realizations that no test uses
(``dv/unit/chest/track_gate_study.py``, ``make study-track``) and then fixed.
The criterion, fixed before the study, is that in every cell at most a share
P_FALSE = 10^-6 of the symbols whose pilots carry noise alone pass. One such
pass moves ρP by up to 0.2 rad per symbol, and an outage of 800 symbols then
passes one with a probability below 10^-3. The study forms T of Usable Symbols
from 10^7 noise-alone symbols per cell, in the cells where the bound has its
heaviest tail. These are N 256, D 24, one antenna and v = 1.0, the pilots of
stagger phase 0 (8 pilots) and 1 (9 pilots), a noise of -5, 0 and 5 dB against
the stored value, and a stored value that is a flat channel or itself noise
(k = 0 in an outage). Three further cells hold N 256, D 12 with one antenna,
and N 256, D 24 with weights that no longer match equal noise, u of (0, 7) and
(0, 7, 7, 7). Q_USE is the smallest multiple of 64 that meets the criterion on
the calibration set.

The table gives the result.

===========  ================================================================
Value        Result
===========  ================================================================
P_FALSE      10^-6 per noise-alone symbol (criterion)
Q_USE        9,024 (n·a·ρ² ≥ 450)
===========  ================================================================

At Q_USE the calibration set passes at most 10 of 10^7 noise-alone symbols in
a cell (8 pilots, 0 dB, flat stored value), and 1 each with the unmatched
weights. A symbol with signal passes at ρ ≥ √(450/(n·a)), which is 8.8 dB for
8 pilots on one antenna, 5.5 dB at N 256, D 12 with two antennas (35 pilots)
and -3.5 dB at N 4,096, D 6 with four antennas (2,220 pilots). Below these a
symbol advances by prediction and the rates hold. On a second set
drawn in the same way from other realizations, one cell exceeds P_FALSE with
16 passes of 10^7 (8 pilots, 0 dB, flat stored value). The others pass at most
8, and the cells with unmatched weights 3 and 2.

Mode Changes, Errors and Reset
------------------------------

N and D are taken from the preamble. A data symbol whose N or D differs from
the last valid preamble, or that arrives before any preamble, is passed with
h = 0 and zero weights, and it changes no state. A symbol with ``FLAG_ABORT``
set uses the stored estimates but writes nothing. Its trackers advance by
prediction only. An aborted preamble leaves no valid estimate until the next
preamble.

A reset drops every item in flight and clears the trackers, labels, weights,
the seed record and the valid-estimate state, and the next symbol breaks the
sequence. The RAM is not cleared, because nothing reads it
before a preamble has written it. Items after the reset are ignored until the
next ``fft_sos``, and an ``fft_sos`` in the first cycle after the reset is
processed normally.

The input must leave at least 16 cycles between ``fft_eos`` and the next
``fft_sos`` (the shortest prefix gives 28), and at most one subcarrier per
four cycles, as the FD bus guarantees. The trackers take 71 cycles after the
statistics of a symbol are complete and finish 90 cycles after the fourth
subcarrier above Ku has entered. At N 256 the next symbol cannot start
within 94 cycles of that subcarrier.

Registers
---------

The table lists the registers the unit reads.

===================  =====  =======  ============================================
Register             Bits   Reset    Meaning
===================  =====  =======  ============================================
reg_ce_tf_shift      3      1        time-filter weight 2^-k, k = 0 replaces
reg_ce_noise_floor   16     16       σ² floor in LSB² of the FD mantissa
===================  =====  =======  ============================================

Verification
------------

The unit tests drive the estimator and the combiner together from a file
player and compare every item, weight, exponent and SNR report with the
bit-exact model. The table lists what each test checks, on both builds.

============================  ==================================================================
Test                          Checks
============================  ==================================================================
preamble_every_d              preamble initialization and pilot updates at D = 6, 12, 24
window_moves                  moves of ±1 between pilot updates, +3 and -2, a move of 17 at lock
dc_slope_pure_delay           1024-QAM, pure delay plus backoff at D = 6, 12, 24 with moves, worst
                              estimate error next to subcarrier 0 within 1 dB of the band's worst
pure_delay_interpolation      noiseless pure delay with the window m samples early at N 256 D 24
                              m 8 and at the largest N, D 24 (m 32 at N 4,096, m 16 at N 2,048),
                              every estimate within the bound of Frequency Interpolation plus
                              the weighted errors of its four grid values and of R
cubic_stencils_every_g        noiseless 3-sample echo 6 to 10 dB down, N 256, backoff 32, D 6,
                              12 and 24, every estimate within the same bound, and the worst
                              error next to subcarrier 0, at the band edges and elsewhere at
                              most -40 dB of \|H\|
common_phase_drift            0.03 rad per symbol of common phase, EVM after convergence
clock_drift_second_order      5 ppm at the largest N, EVM printed, first-order model compared
drift_seed_from_lock          noiseless two-path channel, 5 ppm, K 2, one tracking-only symbol, then
                              two frames at N 256 and N 4,096 (large build), every 1024-QAM
                              decision from the unit's H right
drift_seed_variants           N 1,024 at 5 ppm: seed over two symbols through an aborted
                              tracking-only symbol with a move, and from stagger phase 0 with
                              a higher block exponent, seed taken within 5 % and decisions
                              right, and the first at 5 dB: neither rate seeded
seed_gate                     N 1,024, K 2: a 5 dB single-antenna tracking-only symbol without
                              drift seeds neither rate, noiseless 10 and 350 ppm seeds at L 128
                              are taken within 5 %, a noiseless drift of 1.2 samples per symbol
                              is dropped by the plausibility bound, and 350 ppm at -3 dB and
                              noise alone are dropped with s below S_FLOOR
seed_range_400ppm             N 256, D 6, 400 ppm, noiseless, L 32 with d 1, 2 and 4 and L 64
                              with d 1: ρR seeded on its significance within 5 % each time, ρP
                              seeded exactly when \|e\| ≤ E(256) and then within E_PHASE of the
                              common-phase step of 0.01 rad, and L 32 with d 1 and the drift's
                              interference within the symbol: ρR seeded on its significance
                              alone, off by at most the turn of zero rates plus E_FLOOR
seed_precision_small_drift    N 256, D 6, L 64, 5 ppm at 40 dB, d 1: ρR seeded on its precision
                              alone, off by at most the turn of zero rates plus E_FLOOR
seed_offsets_n512             N 512 with the drift's interference, three realizations each: four
                              antennas at 20 dB, D 24, -282 ppm (large build), two antennas at
                              29 dB, D 24, +205 ppm and at 20 dB, D 6, +206 ppm (small build),
                              every ρR seeded within 20 % of the drift
seed_l_change                 N 1,024 at 50 ppm, L 256 in the record and L 64 at the preamble:
                              neither rate seeded
seed_sequence_gap             N 1,024 at 50 ppm: a moved symbol missing between record and
                              preamble (the preamble on the target number), and a preamble one
                              number late: neither rate seeded
common_phase_seed_from_lock   0.03 rad of common phase per symbol and 5 ppm, K 2, one tracking-only
                              symbol, N 1,024 and N 4,096 (large build): seed within 2 % of the
                              common-phase step, every 1024-QAM decision right
common_phase_seed_no_drift    0.03 rad of common phase per symbol without drift, N 1,024, K 2:
                              noiseless, ρP seeded within E_PHASE and ρR seeded on its precision
                              no worse than zero rates plus E_FLOOR, at 30 dB ρP seeded within
                              E_FLOOR and ρR, if seeded, seeded on its precision alone and no
                              worse than zero rates plus E_FLOOR, and at 5 dB neither rate seeded
common_phase_seed_not_taken   distance 3 and an aborted tracking-only symbol: neither rate
                              seeded, N 1,024 at 300 ppm with d 4 (x beyond x_max): ρR seeded
                              within 5 % and ρP left to the rate rule by the range test alone,
                              its gate passing, and a 5 dB seed without drift: neither rate
                              seeded
rate_restart_after_gap        N 1,024 at 50 ppm and 0.01 rad per symbol, rates learned over a
                              frame: they survive the next preamble without a break, restart
                              from zero after a gap before it or a data symbol with
                              FLAG_LOCK_FIRST, every symbol before the preamble unchanged, and
                              after a gap a tracking-only symbol with FLAG_LOCK_FIRST seeds both
                              within 5 % and E_PHASE
move_field_beyond_127         moves of 128, -129, 2,047, -2,048, 1,000 and -1,500, a tracking-only
                              symbol aborted with a move of -700 and a preamble moved by 300 at
                              the largest N, bit-exact, decisions right
block_exponent_changes        exponent steps of -1 to +3 and an aborted symbol, SINR scale kept
snr_accuracy                  SNR within 1 dB (mean) and 2 dB (each symbol) at 10, 20, 30 dB
disabled_antennas             zero weights, EVM within 3 dB of the known-channel combiner
reset_mid_symbol              reset inside a symbol, data before a preamble, restart
config_change                 N and D changes at preambles, a data symbol of a foreign size
d_change_least_gap            N 256, D 24 to D 6 and D 24 to D 12 at preambles with 17 cycles
                              from ``fft_eos`` to the next ``fft_sos``, bit-exact
============================  ==================================================================
