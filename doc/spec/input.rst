Input Stage
===========

``vz_input`` aligns the per-antenna sample strobes into sample groups, removes
DC, measures power, counts clipped and lost samples and derotates every group
by the NCO. Its output is the TD bus. All per-antenna arithmetic runs on one
shared datapath in which antenna a uses slot a of each four-cycle frame.

Ports
-----

The table lists the ports other than ``clk`` and ``rst_n``.

====================  ================  ====  =========================================
Port                  Width             Dir   Meaning
====================  ================  ====  =========================================
adc_valid             NUM_ANT           in    sample strobe per antenna
adc_i, adc_q          NUM_ANT x 16      in    sample of antenna a in bits 16a+15:16a
reg_ant_en            NUM_ANT           in    antenna enable
reg_dc_shift          4                 in    DC integrator shift k, 0 disables
reg_act_ncode         3                 in    N code of the active configuration
reg_pwr_len           4                 in    power window 2^P groups
reg_lop_level         16                in    loss-of-power level, 0 disables
reg_cfo_shift         4                 in    loop gain 2^-reg_cfo_shift
seq_search_start      1                 in    receiver enters search
seq_lock              1                 in    receiver is tracking, selects the DC gear
win_sym_bound         1                 in    symbol boundary, increment update
acq_found             1                 in    preamble found in search
acq_cfo_inc           32                in    residual CFO measured on the preamble
sbc_est_valid         1                 in    fractional CFO estimate strobe
sbc_est_cfo_ok        1                 in    estimate usable
sbc_est_cfo_inc       32                in    residual CFO as an increment
sbc_est_start         32                in    first group of the estimate's region
win_dcw_valid         1                 in    window event for the DC measurement
win_dcw_sched         32                in    scheduled prefix start S of the event's symbol
win_dcw_start         32                in    first group W of the event's window
win_dcw_ncode         3                 in    N code of the event's window
win_dcw_pre           1                 in    the event's symbol is a preamble
in_td_*               see TD bus        out   derotated sample stream
in_ant_en             NUM_ANT           out   enables in force
in_nco_inc            32                out   NCO increment in force
in_pwr                NUM_ANT x 32      out   window power of antenna a in bits 32a+31:32a
in_pwr_valid          1                 out   new window powers
in_ovf                NUM_ANT           out   sample lost, one pulse per sample
in_clip               NUM_ANT           out   full-scale sample, one pulse per sample
in_lop                1                 out   loss of power
in_dc_hold            1                 out   DC estimate still settling, acquisition held
====================  ================  ====  =========================================

Structure
---------

``vz_input`` holds the slot count, the antenna enable, the increment control,
the DC hold count and the group release registers (S0), and places the submodules listed in the
table. They form one pipeline in slot order.

====================  ============================================================
Module                Function
====================  ============================================================
``vz_input_align``    per-antenna alignment FIFOs, overflow and the release decision
``vz_input_dc``       clip detection and DC removal (S1 and S2)
``vz_input_dcwin``    DC measurement over the FFT windows and its updates
``vz_input_dcrot``    iterative rotator of the window sums
``vz_input_dcrom``    gain, weight and reciprocal tables of the window
                      removal, written by ``rtl/input/gen_dcwin_tables.py``
``vz_input_power``    window power, power report and loss of power (P3 to P7)
``vz_input_derot``    derotation, CORDIC gain compensation and the TD bus registers
====================  ============================================================

Alignment and release
---------------------

Each antenna has a four-entry FIFO. A strobe of an enabled antenna writes its
sample at the next clock edge. A strobe of a disabled antenna is ignored.

The stage keeps a free-running slot count, visible as ``in_td_slot``. The
release decision is made in every cycle in which ``in_td_slot`` is 0, on the
FIFO contents at the start of that cycle. When at least one antenna is enabled
and every enabled FIFO holds a sample, the oldest sample of every enabled
antenna forms a group and leaves its FIFO. Disabled antennas contribute zeros.
With no antenna enabled no group is released. At most one group is released
per frame, so strobes with a skew of up to three cycles between antennas lose
nothing.

A group released in decision cycle c appears on the TD bus with slot a in
cycle c + 24 + a. Its time base is the number of groups released since reset,
modulo 2^32, so the first group after reset has time 0.

Antenna enable
--------------

``reg_ant_en`` is taken in the first cycle after reset and in every cycle
with ``seq_search_start``, and is shown on ``in_ant_en`` from the next cycle.
In such a cycle every FIFO is emptied, no group is released, and a sample
arriving in that cycle is kept if its antenna is enabled by the new value.
Groups formed before the change still complete on the bus.

Overflow
--------

A sample whose enabled FIFO holds four entries at the start of its arrival
cycle is lost, even when a group is released in that cycle. ``in_ovf[a]``
pulses in the next cycle. The time base then no longer matches the antenna's
sample stream, and the sequencer drops lock. The next search start realigns
the FIFOs.

DC removal
----------

Each enabled antenna has one integrator A per component, 37 bits signed with
19 fraction bits, reset to zero. The estimate of a sample is read in its read
cycle r = c + 2 + a, and the shift k = ``reg_dc_shift``, the N code n =
``reg_act_ncode`` (log2 N - 8, the N field of ``reg_act_cfg``) and the gear g
(section Gears) are taken in the same cycle. For a sample x of a released
group the stage computes the following.

1. d = floor(A / 2^19) while ``seq_lock`` is low and
   d = floor((A + 2^18) / 2^19) while it is high, and y = x - d (18 bits, no
   overflow).
2. With k from 1 to 15 and the effective shift s = g + n (1 to 19), A becomes
   A + floor(y·2^19 / 2^s) at the end of cycle r + 2. In window mode
   (``seq_lock`` high and k of 12 or more, section Window removal) no sample
   gives this step.
3. The bus sample is y saturated to 16 bits.

A sample read with k = 0 passes unchanged (y = x) and gives no step. A
disabled antenna's slot carries y = 0, gives no step, and its integrators
keep their value. Because s never exceeds 19, every step equals y·2^(19-s)
exactly. Every sum written to A is limited to the range -2^35 to
2^35 - 1 (±2^16 LSB). A per-sample step never reaches the limit, and a
window update can.

A clipped sample (section Clipping) has the estimate subtracted like any
other but gives no per-sample step, because its value is the rail rather
than the input. An overdriven burst would otherwise load its near-DC content into
the estimate, and a gear below k keeps that residual for thousands of
groups. On a silent input after the burst the residual then holds the power
above the loss-of-power level and, being constant, passes every preamble
check, so the lock would outlast the signal.

The gear sets only the step of each sample, and A is never written when it
changes. The estimate therefore has no step when the gear rises, and when
lock is declared or lost it moves by at most one LSB, from the change
between floor and rounding. A holds the estimate on one scale for every shift, so a
change of N at an application point while samples flow, or a change of k
between non-zero values, likewise changes the time constant from the next
read cycle on and leaves the estimate where it is.

While k is 0 the removal is off. Every integrator of every antenna is cleared
at the end of each cycle in which k is 0, whether samples flow or not, and the
steps of the samples read in that cycle and in the two cycles before it are
dropped. After the last cycle z with k = 0 every integrator therefore starts
from zero and takes the steps of exactly the samples read after z. The rule
covers all antennas because k is one register for all of them. Writing 0
clears every estimate at once, also when no group is released, and a zero
held for fewer than four cycles clears the antennas whose samples it misses
as well.

The step is shifted in S1 and held in a register of S2, and A takes the sum
at the end of S2 (cycle r + 2). The next sample of the same antenna is read
four or more cycles later and therefore uses the updated value.

Gears
-----

The removal settles in a short gear while the receiver does not track, and
after lock it steps up one gear at a time to the programmed shift k. From
k = 12 on the gears set no step in lock, because the window removal takes
over, but G and D are kept by the same rules. The gear g of a sample is
taken in its read cycle. While ``seq_lock`` is low it is the
search gear min(k, 6). While ``seq_lock`` is high it is the schedule gear G,
limited to the range from min(k, 6) to k. G (4 bits) and a dwell count D
(LOG2_NMAX + 6 bits) are registers of the stage. At the end of every cycle
they are updated by the first row of the table that applies, with k and n of
that cycle.

=================================================  ============  ==================
Condition                                          New G         New D
=================================================  ============  ==================
``seq_lock`` low                                   min(k, 6)     2^(min(k, 6)+n) - 1
G below min(k, 6) or above k                       G limited     2^(G'+n) - 1
                                                   to the range
read cycle of slot 0 of a group, G < k, D = 0      G + 1         2^(G+1+n) - 1
read cycle of slot 0 of a group, G < k, D > 0      G             D - 1
any other cycle                                    G             D
=================================================  ============  ==================

G' is the new G. A read cycle of slot 0 (r = c + 2) occurs once per released
group. Reset clears G and D, and ``seq_lock`` is low after reset, so the
first cycle loads them. Once locked, each gear g below k therefore runs for
2^(g+n) released groups, one of its own time constants, from the first group
read at it, and the next sample read after the last of them takes g + 1. The
gear reaches k after (2^k - 2^min(k, 6))·2^n groups from lock, which is
63.75 FFT lengths at k = 14 (16,320 groups at N 256), and from then on the
removal behaves as section Programmed Gear specifies. Loss of lock returns
to the search gear with the first sample read while ``seq_lock`` is low.

A change of k while locked moves G into the new range at once. A change
from 12 or more to a value from 1 to 11 resumes the per-sample steps at
gear G with the next read. A lower k
takes effect with the next read, because a shorter gear only follows the
estimate faster. A higher k continues the schedule from the present gear
rather than jumping to k, because a jump would leave the present gear's
share of the signal in the estimate for the new, longer time constant
(section Gear-Up Schedule). A change from 0 restarts the schedule at
min(k, 6), because the estimate then starts from zero. A change of N changes
the dwell of the next gear only.

Programmed gear
---------------

At the gear g = k the time constant is about 2^s groups, which is 2^(k-8) FFT
lengths at every N. The window removal has the same time constant at
k >= 12, because its steady gain gives the decay (1 - 2^-s)^E over the E
groups between measured windows. A change Δ of the input DC leaves Δ·(1 - 2^-s)^t after t
groups, so the estimate settles to 1 % of the change after ln(100)·2^s, about
4.6·2^s groups, which is 295 FFT lengths at the reset value (75,449 groups at
N 256). Once settled, the estimate still follows the signal's own content
near DC, about rms·2^(-(s+1)/2) for a white signal and less for OFDM symbols,
whose DC subcarrier is unused (section Search Gear). The high-pass corner
lies near 2^(8-k)/(2π) subcarrier spacings whatever N, so the reset value
k = 14 places it at 0.0025 of a spacing and turns subcarrier ±1 by 0.14°.
With k = 10 the corner would be at 0.04 of a spacing and subcarrier ±1 would
turn by 2.3°, more than a 1024-QAM decision allows and too narrow a bend for
the pilots to follow.

Search gear
-----------

The search gear has the time constant 2^(6+n) groups, N/4 at every N, and
its corner lies at 0.64 subcarrier spacings. The value 6 is the longest shift
at which a settling offset cannot look like a preamble to acquisition at the
reset threshold Ta = 0.25. It was chosen from the effects below. The figures
come from ``make study-dc``.

An offset that settles leaves a residual that falls by the factor 1 - 2^-s
per group. Every product of the residual at the lag N/2 is then
(1 - 2^-s)^(N/2) times the energy of its older half, and R is the older half's
energy plus the noise. Without noise the acquisition metric \|P\|/R of the
residual is therefore exactly (1 - 2^-s)^(N/2), whatever the offset and the
number of antennas, and noise only lowers its mean. Noise in the window adds
a spread of about (N/2)^(-1/2) per antenna, as it does without an offset.
The table gives this ceiling for each gear, with the share of the signal
that the estimate holds (section Gear-Up Schedule), measured on OFDM symbols
with a prefix of N/8 in units of the power p of one used subcarrier.

=====  ===========  =================  ====================================
Gear   Ceiling      Estimate, units    Estimate, share of rms at N 256
                    of p               and 4,096
=====  ===========  =================  ====================================
5      0.018        3.15               12.3 % and 3.1 %
6      0.135        1.23               7.7 % and 1.9 %
7      0.368        0.43               4.5 % and 1.1 %
8      0.606        0.14               2.6 % and 0.65 %
14     0.992        9·10^-4            0.21 % and 0.05 %
=====  ===========  =================  ====================================

At gear 6 the ceiling is e^-2, about half of Ta = 0.25, so the residual of a
5 % step that arrives while searching never holds a run above the threshold
by itself. At gear 7 the ceiling of e^-1 lies above the reset threshold, and
a residual well above the noise stays above Ta for about N groups, a run
between the plateau length and 2N, which is reported as a preamble. Longer
gears give runs longer than 2N that break into reportable pieces as the
residual falls through Ta in noise. The study steps a 5 % offset 20 times
per case, at N 256 and 1,024, in noise of 92 and 916 LSB rms, with one and
two antennas, Ta = 0.25 and a plateau of 16. At gear 6 the metric peaked at
0.238 and no run was reported. At gear 7, with noise of 92 LSB rms, every
step gave a reported run, and at gear 8 with 916 LSB rms as well.

The ceiling covers an offset that changes in one step, and it holds for Ta
above e^-2 = 0.1353. No time constant covers every change. An offset that
changes with a finite rise (a time constant of N/8 or longer), along a ramp
or in two steps in a row leaves a residual that falls at the rate of the
change rather than that of the gear, and a pulse of about N/2 groups leaves
two residuals of the same shape and opposite sign N/2 groups apart, whose
lag N/2 coefficient approaches 1 whatever the gear. Acquisition rejects
such runs by its DC run test (acquisition specification, DC Run Test), which
kept none of 10,466 runs of such changes from Ta 0.1353 up on the measuring
draws of its study. Pulses near the noise level can still pass it below
ACQ_THRESH 0x3333 (known issues).

While the gear holds, the removal is a linear, time-invariant high-pass
filter. It keeps the half-symbol periodicity of the preamble and the phase
between its halves, so the plateau and the angle of P are unchanged once
the state of the preceding signal has decayed, within the first half of the
preamble at gear 6. The filter takes at most 0.46 % of the preamble's power
at N 256 and 0.03 % at N 4,096, for carrier offsets up to one subcarrier.
The timing bound, the CFO bounds and the detection at 5 dB of the
acquisition specification were measured at the taps and are expected to
hold. They were not measured again through the search gear.

Gear-up schedule
----------------

The schedule serves k from 7 to 11 in lock, and the search gear with every
k. From 12 on the window removal replaces it in lock. The figures of this
section, given for k = 14, show why. The estimate of a gear follows the
signal's own content near DC. The DC
subcarrier is unused, but subcarriers ±1 lie inside the corner of gear 6,
so in the search gear the estimate holds about one subcarrier's power. After
derotation this content lies at minus the carrier offset, between
subcarriers, and reaches the subcarriers next to DC. At an offset of 0.3
subcarrier, subcarrier -1 receives 0.14 of its power (-8.7 dB) and
subcarrier -2 0.023 (-16.4 dB). A single switch to k at lock would keep the
search gear's content for the time constant of k. The schedule instead lets
each gear run for one of its own time constants, long enough for the content
of the gear below to fall by e^-1 while each step lowers the target by 3 to
5 dB. The estimate then stays about 3 dB above the content of the gear in
force.

Lock is declared about 11N/8 + L groups after the first sample of the
preamble. The frame after the lock frame is the first one demodulated, or
with K = 1 the one after it (window control specification, Demodulation), so
the first demodulated preamble follows (K+1)(N+L) - 11N/8 - L groups after
lock, and 4(N+L) - 11N/8 - L with K = 1. The table gives the content of the
estimate after lock, in dB of p, for a single switch and for the schedule,
at N 256 with L = N/8 (the figures depend on N only through L/N). At gear 14
the content settles at -30.5 dB.

==========================================  ==============  ==============
Time after lock                             Single switch   Gear-up
==========================================  ==============  ==============
first demodulated preamble, K 2 (1.875N)    +1.0 dB         -10.6 dB
first demodulated preamble, K 1 (3.0N)      +0.9 dB         -14.0 dB
first demodulated preamble, K 16 (17.6N)    -1.1 dB         -21.3 dB
32 FFT lengths                              -3.1 dB         -23.7 dB
64 FFT lengths                              -7.4 dB         -27.1 dB
128 FFT lengths                             -15.9 dB        -30.2 dB
==========================================  ==============  ==============

At the first demodulated preamble the schedule lowers the content by 11.6 dB
with K = 2, by 14.9 dB with K = 1 and by 20.2 dB with K = 16.

Carrier offset
--------------

With a carrier offset of ε subcarriers, subcarrier -1 (for a positive ε)
lies 1 - \|ε\| spacings from DC at the removal's input, where its spectrum
is sinc²(1 - \|ε\|) of its peak, and the estimate leaks back into it after
derotation by the same factor. At ε = 0 both factors are close to zero. The
table gives the error that the estimate of a settled gear leaves on
subcarrier -1, as mean and largest over the symbols, in dB of the mean power
of a 16-QAM point, at N 256 with L = 32 (``make study-dc``). A wrong 16-QAM
decision needs about -10 dB.

=====  ==============  ==============  ==============  ==============
Gear   ε = 0           ε = 0.3         ε = 0.6         ε = 0.9
=====  ==============  ==============  ==============  ==============
10     -27.4, -24.3    -21.3, -17.3    -13.2, -7.6     -10.1, -4.5
12     -40.1, -37.1    -31.8, -25.0    -17.2, -11.4    -16.5, -10.4
14     -51.7, -49.3    -35.6, -30.5    -22.7, -19.3    -20.1, -16.0
=====  ==============  ==============  ==============  ==============

From ε = 0.6 on, the per-sample gears below 13 would therefore cost 16-QAM
decisions next to DC for 32 FFT lengths after lock, and even gear 14 leaves
a 64-QAM or larger constellation no margin. Another schedule does not remove
it. Even the mean of every sample since reset leaves -5.5 dB with K = 1 and
-10.5 dB with K = 6 on subcarrier -1 of the second demodulated frame at
ε = 0.9. A measurement aligned to the FFT window separates the two, because
after derotation every data subcarrier is orthogonal to bin 0 over the
window. The window removal below is that measurement.

Window removal
--------------

While ``seq_lock`` is high and k is 12 or more (window mode), the
integrators take no per-sample step. The stage sums every window that window
control reports for it, measures the residual DC over the window and
corrects each integrator once per window. The sum of a window's derotated
samples is bin 0 of its FFT and orthogonal to every data subcarrier, so the
estimate no longer follows the signal next to DC. A residual r gives the
sum B = r·e^(jψ)·N·h(ε), with ψ the NCO angle at the window centre,
ε = inc·N/2^32 the offset that the NCO removes and
h(ε) = sin(πε)/(N·sin(πε/N)). A preamble carries only even subcarriers, so
it is summed on its two halves, each orthogonal to them, which gains h(ε/2)
in place of h(ε) (-3 dB against -19 dB at ε = 0.9). The measurement is made
in the input stage from the window timing rather than taken from bin 0 of
the FFT, which returns a window 2^(LOG2_NMAX+1) groups after its start, too
late for a correction before the next window.

**Mode.** Window mode holds in every cycle with ``seq_lock`` high and
k >= 12. In every cycle out of window mode the state of this section is
cleared: windows, sums, weights and updates not yet taken by a read (Apply
point below). A loss of lock therefore drops them, and the search gear reads
from the first cycle with ``seq_lock`` low. In the first cycle of window mode
the flag F is set when ``seq_lock`` was low or k was 0 in the cycle before (a
lock, or a restart from cleared integrators), and cleared otherwise (k raised
from 1 to 11 in lock). A reset counts as a cycle with ``seq_lock`` low and
k = 0, so F is also set when window mode starts right after a reset. A change
of k between values of 12 or more only changes the decay of the weights.

**Events.** Window control reports every windowed symbol that is placed from
the complete lock step with one event (window control specification, DC
Windows): its scheduled prefix start S, its window start W, its N code n and
whether it is a preamble. The stage takes events in window mode only, in
order, and holds two. Event m stands for window m, and N in this section is
256·2^n of the window in question.

Two events are enough, because event m + 2 comes only after window m has
left them. The spacing rule of window control starts window m + 1 at least
N(m) + 7 groups after W(m), and window m leaves in the second cycle after
its last sample leaves the TD bus, before the first sample of window m + 1
(Timing below). The lock step is complete at the issue of the symbol of event
m + 1, so the symbol of event m + 2 takes no step part and its schedule
moves by at most one group. S(m+2) is therefore at least
S(m+1) + N(m+1) + L(m+1) - 1. Event m + 2 comes when the time base reaches
S(m+2) - 72 (ISSUE_LEAD), and W(m+1) is at most S(m+1) + L(m+1), so it
arrives at least N(m+1) - 73 groups (183 or more) after W(m+1). A bound
checker checks that no event arrives while two are held.

**Measured windows.** Window m is measured when both of the following hold
at its group C1 (table below):

* it is a preamble, or e_d < 640 (\|ε\| below 0.625 subcarrier), or F is set,
* the loop gain G exists, so \|ε\| (\|ε\|/2 for a preamble) lies below 4
  subcarriers and not within 1/16 of a non-zero integer.

F is cleared at group C3 of the first measured preamble. The limit of 0.625
subcarrier was chosen on calibration seeds (``make study-dc``). Above it a
data window gains h² of -6.6 dB or less and raises the leakage of a residual
CFO by as much, so such windows are used only until the first preamble.

**Sums.** For antenna a the stage sums the TD bus samples of slot a with
time base W to W + N - 1 into B_a (I and Q, 16 + LOG2_NMAX bits, exact). For
a preamble B1_a covers W to W + N/2 - 1 and B2_a covers W + N/2 to
W + N - 1. The clip count c_a is the number of samples of antenna a in the
window that meet the condition of section Clipping. Clipped samples stay in
the sums.

**Captures.** The table gives what the stage takes at the release of three
groups of each window, in the decision cycle of the release, with psi the
phase that the group takes and inc the increment in force.

==================================  ====================================================
Group released                      Capture
==================================  ====================================================
C1 = W + N/2 (data),                e = \|inc\| (32 bits), e_d = floor(e / 2^(14-n)),
W + N/4 (preamble)                  e_p = floor(e / 2^(15-n)), ψ1 = bits 31:16 of
                                    psi + floor(inc/2), d_a = floor((A_a + 2^18) / 2^19)
                                    of every antenna, and whether the window is measured
C2 = W + 3N/4 (preamble only)       ψ2, formed as ψ1
C3 = W + N - 1                      the weight (below)
==================================  ====================================================

The increment is constant over every window, because window control changes
it only between windows, and the integrators are constant over the reads of
every measured window, so d_a is the estimate subtracted from every sample
of the window.

**Loop gain.** G approximates 1/(K·h) as a signed Q6.12 value, with K the
gain of a 14-stage rotator (1.6467). It is formed from e10 = e_d for a data
window and e10 = e_p for a preamble, with frac = e10 mod 1024,
whole = floor(e10 / 1024) and i = floor(min(frac, 1023 - frac) / 2).

1. With e10 >= 4,096 there is no gain.
2. With i < 32, G = 2,487 when whole = 0 and frac < 512, and otherwise there
   is no gain.
3. Otherwise G = floor(e10·GAIN[i] / 1024), negated when whole is odd.

GAIN[i] = round(2^12·π / (K·sin(π·(2i + 1)/1024))) for i = 32 to 255 (16
bits), and 2,487 = round(2^12/K). G lies within 1.55 % of 1/(K·h) wherever
it exists, at every N.

**Weights.** The weight of a measured window is v = 1/G² (Q2.22), formed
without a division. With t the bit position of the leading one of \|G\|
(11 to 17) and j the six bits below it (bits t - 1 to t - 6),
v = 4·WEIGHT[j] for t = 11 and v = floor(WEIGHT[j] / 4^(t-12)) otherwise.
The stage keeps the weight sum Wt (35 bits, Q13.22) and an N code n_w, both
0 at the start of window mode. At every group release in window mode Wt
becomes Wt - floor(Wt / 2^s), with s = k + n_w and k of that cycle. At the
release of C3 of a measured window Wt and the gain μ (Q1.16) are set as
follows, and n_w then takes the window's n.

* For the first measured window since the start of window mode, Wt = v and
  μ = 1.
* For every later one, Wt = min(2^35 - 1, Wt - floor(Wt / 2^s) + v) and
  μ = min(65,536, floor(v·RECIP[j] / 2^t)), with t the bit position of the
  leading one of this Wt and j the six bits below it.

WEIGHT[j] = round(2^22 / m_j²) and RECIP[j] = round(2^16 / m_j) for j = 0 to
63, with m_j = 1 + (2j + 1)/128. The first window therefore replaces the
estimate whole, and later ones are averaged in proportion to h² like a
running mean. Once Wt has settled, μ = 1 - (1 - 2^-s)^E for windows E groups
apart, which is the decay of the per-sample loop at gear k. A change of N
takes effect on the decay from the measured window after it.

**Update.** Each measured window gives one update U_a per antenna, formed in
the following steps.

1. r0 = R(floor(B_a / 2^n), -ψ1) for a data window, and
   r0 = R(floor(B1_a / 2^n), -ψ1) + R(floor(B2_a / 2^n), -ψ2) for a preamble
   (27 bits). R(x, φ) is the rotation of the CORDIC specification with IN_W
   26, ANGLE_W 16 and 14 stages, by φ modulo 2^16. r0 is K·h times the
   window's mean residual, with 8 fraction bits.
2. b = floor(r0·G / 32), saturated to 34 bits (15 fraction bits).
3. q = floor((A'_a - d_a·2^19) / 16), with A'_a the integrator once the
   update of every earlier window has been added, each sum limited as it
   was written (section DC Removal).
4. x = b - q, saturated to 34 bits.
5. U_a = floor(x·μ / 65,536) (34 bits), or 0 when c_a > N/8 or antenna a
   is disabled (``in_ant_en``) in the cycle in which the window's sums move
   to the hold bank.

Because q takes A' against the d of the window itself, the loop stays exact
whatever the delay of an update and the rounding of d. The enables change
only at ``seq_search_start``, which the sequencer never asserts with
``seq_lock`` high, so in the receiver they are constant through window
mode. The clip limit N/8 was chosen on calibration seeds, where an input
6 dB under full scale skips 1 of 1,024 antenna windows, and N/16 skips 876.

**Apply point.** The update of window m takes effect from group P. It is
added like a per-sample step of the read of slot a of group P - 1, in cycle
r: the S2 step register takes U_a·16 and A_a takes the limited sum at the
end of cycle r + 2, so group P is the first read with the update. P is formed from the events of windows m, m + 1
and m + 2, with maxima taken on the time base modulo 2^32.

* Early point E = max(S(m+1), W(m) + N(m) + 4·NUM_ANT + 12). P = E when
  E < W(m+1), and window m - 1 was either not measured or its update was
  early.
* Otherwise P = max(S(m+2), W(m+1) + N(m+1)).

The early point lies in the head of the prefix of symbol m + 1, before its
window, and the other point is the prefix start of the symbol after window
m + 1. Both lie between windows, and the second pairs no prefix sample of
the correlator across the change. Every point lies after the event that
fixes it, because it is not before S of that event's symbol. The update
waits for that event however late it comes, and it is dropped when window
mode ends first.

The update is added whatever the clip of the sample read. It is dropped when
window mode has ended by cycle r. Once taken in cycle r it is added even when
window mode ends in cycle r + 1 or r + 2, except that a k of 0 in either
cycle drops it like any step (section DC Removal). An integrator is written
by no other step in window mode.

Once an update is late, every later update of the lock is late as well
until a window is not measured. With every data window measured (\|ε\|
below 0.625) the chain therefore lasts until the lock ends. This is
intended. Each antenna has one update register, so the update of window m
is formed only after that of m - 1 has been applied. A late point of m - 1
lies at S(m+1) or later, at most 4·NUM_ANT + 12 groups before E(m), and
the formation of m would have to fit between the two. A late update takes
effect one window later, N + L groups, which is 1.8 % of the time constant
2^s at k = 14 and L = N/8. Because q takes A' against the window's own d,
μ and the time constant are unchanged, and the estimate follows the same
course one window later. The chain begins at the first update whose early
point misses the next window. In the study (below) every window lies 8
groups before the end of a prefix of N/8, where every point is early, so
its figures do not include this delay.

**Timing.** The sums of a window move to a hold bank in the second cycle
after its last sample leaves the TD bus, before the first sample of the next
window, and a preamble's first half moves there likewise at its half point.
A sequencer then turns each antenna's sum through one rotator that takes 16
cycles per vector, and a 35 x 20 multiplier in a stage of its own forms b
and U in the eight cycles that follow. The first half of a preamble is
turned during its second half. The update of a window is formed after the
update before it has been applied, within 4·NUM_ANT + 12 groups of the
window's last group at the full group rate, so it is ready at the early
point. Bound checkers check that every window's sums reach the hold bank
before its slot's next window sample, that the hold bank is read before it
is written again, that no integrator changes over the reads of a measured
window, and that every update is formed before its apply point.

**Figures.** The study (``make study-dc``) models the stage in fixed point
with two antennas, a flat channel with its own phase per antenna, windows 8
groups before the prefix end, a residual CFO of 0.003 subcarrier and DC of
4 % of full scale. It has no multipath, no sampling-clock offset and ideal
equalization. The table gives, for the target seeds and offsets of
±0.3, ±0.6 and ±0.9 subcarrier, the largest error on subcarriers -2 to +2 in
demodulated frames 2 to 4 and on subcarriers ±2 of the demodulated preambles
from the second, in dB of the mean 1024-QAM point power. A wrong decision
needs -28.3 dB. The per-sample gear-up at k = 14 is given for comparison.

==============  =================  ==================  ===================
Case            Frames 2 to 4      Preambles 2 to 4    Gear-up, frames 2
                                                       to 4
==============  =================  ==================  ===================
N 256, K 1      -47.0 dB           -57.0 dB            -4.2 dB
N 256, K 6      -47.8 dB           -56.1 dB            -8.3 dB
N 2,048, K 1    -40.2 dB           -52.3 dB            -5.8 dB
N 2,048, K 6    -41.4 dB           -53.2 dB            -7.0 dB
N 4,096, K 1    -38.4 dB           -50.2 dB            -5.5 dB
N 4,096, K 6    -38.4 dB           -50.3 dB            -6.8 dB
==============  =================  ==================  ===================

No decision is wrong after the first demodulated frame, where the gear-up
misses 496 to 1,979 per row. The first demodulated
frame reads -37.1 dB or below, and its preamble -43.3 dB or below. At
N 2,048 and 4,096 the level is the rounding of d, ±0.5 LSB.

With noise of 5 dB the estimate adds at most 3 dB over the channel noise on
the subcarrier next to DC in the first demodulated frame at ε = 0.9, and at
most 0 dB from the second. Once settled it lies 6 to 8 dB under the noise
there, against 13 to 14 dB for the per-sample gear k, because a data window
above the limit is not measured and a preamble's h² is -3 dB. With a
residual CFO of 0.02 subcarrier frames 2 to 4 stay at -30.9 dB or below,
and at 0.05 (the acquisition's bound at 5 dB, where 1024-QAM does not run)
offsets of -0.9 lose up to 36 of the decisions next to DC at N 4,096. With
full scale 6 dB over the rms of one component 7.4 % of the samples clip, 3
of 512 antenna windows skip at N 256 and none at N 2,048, and 16-QAM loses
no decision. After a step of 2,463 LSB in lock the time constant is within
0.6 % of 2^s at N 256 and 1,024.

Offsets of 4 subcarriers or more, or within 1/16 of a non-zero integer,
arise only from a change of N in lock. Such windows are not measured, so a
change of the input DC is then not followed until the lock ends.

DC hold
-------

The stage holds acquisition with ``in_dc_hold`` while the estimate may still
be settling, or while samples read at a locked gear may still reach the
acquisition sums. A count C is kept for this, and ``in_dc_hold`` is high in
every cycle in which C is below 2N, with N from ``reg_act_ncode`` in that
cycle. At the end of every cycle C is updated by the first row of the table
that applies.

=====================================================  ==========================
Condition                                              New C
=====================================================  ==========================
k or n differs from its value in the cycle before      0
``seq_search_start`` with ``reg_ant_en`` different     0
from ``in_ant_en``
``seq_lock`` low after a cycle with ``seq_lock`` high  min(C, 3N/2 - 8)
decision cycle that releases a group, C below 2N       C + 1
any other cycle                                        C
=====================================================  ==========================

Reset clears C, and the soft reset of the receive path is a reset of the
stage, so both start the hold. A write of DC_SHIFT or a commit that leaves
the value unchanged changes nothing in the removal and is not an event. An
antenna enabled at a search start brings its own offset to an estimate that
held its value while the antenna was off, so it starts the hold like a change
of k.

The hold lasts 2N groups, eight time constants of the search gear. Since
acquisition restarts 8 groups after the hold and its first valid metric
reaches back N/2 groups, the earliest sample it uses lies about 1.5N groups
after the event. An offset present at the event is down to e^-6 = 0.25 %
there (4 LSB of a 5 % offset), well below the 3 % of the rms at which the
acquisition specification notes a rise of the coarse CFO error. With k below
6 the removal settles sooner. The hold runs whatever the gear and k, and
acquisition takes it in search only. The table gives its length at each N.

A loss of lock leaves at most N/2 + 8 groups of hold. The sums of the lag N/2
pair every sample with one read N/2 groups earlier, so without this hold the
first search metric after a loss of lock would pair samples read at the
search gear with samples read at a locked gear, where the residual of an
offset change may still be whole. Such a pair passes the threshold test
although the search gear's own ceiling holds. Acquisition restarts 8 groups
after the hold, and with the taps 8 groups behind the decision the restart
comes about N/2 + 8 groups after the first group read at the search gear.
Every older sample of the first valid metric is therefore read at the search
gear. The short hold keeps the reacquisition at the next preamble for every
K, where a full hold of 2N groups would miss it at K = 1.

======  =============  =========================
N       Hold (groups)  Search time constant
======  =============  =========================
256     512            64
512     1,024          128
1,024   2,048          256
2,048   4,096          512
4,096   8,192          1,024
======  =============  =========================

Clipping
--------

A sample of an enabled antenna whose raw I or Q equals +32,767 or -32,768
raises ``in_clip[a]`` for one cycle, in cycle c + 3 + a. The same sample
gives no per-sample step to the DC estimate (section DC Removal). It stays
in the window sums of the window removal, and it counts towards the clip
limit there.

Power and loss of power
-----------------------

Power is measured after DC removal and saturation, as p = I² + Q² per
sample. A window covers 2^P released groups, with P = ``reg_pwr_len`` read at
the first group of the window. Windows follow each other from reset. At the
end of a window every antenna's result floor(Σp / 2^P), at most 2^31, is
shown on ``in_pwr`` and ``in_pwr_valid`` pulses, in cycle c + 9 + NUM_ANT,
where c is the decision cycle of the window's last group. Disabled antennas
report 0. ``in_pwr`` holds its value until the next window.

The loss-of-power condition holds at a window end when at least one antenna
is enabled, ``reg_lop_level`` is not 0 and every enabled antenna reports less
than ``reg_lop_level``·256. ``in_lop`` pulses one cycle after ``in_pwr_valid``
when the condition holds and did not hold at the previous window end, so a
lasting loss gives one pulse. A full-scale complex tone reads 2^30, so the
level spans about -66 dB to -18 dB of that.

NCO
---

The NCO holds a 32-bit phase accumulator psi, reset to 0, counting in units
of 2^-32 cycles. At each release the group takes the angle psi[31:16] and psi
becomes psi - inc, where inc is the increment in force. Every sample of the
group is rotated by that angle through the shared CORDIC (IN_W 18, ANGLE_W 16,
16 stages). The CORDIC output (x, y) is scaled back to unit gain by
round((v·79,594) / 2^17), computed as (v·79,594 + 2^16) >> 17 with an
arithmetic shift, and saturated to 16 bits. The bus sample is therefore close
to y·exp(-j·2·pi·phi/2^32), with phi the sum of the increments of all earlier
groups, and a positive increment removes a positive frequency offset. The
phase never jumps when the increment changes.

Increment control
-----------------

The increment in force (``in_nco_inc``) is the sum of a coarse value and a
loop integrator. The table gives the register updates, each at the end of the
cycle in which its cause is seen.

===============================================  ==============================================
Cause                                            Update
===============================================  ==============================================
``acq_found``                                    coarse = ``acq_cfo_inc`` + increment in force,
                                                 integrator = 0, estimates gated off,
                                                 load pending, no load time
``win_sym_bound`` with ``seq_lock``              increment = coarse + integrator
``win_sym_bound`` with ``seq_lock`` and a load   load time E = time base of the next group
pending, no ``acq_found``                        released, load no longer pending
``seq_search_start``                             estimates gated off, no load pending, no load
                                                 time
estimate strobe in cycle t, taken (below)        estimates gated on
estimate e in cycle t, taken, ``seq_lock``,      integrator = integrator + (e >>> reg_cfo_shift)
``sbc_est_cfo_ok``                               at the end of cycle t + 1
===============================================  ==============================================

The increment changes only at a symbol boundary while locked, and a new
value sets the phase step of every group released after that cycle. A boundary
loads the coarse value and integrator as they stand in its own cycle, so an
``acq_found`` one cycle before it, or an estimate two cycles before it, is
already included. All sums wrap modulo 2^32.

The acquisition measures the residual CFO of samples that the NCO has already
derotated, so the coarse value adds the increment that was in force while the
preamble was measured. The increment holds through search, and it changes only
at ``acq_found`` and at boundaries while locked, so that increment is the one
in force at ``acq_found``. With a true offset of +0.8 subcarrier the first
lock sets 0.8, and a reacquisition measures a residual near 0 and sets
0 + 0.8 again. Taking the measurement alone would lock at 0, and taking it on
top of a cleared increment would count the offset twice.

The boundary that loads the coarse value of a lock is the first one after
its ``acq_found``. A group takes its phase step with the increment in force in
its release cycle, so the group released in that boundary's cycle still steps
with the previous increment, and E is the time base of the first group
released after it. An estimate strobe in cycle t is taken when the estimates
are gated on, or when a load time is set and ``sbc_est_start`` is E or later
(``sbc_est_start`` - E modulo 2^32 below 2^31). Every pair of such a region
then lies on groups whose phase steps all used the increment of this lock.
Estimates of the previous lock's increment are ignored, and so is a region
that began before E, even though its estimate arrives after the boundary. The
first region after lock is widened and starts before E, so its estimate
measures the whole carrier offset and is never taken. Regions start in
order, so once an estimate is taken every later one of the lock is taken as
well, and the gate stays on until the next ``acq_found`` or
``seq_search_start``.

Note that the coarse range of ±1 subcarrier applies to the residual seen at
each acquisition, relative to the held increment. A wrong lock by a whole
number of subcarriers is not detected here and persists until reset.

Reset
-----

``rst_n`` empties the FIFOs, clears the integrators, power windows, phase,
increment registers and time base, drops every group in flight and starts the
DC hold. A sample
strobed in the first cycle after reset is accepted with the enables read in
that cycle.
