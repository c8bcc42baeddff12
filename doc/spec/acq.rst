Acquisition
===========

``vz_acq`` searches for the preamble by its half-symbol periodicity. It keeps
exact running sums of the lag-N/2 autocorrelation over the delay-line taps,
detects the plateau of the normalized metric, rejects runs that carry the
residual of a DC change, times the preamble from the middle of the
above-threshold interval and measures the coarse CFO with the shared CORDIC.
While tracking it checks every scheduled preamble. Beside these sums over
all antennas it measures each antenna on its own, and from these measures
forms the antenna shift vector that weights the correlator, and the
position, coarse CFO and reference of a preamble when the antennas differ
in S/N (section Antenna Measures).

Ports
-----

The table lists the ports other than ``clk`` and ``rst_n``.

==================  ==========  ====  ==============================================
Port                Width       Dir   Meaning
==================  ==========  ====  ==============================================
sbc_tap_*           see taps    in    delay-line taps: cur r(n), half r(n-N/2),
                                      full r(n-N) of each slot
seq_search          1           in    receiver is searching
seq_search_start    1           in    receiver enters search
reg_act_cfg         CFG_W       in    active configuration (N and L used)
reg_acq_thresh      16          in    threshold Ta, Q0.16
reg_acq_plateau     12          in    plateau length in groups, 0 counts as 1
reg_dc_shift        4           in    DC removal shift k, 0 turns the DC run test off
in_dc_hold          1           in    DC estimate still settling, no preamble
win_rgn_valid       1           in    region descriptor strobe
win_rgn_sched       32          in    scheduled prefix start
win_rgn_desc        DESC_W      in    descriptor (symbol index, N, L, B used)
acq_found           1           out   preamble found, search only
acq_pre_time        32          out   estimated first prefix sample t0
acq_cfo_inc         32          out   residual CFO as an NCO increment
acq_chk_valid       1           out   preamble check result
acq_chk_ok          1           out   1 confirmed, 0 missed
acq_ref_valid       1           out   plateau reference strobe
acq_ref_num         16          out   reference numerator mantissa
acq_ref_num_exp     8           out   its exponent, signed
acq_ref_den         16          out   reference denominator mantissa
acq_ref_den_exp     8           out   its exponent, signed
acq_ref_shift       4·NUM_ANT   out   antenna shift vector, 4 bits per antenna
==================  ==========  ====  ==============================================

``acq_pre_time`` and ``acq_cfo_inc`` hold their values until the next
``acq_found``. ``acq_chk_ok`` is valid with ``acq_chk_valid``. The reference
outputs and ``acq_ref_shift`` hold their values until the next
``acq_ref_valid``.

Structure
---------

``vz_acq`` holds the restart control and the group flags, and places the
submodules listed in the table.

==================  ==============================================================
Module              Function
==================  ==============================================================
``vz_acq_sums``     tap products and the eight exact running sums (A0 to A5)
``vz_acq_metric``   threshold test, DC terms and reference pair of each group
                    (M1 to M7)
``vz_acq_plateau``  run length, run bounds and P sum of the plateau
``vz_acq_check``    preamble check while tracking
``vz_acq_cfo``      preamble time and coarse CFO of a finished run (E1 to E3)
``vz_acq_ref``      best pair of a run and of a check window (R1, R2), P of the
                    run's reference group
``vz_acq_ant``      runs, best groups and DC maxima of each antenna
``vz_acq_wvec``     shift vector, lead antenna, weighted sums, and the values
                    and reference of a reported run or a confirmed check
``vz_acq_dcrun``    DC run test of a search run (D1 to D3)
==================  ==============================================================

Running sums
------------

For the group with time base n the sums run over the last W groups, where W
is N/2 or the number of groups since the last restart if that is smaller.
Sums run over all slots, and disabled antennas add nothing because their
samples are zero.

* P(n) = Σ cur·conj(half), 46 bits signed per component.
* E_cur(n) = Σ \|cur\|² and E_half(n) = Σ \|half\|², 46 bits.
* R(n) = max(E_cur(n), E_half(n)).
* D_cur(n) = Σ cur and D_half(n) = Σ half, 30 bits signed per component.

Each slot adds the entering terms, and once N/2 groups have been added since
the restart it subtracts the leaving terms, formed from the same slot's taps
(half·conj(full), \|half\|², \|full\|², half and full). These are exactly the terms added
N/2 groups earlier, so the sums never drift. The metric of a group is valid
once N/2 groups have been added since the restart.

R is the larger half energy so that \|P\| <= R always holds and the metric
falls off symmetrically on both sides of the plateau, including after
silence, where one half of the window carries no signal.

Restarts
--------

A restart clears the sums, and the group at which it happens is the first one
added. The table lists the causes.

===============================================  ====================================================
Cause                                            Restart point and N in force afterwards
===============================================  ====================================================
reset                                            8th group after reset, N of ``reg_act_cfg`` then
``seq_search_start``                             8 groups later, N of ``reg_act_cfg`` then
N field of ``reg_act_cfg`` changes in search     8 groups later, N of ``reg_act_cfg`` then
``in_dc_hold`` in search (reset, an event or     8 groups after the last such cycle,
a loss of lock, input stage specification)       N of ``reg_act_cfg`` then
preamble descriptor (symbol index 0) while not   first group with time - (sched - 2B + 8) >= 0,
searching, with N different from the N in force  the descriptor's N
===============================================  ====================================================

Search start, an N change in search and the DC hold in search make the
metric invalid at once. The delay of 8 groups keeps every product of the old lag out of the new sums,
because the taps switch lag at the region start (sched - 2B) while tracking
and a few cycles after the register change in search.

DC hold
-------

Acquisition declares no preamble while the input stage's DC estimate may
still be settling, that is for 2N groups after reset, the soft reset, a
change of N, a change of DC_SHIFT or a change of the antenna enable at a
search start, and for N/2 + 8 groups after a loss of lock (input stage
specification, DC Hold). The input stage counts the hold and shows it on
``in_dc_hold``. Every cycle
in which ``in_dc_hold`` and ``seq_search`` are both high acts as a restart
request, as ``seq_search_start`` does. The sums are cleared, the run in
progress is dropped without a report, no run is counted, and the restart
point is the 8th group after the last such cycle. In addition ``acq_found``
is low in every cycle that follows a cycle with ``in_dc_hold`` high, so a
result in flight when the hold starts is dropped and gives no reference.

The hold does not act while tracking. An N change at an application point
or a change of DC_SHIFT while locked leaves the preamble check and its
reference as they are. A hold still running when the lock ends takes effect
in the search that follows.

After a loss of lock the restart comes about N/2 + 16 groups after
``seq_search_start``, where it would come 8 groups after it without the
hold. The first valid metric then pairs only samples that the input stage
read at its search gear, so an offset change while locked that has not
settled at the locked gear cannot pass the threshold test through its older
half. The hold therefore still ends before the next preamble at every K
after a lock lost through missed preambles, and that preamble is found
unless a run on data symbols is reported first (see Threshold Test).

Every sum after the hold holds only products whose older sample lies at
least 2N + 8 - N/2 groups after the event, where the search gear has taken
an offset present at the event down to about e^-6. A settling offset in the
search gear cannot hold the metric above Ta = 0.25 (input stage
specification, Search Gear), so the hold serves the accuracy of the first
lock rather than the false alarm.

The hold delays the restart after reset by 2N groups, and the first preamble
that can be found starts 2N groups later than without it. A preamble whose
plateau lies within the hold or within N/2 + 8 groups after it is not found
whole, and the receiver locks on the next one, one frame later, because a
run can only start after a valid metric below the threshold (section
Threshold Test). The table
gives the added acquisition time from reset, in groups and at the largest
group rate of 96 million groups per second (one group per four cycles at
384 MHz).

======  ==============  ==============
N       Added groups    Added time
======  ==============  ==============
256     512             5.3 µs
512     1,024           10.7 µs
1,024   2,048           21.3 µs
2,048   4,096           42.7 µs
4,096   8,192           85.3 µs
======  ==============  ==============

Threshold test
--------------

The test \|P\| >= Ta·R, with Ta = ``reg_acq_thresh``/2^16, is made without a
divider on normalized mantissas, as follows.

1. s = max(0, bitlen(R) - 17), Rm = R >> s, Pm = P >> s (arithmetic, per
   component, 18 bits signed).
2. X = ceil(Ta_code·Rm / 2^16) (17 bits), rounded up so that a group of
   small R needs a nonzero P. Rounded down, X is 0 for Rm below
   2^16/Ta_code, and a single one-LSB sample in silence passed the test
   for N/2 groups and was reported as a preamble.
3. The group is above threshold when the metric is valid, R is nonzero and
   Pm_re² + Pm_im² >= X².

The receiver's own data symbols carry their pilots on even subcarriers at
every D, so they repeat at lag N/2, and at Ta 0.25 a run on data symbols can
pass for a preamble. Such a lock is dropped after LOL_COUNT missed preambles,
and its symbols are delivered.

A group with R = 0 has no energy in either half window and is below the
threshold. Without this rule a silent input (exactly zero samples, as from a
noiseless source before the first frame or in a gap) would pass the test as
0 >= 0 and form a plateau whose midpoint and angle mean nothing.

A run is a sequence of consecutive groups above the threshold. It ends at the
first group that is not. A run longer than 2N groups is not a preamble and is
never reported. Its P mantissas are summed over its first 2N + 1 groups into
32-bit sums S.

After ``seq_search_start`` and after every cycle in which ``in_dc_hold`` and
``seq_search`` are both high, a run can start only at a group that follows a
group with a valid metric below the threshold, where that group enters the
sums after the cycle. Groups that entered before it and are still on their
way through the sums and the test do not count. Above-threshold groups before
that group form no run, are never reported and give no reference. The first
valid metric after a restart can lie on the plateau or the falling flank of a
preamble that began before it, and a run started there would end at the
flank as if it were a whole plateau, with a midpoint and a CFO of the cut
part. A run that starts at a rise through Ta is the run the stream would
give without the restart, because a valid metric does not depend on the
restart point. An N change in search always starts the DC hold, so it is
covered. The restart of a preamble check while tracking does not reset the
condition.

DC run test
-----------

The input stage's search gear leaves a residual after every change of the
input DC, and two residuals of opposite sign N/2 groups apart, as a DC pulse
of about N/2 groups leaves them, hold the coefficient near 1 (input stage
specification, Search Gear). The residual is a low-frequency waveform, so the
sum of the samples of a half window holds most of its energy, and because the
same residual fills P, the ratio of that sum to the correlation depends on the
residual's shape and not on the noise or on Ta. The preamble has no DC
subcarrier, so on its plateau the sample sums hold only noise and the leakage
of a carrier offset, while the correlation is close to R.

In search, a run is no preamble when, while ``reg_dc_shift`` is not 0,

    max over the run of max(\|D_cur\|², \|D_half\|²)/(N/2)  >=  (3/16)·max over the run of \|P\|

Both maxima are taken over the groups of the run alone, from its first group
to the last one above the threshold, so nothing is carried from one run to
the next or from groups before a run. The metric forms two values for every
group without a divider, X = xm·2^ex (about \|D\|²/(N/2)) and Y = ym·2^ey
(about \|P\|²), with s and Rm from step 1 of the threshold test and
u = log2 N - 1 for the N in force.

1. t = ceil((s + u)/2), and Dm = D >> t (arithmetic, per component, 12 bits
   signed) for D_cur and D_half.
2. dq is the larger of Dm_re² + Dm_im² for D_cur and for D_half (24 bits).
   dq is 0 for a group formed while ``reg_dc_shift`` is 0.
3. For dq of k significant bits, xm = floor(dq·2^(12-k)) and
   ex = 2t - u + k - 12, so xm has its leading one at bit 11. A zero dq gives
   xm = 0 and ex = 0.
4. ym and ey are the mantissa and exponent of the numerator
   a = Pm_re² + Pm_im² of the reference pair (section Plateau Reference), with
   ey = x_a + 2s.

The run logic keeps Xmax and Ymax. The first group of a run loads both, and
every later group of the run replaces each by its own value when that is
larger. The comparison is exact: a nonzero value is larger than zero, and of
two nonzero values the one with the larger exponent is larger, or at equal
exponents the one with the larger mantissa. The run carries DC when Xmax and
Ymax are both nonzero and 256·Xmax² >= 9·Ymax. With
d = 2·ex_max + 8 - ey_max, computed exactly in 10 bits signed, this is decided
as given in the table, because both mantissas have their leading ones.

==============  =================================================
d               Run carries DC
==============  =================================================
-2 or more      yes
-5 to -3        when xm_max² >= 9·ym_max·2^(-d)
-6 or less      no
==============  =================================================

A zero Ymax leaves the run free of DC, so a run on an input whose P is exactly
zero (reachable only with ACQ_THRESH 0) is never rejected by the test. A
search start, an N change in search and every cycle of the DC hold in search
clear Xmax and Ymax. The decision of a run is settled three cycles after the
metric result of its last group, at least two cycles before the CFO stage
reads it with the end of the run.

A run that carries DC is counted and ends like any other, but gives no
``acq_found`` and no reference. Its groups stay above the threshold, so the
run's bounds are those of the threshold test alone. The preamble check while
tracking ignores the test, because after a DC change while locked the
programmed gear leaves a residual for many FFT lengths, and the scheduled
preambles must still be confirmed through it. The test is not formed while
``DC_SHIFT`` is 0, because no settling residual exists then and an offset
common to the antennas would read as DC.

A run is caused by a DC change when it overlaps no run of reportable length
of the same noise played without the change. A run of the noise alone that
exceeds the threshold by itself is a false alarm of the threshold test, which
no DC test can reject. At the top level a lock is caused by a DC change when
the same noise without the change gives no lock whose reported preamble time
lies within N/32 + 8 groups of it. A noise burst that the residual lengthens
to a reportable run counts as caused by the change.

Calibration and reach
~~~~~~~~~~~~~~~~~~~~~

The constant 3/16 was chosen on draws that no test uses and then measured on
separate draws (``make study-dc-ratio``, float model of the search gear
rounded to integer samples, threshold and run tests bit-exact on the integer
sums). The choosing draws gave the lowest run ratio
X_max/√Y_max of 0.142 over 10,542 runs of DC changes and the highest of 0.232
over 8,100 preamble runs on their own or a common channel, so the two ranges
overlap and 3/16 is the grid value nearest their geometric mean. Two runs of
the choosing draws are kept, one 18-group run of a 2 % pulse in 600 LSB rms
on one antenna at N 256 counted at 0x2400 and 0x2666.

The table gives the measuring draws of the target case, 13 pulses of 5 % of
full scale on one antenna, N/2 + j·N/32 groups wide for j = -6 to 6 and 3N
apart, in 300 LSB rms per antenna at ACQ_THRESH 0x2400, 20 draws per row.

=====================  ========  ==============  =====================
Case                   DC runs   Kept by test    Runs on noise alone
=====================  ========  ==============  =====================
N 256, 2 antennas      253       0               13
N 512, 2 antennas      260       0               0
N 256, 4 antennas      259       0               0
N 512, 4 antennas      260       0               0
=====================  ========  ==============  =====================

The table gives the runs of DC changes (pulses, single steps, finite rises,
ramps and two steps in a row, N 256 to 1,024, 1, 2 and 4 antennas, 150 to
600 LSB rms, 2 to 30 % of full scale) on the measuring draws, and those the
test keeps.

==========  ======  ==============
ACQ_THRESH  Runs    Kept by test
==========  ======  ==============
0x22A6      2,235   0
0x2400      1,961   0
0x2666      1,917   0
0x3333      1,842   0
0x4000      1,687   0
0x8000      824     0
==========  ======  ==============

Weak pulses near the noise level are still kept on other draws (``make
study-dc-ratio-cases``). The table gives the runs caused by DC and those kept
by the test for pulses of 2 % of full scale in 600 LSB rms per antenna
(10 draws of 13 pulses N/2 ± 3N/16 wide, or 6 draws of 10 pulses of the width
given), with the kept run's ratio. No constant separates these ratios from
those of preambles.

==================================  ==========  =========  ========  =====
Case                                ACQ_THRESH  DC runs    Kept      Ratio
==================================  ==========  =========  ========  =====
N 256, 2 antennas                   0x22A6      15         1         0.131
N 256, 2 antennas                   0x2400      12         1         0.122
N 512, 1 antenna                    0x22A6      92         1         0.118
N 256, 1 antenna, 1 % in 300 rms    0x2400      56         1         0.164
N 256, 1 antenna, width N/4         0x22A6      7          1         0.170
N 256, 1 antenna, width N/4         0x2400      6          1         0.170
N 256, 1 antenna, width N/8         0x2400      2          1         0.090
==================================  ==========  =========  ========  =====

Pulses of 5 % in 300 LSB rms and of 30 % in 150 LSB rms, of widths N/8 to
3N/2 at N 256 and 1,024 on one and two antennas, gave no kept run at any
ACQ_THRESH from 0x22A6 up. Noise bursts lengthened by a residual are also
kept. At N 256 on one antenna with 5 % pulses in 300 LSB rms and ACQ_THRESH
0x22A6, 3 runs of 16 to 18 groups in 10 draws lay 176 to 236 samples after a
pulse fall, where the noise alone had 10 to 15 groups above the threshold and
no reportable run (ratios 0.038 to 0.099). None was seen at 0x2400, or with
two or four antennas.

The threshold test itself has a false-alarm rate on noise at N 256 with one
or two antennas. The table gives the runs of reportable length on noise alone
of 300 LSB rms per antenna, in 20 draws of 45N groups (``make
study-dc-ratio-cases``). There were none with four antennas and none at
N 512 with two.

==============  ======  ======  ======  ======
Antennas        0x22A6  0x2400  0x2666  0x3333
==============  ======  ======  ======  ======
1 (N 256)       277     259     137     11
2 (N 256)       24      19      10      0
==============  ======  ======  ======  ======

Preambles
~~~~~~~~~

The sums D add over the antennas, so a preamble whose antennas see the same
channel, or a transmitter carrier that reaches every antenna, raises D. The
table gives the preambles rejected by the test on the measuring draws of
``make study-dc-ratio``. Every stream carries a settled offset of 4 % of full
scale on each antenna, and the preambles have L 8 to N/4, 5 to 30 dB and a CFO
of -0.9 to 0.9 subcarrier, at N 256 to 1,024 on their own channels and N 256
and 512 on a common one. The carrier lies 20 to 6 dB below the signal power
for the whole burst (N 256 and 1,024, 1, 2 and 4 antennas). The DC step of
0.5 to 16 signal rms on antenna 0 comes 0.5N after to 2N before the
preamble's first prefix sample t0 (N 256 and 1,024, L N/8, 1 and 2
antennas).

================================  ==========  ======  ======  ======
Case                              Preambles   0x22A6  0x4000  0x8000
================================  ==========  ======  ======  ======
Own channel per antenna           810         0       0       0
Common channel                    540         0       0       0
Transmitter carrier               960         19      19      17
DC step before the preamble       144         46      35      17
================================  ==========  ======  ======  ======

With the carrier at -6 dB and ACQ_THRESH 0x22A6 the metric also stays above
the threshold for longer than 2N groups, and 9 of the 960 preambles gave no
run. A DC step before the preamble left 8 (0x4000) and 22 (0x8000) of the
144 without a run. On coherent antennas (one channel on 2, 3 and 4 antennas,
N 256 and 512, 90 preambles per cell, ACQ_THRESH 0x4000) no preamble was
rejected. The receiver locks on the next preamble after a rejected one.

After a DC step in lock of 4, 8, 16 and 32 signal rms (K 1, N 256 and 1,024,
ACQ_THRESH 0x4000, 64 relocks each) the test rejected the first preamble after
the restart in 6, 16, 25 and 24 relocks. After N changes in search from
1,024 to 256, 256 to 1,024 and 512 to 256 (24 preambles each) it rejected
none.

Preamble position and coarse CFO
--------------------------------

In search (``seq_search`` high when the run ends), a run of at least
``reg_acq_plateau`` and at most 2N groups that does not carry DC by the DC
run test is reported. With its first group
at time t_s and its last at t_e, the midpoint is m = t_s + floor((t_e -
t_s)/2). With P summed over the last N/2 groups, the plateau of a preamble
whose first prefix sample is t0 spans n from t0 + N - 1 to t0 + N - 1 + L, so
the reported position is as follows (L from ``reg_act_cfg``, modulo 2^32).

    acq_pre_time = m - (N - 1) - L/2

This section gives the position, coarse CFO and reference of the sums over
all antennas, which a zero shift vector reports. A nonzero vector replaces
them as Antenna Measures states.

The coarse CFO comes from one of two sources, chosen by the coefficient a/b
of the run's reference group, the group of the largest coefficient defined in
Plateau Reference. When a/b >= 3/4 it is the angle of that group's P
mantissas (Pm_re and Pm_im of step 1 of the threshold test), and otherwise it
is the angle of S. The comparison is exact on the pair's mantissas and
exponents. With d = x_a - x_b, a/b >= 3/4 holds when d >= 1, when d = 0 and
4·m_a >= 3·m_b, and when d = -1 and 2·m_a >= 3·m_b. It never holds for
d <= -2 or a zero numerator.

The coefficient is largest where both half windows lie inside the preamble,
because on the flanks of the plateau one half window holds data or silence,
and over the first D groups of the plateau the echo of the preceding symbol
through a channel of delay spread D still enters the first half. On a
noiseless channel, and at high SNR, the reference group therefore lies on the
plateau as the metric measures it, shortened at its start by the channel, and
its P carries the angle of the CFO alone. Groups whose pairs reduce to the
same mantissas tie, and the earliest wins, so with a delay spread close to L
the reference group can still hold a trace of the echo (3·10^-4 subcarrier
seen at N 256 with paths up to L - 1). The run sum S takes the flanks,
where cross terms of data and preamble bias its angle by 0.001 to 0.005
subcarrier at N 4,096 on noiseless channels. Below an SNR of about 9 dB,
where a/b falls under 3/4, the noise of one group is larger than that bias,
and S, which averages about L + 0.7·N/2 groups of products at 5 dB, has
about 0.6 times the error variance of one group. At 5 dB the reference group
also lies off the plateau in about one run in ten.

The level 3/4 was chosen on streams that no test uses (``make study-acq``,
seeds from 70,000): N 256, 1,024 and 4,096, L 8 and N/4, one and two
streams, one path and the 15-path channel with delays below L (L >= 32),
5 to 30 dB and noiseless, 1,080 runs per SNR. The table gives the largest
error in subcarriers of each source and of the rule.

=========  ============  ==========  =========
SNR        run sum S     group P     rule
=========  ============  ==========  =========
5 dB       0.0434        0.0528      0.0434
10 dB      0.0283        0.0262      0.0277
12 dB      0.0346        0.0209      0.0209
15 dB      0.0211        0.0168      0.0168
20 dB      0.0220        0.0091      0.0091
30 dB      0.0263        0.0042      0.0042
noiseless  0.0135        0.0000      0.0000
=========  ============  ==========  =========

The mantissas are shifted right (arithmetically) by
max(0, bitlen(\|Pm_re\| OR \|Pm_im\|) - 16) and vectored by the CORDIC
(IN_W 18, ANGLE_W 16, 16 stages). The angle a codes pi·eps for a CFO of eps
subcarriers, so the increment is as follows, with a sign-extended to 32 bits.

    acq_cfo_inc = a << (17 - log2 N)

A sum over the plateau alone is not formed. The midpoint is known only when
the run ends, up to N groups after the plateau, so a sum centred there would
need the P of every group of the run in storage.

The range is ±1 subcarrier. ``acq_found`` pulses 57 cycles after the tap
cycle of the last slot of the group that ends the run, or in the lead mode
of Antenna Measures 48 cycles after the tap cycle of the lead's slot of the
group that ends the lead's own run, when that is later. Only one result is
in flight at a time, so a run that ends while a result is formed is
dropped, which needs a run shorter than six groups outside the lead mode.

Preamble check
--------------

While not searching, a region descriptor with symbol index 0 arms a check
two cycles later with its sched, N and L. The preamble is confirmed when some
group with time in [sched + N - 1 - N/16, sched + N - 1 + L + N/16] is above
threshold and ends a run of at least ``reg_acq_plateau`` groups so far. The
result is given at the first group past the window, 14 cycles after the tap
cycle of its last slot. A new descriptor replaces a pending check, and search
cancels it. Note that ``reg_acq_plateau`` must stay below L + N/16 for a
preamble to be confirmable.

Plateau reference
-----------------

The correlator tests its positions against the squared coefficient of the
preamble's half-symbol correlation (correlator specification, Threshold
Test). That coefficient depends on the SNR and not on the delay spread,
because both halves of the preamble pass through the same channel. For every
group whose metric is valid and whose R is nonzero, the unit forms
a = Pm_re² + Pm_im² and b = Rm² from the mantissas of step 1 of the
threshold test. Each of a and b, when nonzero, is reduced to a 16-bit
mantissa with a leading one and a signed exponent, m = floor(u·2^(16-k)) and
x = k - 16 for a value u of k significant bits. A zero a gives m = 0 and
x = 0. Because a is below 2^36 and b below 2^34, the exponent of a lies
between -15 and 21 and that of b between -15 and 18. Every group of a window
is above the threshold and so has a nonzero R, so b is never zero there.

The reference of a window is the pair of the group with the largest ratio
a/b in the window, compared exactly by cross-multiplication, the earliest
group winning a tie. The window is the run that is reported by
``acq_found`` in search, and in a preamble check the groups of the check
window that are above the threshold. ``acq_ref_valid`` pulses with
``acq_found``, and 21 cycles after every ``acq_chk_valid`` whose
``acq_chk_ok`` is 1 unless ``seq_search`` rises in between, and carries the
reference of that window, or the reference that Antenna Measures gives for
a nonzero vector, with the vector on ``acq_ref_shift``. A missed check gives
no reference. After reset the reference outputs and the vector are zero.

The groups of a window are taken in time order. The first one sets the
pair, and a later group c replaces the pair r when the numerator of c is
nonzero and either the numerator of r is zero or one of these holds, with
p1 = m_a(c)·m_b(r), p2 = m_a(r)·m_b(c) and
d = (x_a(c) + x_b(r)) - (x_a(r) + x_b(c)): d >= 2, d = 1 and 2·p1 > p2,
d = 0 and p1 > p2, or d = -1 and p1 > 2·p2. Because every nonzero mantissa
has its leading one, this is the exact comparison of the two ratios.

The search window holds every group of the run, from its first group, which
follows a group with a valid metric below the threshold, to the last one
before the group that ends the run. A run whose result is dropped while the
CORDIC is busy, or that carries DC, has no ``acq_found`` and gives no
reference. The check window holds the groups that a pending
check examines, from the cycle the check is armed to its result, whose time
lies in the check window and which are above the threshold. Unlike the
confirmation, these groups need not end a run of ``reg_acq_plateau`` groups.
A new descriptor starts a new window.

The metric squares Rm at M4 beside the squares of Pm, counts the leading
zeros of a and b at M6 and forms the mantissas and exponents at M7, so each
pair reaches the run logic and the check with its threshold decision.
``vz_acq_ref`` keeps the pair of the current run and that of the current
check window. At R1 it forms the two cross products of the new group against
each, and at R2 it decides and updates them. Groups arrive at least four
cycles apart, so a pair is settled before the next group reads it. The pair
of a run that ends is held with the run's time and S until
``acq_found``, and that of a confirmed check is taken at the group that
decides the check.

The pair of a run also carries the P mantissas of its group (Pm_re and
Pm_im, 18 bits each) and the outcome of a/b >= 3/4, which is formed at R1
from the new group's pair. Both are replaced with the pair at R2 and read by
the CFO stage E1 with the run's time and S.

The metric forms Dm at M3, its squares at M4 and their sums at M5, takes dq
and its leading zeros at M6 and forms xm, ex and ey at M7, so the DC terms
reach ``vz_acq_dcrun`` with the group's threshold decision. It updates Xmax
and Ymax at D1, forms xm_max², 9·ym_max and d at D2 and decides at D3. E1 does
not start on a run that carries DC.

On a noiseless channel the reference is 1 within the mantissa rounding. In
AWGN it is about (SNR/(1 + SNR))², slightly raised by taking the largest of
the window's groups, which are averages over N/2 groups each.

Antenna Measures
----------------

Beside the sums over all slots the unit keeps, for each antenna a, the exact
window sums P_a, E_cur,a, E_half,a, D_cur,a and D_half,a with the same
windows and restarts. ``vz_acq_sums`` adds each slot's terms to its own
antenna's sums, a second ``vz_acq_metric`` takes the antennas one per cycle
in slot order, and every measure below is formed from these per-antenna
values exactly as the section named for it forms it from the sums over all
antennas. The sums over all antennas make every decision of search and of
the preamble check. These measures change only the position, the coarse
CFO, the reference and the vector.

Each group gives every antenna its own threshold test (Threshold Test, with
R_a = max(E_cur,a, E_half,a) and the own shift s_a), its own pair
(a_a, b_a) and DC terms, and a third value g_a = (E_cur,a >> s_a)·(E_half,a
>> s_a) reduced like b (16-bit mantissa and exponent). Each antenna follows
its own runs by the rules of Threshold Test, the arming after a restart
included, and for its latest run it keeps the first and last group, the
length up to 2N + 1 and the sum S_a of its P mantissas over the first
2N + 1 groups.

Over each run of the sums over all antennas in search, taken one group late
(the groups that follow a group taken into the run, from the one after its
first group to the group that ends it), each antenna keeps the best group
of Plateau Reference among the groups at which its own test passes (its
pair, g_a, P mantissas, Rm_a and s_a) and the DC maxima of DC Run Test over
the same groups. The lag of one group is needed because the result of a
group of the sums comes up to three cycles after those of its antennas. A
preamble check keeps the same best group and DC maxima per antenna over the
groups of the check window at which the antenna's own test passes.

Shift vector
~~~~~~~~~~~~

A reported run and a confirmed check form the vector from each antenna's
measures of that window, taken after the group that ends the run or the
check. An enabled antenna is visible when it has a best group in the window
and

* its pair holds a/b >= 32/N, four times the rms of the coefficient of noise
  alone over N/2 groups, so that an antenna without signal is never visible,
* its window does not carry DC by the test of DC Run Test on its own maxima,
  and in search its latest own run is at most 2N groups long.

An antenna whose R is zero at the last group has no energy and takes u = 0.
The level of a visible antenna is the Q.10 logarithm of its inverse weight
(E_cur·E_half - \|P\|²)/\|P\|, the variance of its correlation over its mean,

    level = max(L2(d) + 1024·(x_g + 2s), Bmax - 10,240) - 1024·s - (L2(m_a) + 1024·x_a)/2

with d = m_g - (m_a >> (x_g - x_a)) (d taken as zero when x_a > x_g or when
it is not positive), the logarithm L2 of Noise, Weights and SNR in the
channel estimator, and Bmax the largest L2(m_b) + 1024·(x_b + 2s) of the
visible antennas. The Cauchy-Schwarz gap E_cur·E_half - \|P\|² cancels the
signal terms of the two half energies, and the floor caps the S/N of the
measure at 30 dB, so antennas of equal S/N get equal levels whatever the
rounding. The division by two is an arithmetic shift.

The lead is the visible antenna of the lowest level, the lowest index on a
tie. With e the excess of an antenna's level over the lead's, its class is
0 for e below 2,048 (two steps), floor(e/1,024) for e from 2,048 to 4,095,
and 10 (far) from 4,096. A visible antenna takes its class, except that the
shift of the last result (reset by a search start or a DC hold in search)
is kept while e lies within 512 of the range of that shift's class, so that a
static channel keeps its vector. An antenna with energy that is not visible
takes 10, and with no visible antenna every u is 0.

======================  ==========================================================
Vector                  Position, coarse CFO and reference of a reported run
======================  ==========================================================
every u 0               those of the sums over all antennas
every other antenna 10  lead mode: position and run sum from the lead's own
                        run, group P and reference from its best group, by the
                        rules of Preamble Position and Coarse CFO and of
                        Plateau Reference
other                   position of the sums, coarse CFO and reference of the
                        weighted sums
======================  ==========================================================

In lead mode the lead's own run gives the position when it has ended at most
W = min(N/4, N/2 - 2B - 32) groups after the reported run and is
``reg_acq_plateau`` to 2N groups long, B from ``reg_act_cfg``. ``acq_found``
then waits for that end. W keeps the widened region of the lock frame's
first data symbol correlatable after the found event. Otherwise the run is
treated as the last row of the table. A confirmed check gives the
reference by the same table, the lead mode taking the lead's pair of the
window.

Weighted sums. With e_a = s_a - u(a), e_max the largest over the antennas
with energy and u below 10, and k_a = e_max - e_a,

* X = Σ (Pm_a·2^8) >> k_a (each part), Y = Σ (Rm_a·2^8) >> k_a and
  Z = Σ (S_a·2^6) >> k_a, arithmetic shifts,
* the reference is the pair of X and Y formed as in Plateau Reference after
  a common shift max(0, bitlen(Y) - 17),
* the coarse CFO is the angle of X when that pair is at least 3/4, and of Z
  otherwise, Z first shifted right by max(0, bitlen(\|Z_re\| OR \|Z_im\|) -
  30). A check has no Z.

Far antennas add nothing to these sums. In the correlator they keep the
weight 2^-10, so a fade of the lead between two checks leaves the other
antennas' terms in the sums.

Antennas of equal S/N therefore give the zero vector and the values of the
sums over all antennas, bit for bit. A DC residual on one antenna of equal
power can make it not visible or lower its weight, because its correlation
then holds the residual.

Timing error bound
------------------

In AWGN the position error is bounded as follows, for every N, L from B to
N/4, SNR from 5 to 30 dB (the ratio of the preamble's mean sample power to
the noise power per stream, in the time domain), CFO within ±0.9 subcarrier, Ta = 0.5 and a plateau
of 16 groups, with the preamble preceded by data symbols or by silence.

    \|acq_pre_time - t0\| <= N/32 + 8 groups

This lies within the N/16 (N >> ACQ_ERR_SHIFT) by which the first correlator
region after lock is widened. The coarse CFO error is below 0.05 subcarrier
under the same conditions with two or more streams. The table gives the
worst errors seen by the unit test on both builds (two or four streams per N
and L, two or four antennas) with the bound for comparison.

=======  ==================  ===========  ===================
N        worst error         bound        worst CFO error
=======  ==================  ===========  ===================
256      8                   16           0.0092
512      14                  24           0.0144
1,024    19                  40           0.0130
2,048    25                  72           0.0067
4,096    36                  136          0.0034
=======  ==================  ===========  ===================

With one stream the CFO bound is not met at 5 dB and N 256. About 0.4 % of
the errors exceed 0.05 subcarrier at L 8, and about 0.5 % at L 64.

On a noiseless channel with one path, or with every path delay below L, the
coarse CFO error is at most 0.0005 subcarrier at every N for a CFO within
±0.9 subcarrier, with the input at about 3,000 rms per stream, no clipped
sample and no DC offset left at the taps. The arithmetic (mantissas of 17
bits, the CORDIC's 16-bit angle in steps of 2^-15 subcarrier) accounts for
less than 10^-4 of it. The unit test (``coarse_cfo_noiseless``) saw at
most 0.00003 subcarrier on both builds. A DC offset of 3 % of the rms, as left while the DC
removal settles, raises it to about 0.001, and a low input level (rms 30)
to about 0.0025.

The figures of this specification were measured at the acquisition's input,
the taps. In the receiver the taps carry the input stage's search gear, a
high-pass filter whose state from the symbols before the preamble decays
over the preamble's first half. On the noiseless channel the angle of P on
the plateau groups then errs by up to 0.0024 subcarrier at N 256, 0.0012 at
N 512, 0.0009 at N 1,024 and 0.00016 at N 4,096, for carrier offsets within
±0.9 subcarrier and L of 8, N/8 and N/4, against 0 at the taps (``make
study-dc``, worst plateau group). The timing bound and the CFO figures at
5 dB were not measured through the input stage.

Multipath was not measured for the position bound. A channel with delay
spread D shortens the plateau at its start, so the estimate is later by
about D/2, which the bound above does not include.
