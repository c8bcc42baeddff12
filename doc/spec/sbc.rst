Subblock Correlator
===================

``vz_sbc`` owns the delay line of the time-domain stream and estimates, once
per tracked symbol, the symbol timing, the end of the inter-symbol
interference (ISI) region, the prefix end and the fractional carrier
frequency offset. The method is the subblock correlation of "Timing and Delay
Spread Estimation Scheme in OFDM Systems", section III. Every observation
region is split into subblocks of B groups at a spacing of B/2, each subblock
is correlated with the one N groups later, and the normalized coefficient is
compared against a threshold without division or square root. A moving
average over 1 to 16 symbols steadies the decision on a slow channel.

The unit has five parts: the delay line (``vz_sbc_dline``), the region queue
and position sequencer (``vz_sbc_rgn``), the correlator banks
(``vz_sbc_bank``), the history and moving average (``vz_sbc_hist``) and the
evaluator (``vz_sbc_eval``). ``vz_sbc_norm`` is the shared mantissa and
exponent normalizer. The evaluator places three submodules.
``vz_sbc_confirm`` forms and tests the guarded three-position sums and the
crossing blends of mode 1. ``vz_sbc_floor`` holds the energy sums and the
floor test of the CFO estimate. ``vz_sbc_ref`` holds the plateau reference and
forms the constants of the relative test once per region. The threshold test
is written once, in ``vz_sbc_thresh``, which the evaluator places for the
averaged sums and ``vz_sbc_confirm`` for the guarded sums and the blends. It
gives the absolute and the relative outcome of the threshold and guard levels
with the same latency of eight cycles in both. The blends of a position enter
the test in the three cycles after its guarded sum, so the ISI end of a
region is known 14 cycles after its last position has been evaluated, ahead
of the CFO angle. The region takes its mode and reference in the cycle after
its correlation starts (the tap-bus cycle that carries slot 0 of group
s + N), so a reference strobed in or before that cycle applies to the region.

Ports
-----

The table lists the ports. Widths named in capitals come from the shared
include files.

=================  =====================  ====  ===========================================
Port               Width                  Dir   Meaning
=================  =====================  ====  ===========================================
clk                1                      in    clock
rst_n              1                      in    asynchronous reset, active low
in_td_valid        1                      in    TD bus sample present
in_td_slot         SLOT_W                 in    TD bus slot (antenna)
in_td_i, in_td_q   SAMPLE_W               in    TD bus sample
in_td_time         TIME_W                 in    TD bus group time base
in_ant_en          NUM_ANT                in    enabled antennas
seq_lock           1                      in    receiver is tracking
reg_act_cfg        CFG_W                  in    active configuration (N in search)
reg_sbc_thresh     16                     in    squared threshold T² (Q0.16)
reg_sbc_mode       1                      in    1 relative threshold test, 0 absolute
acq_ref_valid      1                      in    plateau reference strobe
acq_ref_num        16                     in    reference numerator mantissa
acq_ref_num_exp    8                      in    its exponent, signed
acq_ref_den        16                     in    reference denominator mantissa
acq_ref_den_exp    8                      in    its exponent, signed
acq_ref_shift      4·NUM_ANT              in    antenna shift vector, 4 bits per antenna
reg_sbc_avg        5                      in    moving-average length M
win_rgn_valid      1                      in    region descriptor strobe
win_rgn_start      TIME_W                 in    first group of the region
win_rgn_end        TIME_W                 in    one past the last group of the region
win_rgn_sched      TIME_W                 in    scheduled prefix start
win_rgn_first      1                      in    first region after lock
win_rgn_desc       DESC_W                 in    symbol descriptor
sbc_tap_*          see section 2          out   delay-line taps
sbc_est_valid      1                      out   estimate strobe (one cycle)
sbc_est_seq        SEQ_W                  out   descriptor sequence number
sbc_est_tag        TAG_W                  out   descriptor configuration tag
sbc_est_max        OFFSET_W               out   position of the maximum
sbc_est_isi        OFFSET_W               out   end of the ISI region
sbc_est_end        OFFSET_W               out   prefix end
sbc_est_noisi      1                      out   no position above the threshold, or reference below the floor
sbc_est_cfo_ok     1                      out   sbc_est_cfo_inc is valid
sbc_est_cfo_inc    NCO_W                  out   fractional CFO as an NCO increment
sbc_est_start      TIME_W                 out   first group of the region
=================  =====================  ====  ===========================================

Offsets are two's complement samples relative to ``win_rgn_sched``. The
estimate outputs hold their values between strobes.

Delay Line
----------

The delay line is a one-port RAM of 2^LOG2_NMAX words. Word t mod
2^LOG2_NMAX holds the sample group with time base t, all antennas
side by side (NUM_ANT·32 bits). Each four-cycle frame that carries a group
performs, in this order, a read at lag N_tap/2, a read at lag N_tap, only
while N_proc differs from N_tap a read at lag N_proc, and the write of the
group. Both reads at a full lag come before the write, because at
N = 2^LOG2_NMAX they address the word that the write replaces.
The frame of a group is identified by ``in_td_valid`` in slot 0.

N_tap is the lag of the taps. In search (``seq_lock`` low) it follows the N
field of ``reg_act_cfg``. While tracking it changes only at region starts. The
group whose time base t satisfies t - start >= 0 for the oldest region not yet
started (difference taken modulo 2^32 as a signed number) and every later
group use that region's N. N changes only at a frame, so the lag switches at
the region start of the frame's first issued symbol, which is a data symbol
when window control skipped the preamble. That start can lie before the
correlation of the previous region ends, and the previous region then takes
its pairs from the read at lag N_proc. N_proc is the N of the oldest
region still waiting for or under correlation (section 3), and N_tap when no
region is queued.

The taps repeat the TD bus eight cycles later. The table defines them.

===================  ====================================================
Tap                  Value in cycle k
===================  ====================================================
sbc_tap_valid        in_td_valid of cycle k-8
sbc_tap_slot         in_td_slot of cycle k-8
sbc_tap_time         in_td_time of cycle k-8
sbc_tap_cur_i/q      in_td_i/q of cycle k-8, r(t) of that slot
sbc_tap_half_i/q     same slot of group t - N_tap/2
sbc_tap_full_i/q     same slot of group t - N_tap
===================  ====================================================

Half and full are only defined in cycles with ``sbc_tap_valid`` high. A tap
whose group lies before the first group written since reset reads as zero,
so the RAM contents at power-up never reach the taps. The delay line counts
the groups written since reset, up to 2^LOG2_NMAX, and compares the count with
the lag of each read (N_tap/2, N_tap and N_proc). A group that is not
released leaves no word, so the time base, not the frame count, addresses the
RAM.

Regions
-------

A region descriptor strobe enters a queue of four regions two cycles later,
so it must come at least two cycles before the frame of its start group. A
region is outstanding from its strobe until its correlation ends or it is
dropped. A strobe that finds four regions outstanding is ignored, and so is a
region whose length e - s needs more than LOG2_NMAX bits or holds fewer than
two half-subblocks (section 4). The region's positions
refer to the earlier sample of each correlated pair, so the correlation of a
region with start s, end e and lag N runs while the groups s + N to e + N - 1
pass the taps. The correlation of the oldest queued region starts with the
group whose time base equals s + N. If that group has already passed when the
region becomes oldest, the region is dropped without an estimate.

The unit samples ``reg_sbc_thresh``, ``reg_sbc_mode`` and ``reg_sbc_avg`` in
the cycle of the region's strobe (``win_rgn_valid`` high) and keeps the three
values with the queued region, so a rewrite between the strobe and the start of the
correlation about N groups later does not reach that region. A rewrite takes
effect from the next strobe. Window control takes M in the same cycle, so
both units use the same M for every region. M is the sampled value limited to
1 to 16 (0 counts as 1, values above 16 count as 16). A strobe that is ignored
(queue full or region not valid) samples nothing.

A fall of ``seq_lock`` empties the queue, abandons a region under
correlation without an estimate and empties the history. Regions already
strobed for later symbols are dropped with it.

Correlation
-----------

For each group t of the region and each enabled antenna a (``in_ant_en``),
with x = r_a(t) and y = r_a(t + N), the unit forms

* c = x·conj(y), as cr = xi·yi + xq·yq and ci = xq·yi - xi·yq
* e1 = xi² + xq² and e2 = yi² + yq²

and sums them over the enabled antennas and over half-subblocks of B/2
groups. Each of c, e1 and e2 of antenna a enters as (v + 2^(u-1)) >> u
(arithmetic, v itself for u = 0), with u(a) the antenna's shift in the
region's vector, and an antenna with u = 15 adds nothing, as a disabled one.
The vector is taken with the plateau reference (Threshold Test), so equal
antennas, whose vector is zero, give the plain sums. Half-subblock h covers the groups s + h·B/2 to s + (h+1)·B/2 - 1. With
H = floor((e - s)/(B/2)) complete half-subblocks, the region has J = H - 1
positions. Position j is the subblock made of half-subblocks j and j+1, which
is the first correlator bank for even j and the second bank, offset by B/2,
for odd j. Its offset is o(j) = (s - sched) + j·B/2, and its triple
(C, P1, P2) is the exact integer sum of c, e1 and e2 over its B groups. All
four values (Cr, Ci, P1, P2) fit in 40 bits signed. Groups after the last
complete half-subblock are ignored.

Normalization
~~~~~~~~~~~~~

A set of two's complement values v is normalized to W-bit mantissas with one
shared exponent as follows. Let k be the highest bit index at which any value
differs from its own sign bit, or -1 when every value is 0 or -1. The exponent
is E = max(0, k - (W - 2)) and each mantissa is floor(v / 2^E), so the
mantissas fit in W bits signed and the largest magnitude uses all of them.

Every triple is normalized to 16-bit mantissas (exponent 0 to 24). The value
that enters the history, the moving average and the CFO sum is the
normalized value m·2^E, an exact integer.

Moving Average and History
~~~~~~~~~~~~~~~~~~~~~~~~~~

The history RAM holds the normalized triples (four mantissas and the
exponent, 69 bits) of up to 16 symbols per position, and a sum RAM holds, per
position, the running sums S of the last M symbols (four 44-bit signed
values). The history is a ring of 16·J_MAX words with
J_MAX = 2^LOG2_NMAX/16 + 7, the largest J of a normal region (L = N/4, B = 8).

A region uses the history when it is not a first region and J <= J_MAX. Such a
region continues the history of the previous region if the history is not
empty and the region key is unchanged. The key is N, L, B, M, s - sched and
e - s. Otherwise the history is emptied first. Let c be the number of
symbols stored since the history was last emptied (counted up to 16). For each
position j the unit forms

* S(j) = (c >= 1 ? S_old(j) : 0) + new(j) - (c >= M ? old(j) : 0),

where S_old is the stored running sum and old(j) the entry stored M symbols
earlier. It stores new(j) and S(j). At the region's last position c grows by
one. Emptying the history only resets c, so no RAM is swept.

A first region (``win_rgn_first``), or a region longer than J_MAX positions,
is evaluated from its own triples (S = new), writes nothing and empties the
history. Every change of N, L, B or M, a loss of lock and a reset therefore
empty the history, because positions no longer line up across symbols.

Evaluation
~~~~~~~~~~

Positions are evaluated as they stream. S is normalized to 16-bit mantissas
(Cr, Ci, P1, P2), and

* num = Cr² + Ci², an unsigned value below 2^31
* den = P1·P2, an unsigned value below 2^30

Position j is above the threshold when it passes the threshold test of the
region's mode (next section) at the level T2, the sampled ``reg_sbc_thresh``.

Threshold Test
~~~~~~~~~~~~~~

The squared coefficient of an ISI-free subblock is about (SNR/(1 + SNR))²,
so an absolute threshold admits more residual ISI at high SNR than at low SNR,
and below about 6 dB no ISI-free subblock reaches the default level. The
relative test therefore compares each position with the coefficient that an
ISI-free subblock reaches at the current SNR, measured on the preamble. It
keeps the division-free form and streams, because the reference is known
before the region's first position, the first region after lock included.

*Absolute test* (mode 0). A value (num, den) passes at level T when den > 0
and num·2^16 >= T·den. At T = T2 this is the test \|C\|² >= T²·P1·P2 with the
shared exponent cancelled.

*Reference.* The reference is the squared coefficient of the preamble's
half-symbol correlation, measured by acquisition on the plateau (section
"Plateau reference" of the acquisition specification). The two halves of the
preamble see the same channel, so that coefficient depends on the SNR alone
and not on the delay spread, and it is averaged over N/2 groups. The unit
takes the pair (Nr, Dr) = (acq_ref_num·2^acq_ref_num_exp,
acq_ref_den·2^acq_ref_den_exp) at every ``acq_ref_valid``, that is at the
preamble found in search, which precedes lock, and at every confirmed
preamble check while tracking. It holds the pair until the next one. Reset and a fall of
``seq_lock`` empty it, except that a strobe in the cycle of the fall is
taken. A reference taken while a region
is being evaluated applies from the next region on. The antenna shift vector
``acq_ref_shift`` is taken, held and emptied (to zero) with the pair, and a
region correlates with the vector in force in the tap-bus cycle of slot 0 of
group s + N. A new vector does not change the history key, because weights
move no position.

*Relative test* (mode 1). With a reference, a value (num, den) passes at level
T when den > 0 and

    num'·2^16·Dr >= T·Nr·den'

where num' and den' are num and den reduced to 16-bit mantissas with their
exponents as for the maximum comparison below (m·2^x). This is the test
\|C\|² >= T²·ρ²_ref·P1·P2, with ρ²_ref = Nr/Dr. The comparison is exact for
every exponent difference. In hardware it is a cross-multiplication of
mantissas (16 by 16 bits on the left, 16 by 32 on the right, with T·Nr
formed once per reference) with a shift by the exponent difference. Because
T is not a normalized mantissa, the window of exponent differences that needs
the products is wider than that of the maximum comparison, and only the
outcomes outside it may be decided from the exponents alone. Without a
reference the region takes the absolute test at the same T2.

*Reference floor.* In mode 1, a region whose reference satisfies
4·Nr < Dr (ρ²_ref below 1/4, an SNR below about 0 dB) is treated as having
no position above the threshold. Its estimate carries ``sbc_est_noisi``, and
window control falls back to the timing maximum as for any estimate without
an ISI-free position. The estimate of the ISI end is not defined at such an
SNR.

Because the reference does not see the ISI of the data symbols, a channel
whose ISI covers the whole prefix lowers every position below the relative
level and still gives ``sbc_est_noisi``, as in mode 0. A loss of signal while
tracking leaves the reference of the last preamble in force, so the noise
regions that follow give ``sbc_est_noisi`` too.

The guard level of the confirmation (below) is the same test at the level
2·T2 - 2^16, and every value at or above it passes when that level is zero or
negative. Threshold, guard and the tests of the guarded sums use the mode and
reference of the region.

A position j with 1 <= j <= J - 2 that is above the threshold is confirmed
when its guarded sum G(j) = S'(j-1) + S(j) + S'(j+1) also passes the test.
A neighbour enters as S'(i) = S(i) when it is at or above the guard level,
the threshold test at level 2·T2 - 2^16 (in mode 0 a coefficient of at least
2T² - 1), and as S'(i) = S(j) otherwise. G(j) is formed component by
component as exact 46-bit signed values and normalized like S. k is the first
confirmed position, or J when there is none. G(j) is complete when position
j + 1 arrives, so the evaluator keeps the running sums and the two test
results of the two positions before the current one.

For the maximum, num and den are each reduced to a 16-bit mantissa with a
leading one and a signed exponent: for a nonzero value u of b significant
bits, m = floor(u·2^(16-b)) and x = b - 16 (the shift is left for b < 16). A
position whose num or den is zero has a zero metric. Position a is greater
than position b when, with p1 = m_num(a)·m_den(b), p2 = m_num(b)·m_den(a) and
d = (x_num(a) + x_den(b)) - (x_num(b) + x_den(a)), one of these holds: d >= 2,
d = 1 and 2·p1 > p2, d = 0 and p1 > p2, or d = -1 and p1 > 2·p2. The
maximum starts as position 0 and is replaced by every later position with a
nonzero metric that is greater, or whose predecessor in that role had a zero
metric.

Estimate
~~~~~~~~

The table defines the estimate fields. i_first and i_last are the first and
last positions above the threshold. i_end is i_last in mode 0 and in mode 1
without a confirmed position. In mode 1 with a confirmed position k, it is
the last position above the threshold whose offset is at most L - B/2 after
o(k).

================  ===========================================================
Field             Value
================  ===========================================================
sbc_est_seq/tag   seq and tag fields of the region's descriptor
sbc_est_start     ``win_rgn_start`` of the region
sbc_est_max       o(maximum)
sbc_est_isi       mode 0: o(min(k, i_last)), mode 1: the crossing below, L when no
                  position is above the threshold
sbc_est_end       o(i_end) + B, or L when no position is above the threshold
sbc_est_noisi     no position above the threshold, or in mode 1 a reference
                  below the floor
sbc_est_cfo_ok    a position is above the threshold, the CFO sum is nonzero and
                  the energy floor is met
sbc_est_cfo_inc   -a·2^(8 - ncode) when sbc_est_cfo_ok, else 0
================  ===========================================================

In mode 1 the ISI end is interpolated between the first confirmed position
and the one before it and placed at the centre of the subblock. When
k < i_end, the blends

    B_q = (4 - q)·S(k-1) + q·S(k),  q = 1, 2, 3

are formed component by component as exact 46-bit signed values, normalized
like S and tested with the threshold test of the region at T2. With q* the
smallest q whose blend passes, or 4 when none does, sbc_est_isi =
o(k) + q*·B/8, which lies in (o(k), o(k+1)]. When there is no confirmed
position, or k = i_end, sbc_est_isi = o(i_end). S(k-1) and S(k) are the
sums that the evaluator holds when G(k) completes.

The result of k leaves the guarded test and blends 16 cycles after position
k + 1 is evaluated. Positions are at least 16 cycles apart, so the result
arrives at the latest in the cycle of position k + 2, and the evaluator takes
it in that cycle. Position k + 1 always lies within L - B/2 of k, because
L >= B in every legal configuration, so i_end is formed as the positions
stream.

sbc_est_isi is never above sbc_est_end - B, except when both are L. Window control forms the delay
spread reported to the MAC from these fields (``doc/spec/win.rst``) as

* d = min(L, max(0, sbc_est_isi - min(e, 0))), with e = sbc_est_end - L,

so d lies in [0, L] and is never below the ISI end measured from the
schedule. A prefix end found early (e < 0) means that the schedule is late by
-e, which is added back. A prefix end found late is not subtracted, because a
subblock that straddles the prefix end can still pass the threshold. A region
without any position above the threshold gives d = L.

The CFO sum X is the sum of the current symbol's normalized C over the
positions i_first to i_last inclusive, held in 50 bits signed. X is
normalized to 18-bit mantissas (exponent 0 to 32) and passed to the
vectoring CORDIC, whose angle a (units of pi/2^15) equals -2·pi times the
offset in subcarrier spacings, because C correlates r(t) with r(t + N). The
increment therefore measures the offset in NCO units, where one subcarrier
spacing is 2^32/N, and is positive when the received signal turns
counter-clockwise. ncode is the region's N code (log2(N) - 8).

The energy floor compares the current symbol with the average. E_cur is the
sum of the current symbol's normalized P2 over the positions i_first to
i_last (48 bits unsigned) and E_avg is the sum of the P2 component of S over
the same positions (52 bits unsigned). The floor is met when
4·M·E_cur > E_avg, with M the region's limited average length. A symbol
whose ISI-free subblocks carry less than a quarter of the mean energy of the
average therefore gives no CFO estimate, which is the case at a loss of
signal while older symbols still hold the average above the threshold. P2 is
used because the later sample of each pair is the first to go silent. While
the history holds fewer than M symbols the floor is lower, and a first region
meets it whenever E_cur is nonzero.

The estimate strobe comes 45 cycles after the tap-bus cycle that carries slot
NUM_ANT - 1 of the last group of the region's last complete half-subblock
(measured in simulation of the worked case on both builds). Consecutive regions are at least N - 4B >= 128
groups apart on the tap bus, so the estimate always leaves before the next
correlation starts.

Reset
-----

``rst_n`` resets every control register, empties the queue (strobed regions
included) and the history and clears the estimate outputs. RAM contents are not reset and are never
read before being written since the last history reset. A region in
correlation when reset is asserted gives no estimate. Regions strobed in the
first cycle after reset are accepted.

Test Channel and Targets
------------------------

The correlator testbench uses the exponential power-delay profile of the
reference paper, section II: 15 complex Gaussian paths at delays
round(k·127/14) for k = 0 to 14 (0 to 127 samples), with variances
proportional to exp(-d/12), one realization per seed, scaled to unit power
and static over the run.

The reference delay spread D_ref of a test channel is the smallest delay d
such that the paths at delays d and above carry less than -13 dB (5 %) of the
channel's total power. The estimator cannot see weaker paths. The level was
chosen before any measurement, from the absolute threshold T² = 0.90 of mode
0: at 15 dB the coefficient of an ISI-free subblock is 0.969, and that
threshold lies three standard deviations of a 64-sample average below it, so
the crossing is reached where a subblock still holds roughly 5 % of residual
power at its first sample. The testbenches also print the estimate against
the largest path delay d_max.

The target run uses N = 1,024, L = 256, B = 16, one antenna, 15 dB SNR,
256 symbols, M = 4 and the default programming of ``SBC_MODE`` and
``SBC_THRESH`` (mode 1, T² = 61,604). A preamble before every 17 symbols
passes through the same channel with noise of its own, and its plateau
reference, formed with the arithmetic of acquisition, is strobed before the
first region and after every seventeenth. Two figures are counted:

* the FFT window lies in the ISI-free region for at least 99 % of symbols.
  The region is defined from the largest path delay: the window start w,
  taken from the window pushed by window control relative to the true prefix
  start, must satisfy d_max <= w <= L, so no sample of the window holds energy
  of the previous symbol and none lies past the symbol. This is measured on
  the combined testbench of the correlator with window control, sequencer and
  registers (``dv/unit/sbcwin``),
* the delay-spread estimate lies in [D_ref, D_ref + B] for at least 95 % of
  symbols, counted from the fourth symbol of the history on. The correlator
  testbench counts it from ``sbc_est_*`` with an exact schedule, and the
  combined testbench counts it from ``win_rpt_spread``.

The reference paper's worked case (N = 1,024, L = 256, B = 16, paths at 0, 64
and 128 samples) must give an ISI end of 128, eight subblocks.

ISI End Rule
~~~~~~~~~~~~

Both modes take the ISI end from the first confirmed position, because the
averaged coefficient crosses the threshold slowly on an exponential profile
and its noise lets single positions pass two or three positions early. The
guarded sum averages the test over 2B groups centred on the position, so a
position that passes on noise alone is not taken. A neighbour below the
guard level lies further below the threshold than a noiseless ISI-free
subblock lies above it. Such a neighbour sits across an abrupt ISI end, as in
the worked case, and is left out so that it cannot move the end by one
position.

An ISI-free run starts at or after the prefix start and its last passing
subblock overlaps the prefix end by at most B/2, so a run spans at most
L - B/2 from its first position. In mode 1 at a low SNR the level comes close
to the coefficient that a subblock of data alone reaches by chance, mostly in
a first region, which is evaluated from a single symbol over a widened range.
Such a position past the run would move the prefix end and with it the lock
step, so mode 1 ends the run at i_end. At N 256, L 8, B 8, two antennas and
5 dB on a flat channel, a first region found a data position above the
threshold 20 samples after the ISI-free one, and the lock step of 28 samples
instead of 8 left 20 windows past the symbol body (``make test-top``,
acquisition from search).

In mode 1 the crossing is interpolated and moved to the subblock centre. The
averaged coefficient of a subblock reflects the residual ISI near its centre
rather than at its first sample. The level matched to 5 % residual power at
the first sample of an exponential decay (0.943) lies on the flat tail of the
profile, where the noise moves the crossing by several positions, while the
centre reading takes the crossing at a level where the profile is steeper.
The blends remove the B/2 grid step without a divide.

The rule and the default level were chosen on 100 channel realizations other
than the one of the target run (seeds 1,000 to 1,099, conditions of the
target run, 253 estimates each, ``make study-sbc``). The selection took the
highest mean in range at 15 dB and, among the rules within one point of it,
the fewest estimates below D_ref at 30 dB. The same realizations were then
run at 5 dB and 30 dB. The table gives every rule of mode 1 at its best level
at 15 dB, and the level matched to 5 % at the first sample (0.943, 61,818)
and at the centre (0.891, 58,394) of the subblock. Blends are the
interpolation alone, and banks averages the offsets of the first confirmed
position of each bank.

==================  ======  ========  ========  =======  =====  =====  ========  =====  =====
Rule                T²      15 dB     15 dB     >= 95 %  Below  Above  30 dB     Below  5 dB
                            mean      median                           in range  30 dB  below
==================  ======  ========  ========  =======  =====  =====  ========  =====  =====
mode 0, o(k)        58,982  76.5 %    80.2 %    9        5.8    17.6   34.3 %    65.7   \-
o(k)                62,259  72.7 %    78.9 %    3        18.7   8.6    85.2 %    11.3   35.2
o(k), matched       61,818  70.3 %    73.7 %    5        24.6   5.1    81.5 %    16.7   37.7
o(i_first)          62,915  74.2 %    77.1 %    6        12.6   13.2   85.1 %    5.9    33.0
blends              63,570  67.7 %    71.9 %    1        13.7   18.7   82.0 %    6.7    33.8
banks               61,818  76.5 %    82.4 %    18       14.5   9.1    84.4 %    9.8    24.4
centre, o(k) + B/2  60,293  86.3 %    87.7 %    24       6.2    7.5    94.3 %    2.4    22.7
centre, matched     58,394  79.7 %    87.4 %    35       19.2   1.1    84.1 %    15.5   30.2
centre and blends   61,604  85.7 %    88.9 %    25       6.3    8.0    94.1 %    2.2    23.4
==================  ======  ========  ========  =======  =====  =====  ========  =====  =====

Below and above count the estimates outside [D_ref, D_ref + B] over all
realizations, in percent. The rule in force is the last row. The study takes
the prefix end from i_last, so the run end i_end, which was added later, is
not part of these figures. At 5 dB every
region of mode 1 finds ISI-free positions (no NOISI), while mode 0 finds
none. At 30 dB 2.2 % of its estimates lie below D_ref, by 8 samples at most,
where the profile holds a weak path just above the 5 % level. The two-path
channel with equal paths at 0 and 87 samples gives 94 to 96 against D_ref =
88 at 15 dB and 96 at 30 dB, and the worked case gives 132 to 136 at both
SNRs, eight subblocks and never below 128 (``make study-sbc``). The target
run and the further realizations are reported by the testbench
(``make test-sbc``).
