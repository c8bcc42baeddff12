Window Control
==============

``vz_win`` owns the symbol schedule. From the preamble position at lock it
computes the scheduled prefix start of every tracked symbol in time-base units,
issues a region descriptor for each symbol to the correlator and acquisition,
places the FFT window from the schedule, and forwards the window's N groups to
the FFT. Correlator estimates move the schedule by at most one sample per
symbol and set the window offset inside the prefix. Every move of the window is
carried in the next descriptor. The unit is split into the schedule
(``vz_win_sched``), the pending decisions, epochs and lock step
(``vz_win_dec``), the window offset and move (``vz_win_place``), the estimate
evaluation and reports (``vz_win_est``) and the FFT forwarding
(``vz_win_fwd``).

Ports
-----

The table lists the ports other than ``clk`` and ``rst_n``.

===================  =========  ====  ================================================
Port                 Width      Dir   Meaning
===================  =========  ====  ================================================
in_td_*              TD bus     in    time-domain bus
reg_act_cfg          CFG_W      in    active configuration, taken at frame starts
reg_act_tag          TAG_W      in    tag of the active configuration
reg_win_backoff      10         in    window backoff from the prefix end, samples
reg_win_hyst         8          in    schedule-move hysteresis, samples
reg_sbc_avg          5          in    correlator averaging length M
seq_lock             1          in    tracking
seq_lock_acq         1          in    pulse, lock declared
seq_apply            1          in    configuration applied
seq_apply_late       1          in    the application was late
seq_frame            16         in    frame number, taken at lock
seq_frame_go         1          in    application point of the next frame done
acq_found            1          in    preamble found
acq_pre_time         32         in    estimated first prefix sample of the preamble
sbc_est_*            see sbc    in    one estimate per region
win_frame_valid      1          out   pulse, next preamble position known
win_frame_pre        32         out   scheduled prefix start of the next preamble
win_frame_start      1          out   pulse, the schedule entered a frame
win_frame_demod      1          out   with win_frame_start, frame is demodulated
win_rgn_*            see bus    out   region descriptor
win_sym_bound        1          out   pulse, symbol boundary for the NCO
win_dcw_valid        1          out   pulse, window for the DC measurement
win_dcw_sched        32         out   its scheduled prefix start S
win_dcw_start        32         out   its window start S + w
win_dcw_ncode        3          out   N code of its frame
win_dcw_pre          1          out   it is a preamble
win_push, win_valid  1          out   FFT push and real-sample flag
win_sos              1          out   first push of a window
win_slot             2          out   slot of the push
win_i, win_q         16         out   sample
win_desc             DESC_W     out   descriptor of the window
win_rpt_*            see bus    out   report half
===================  =========  ====  ================================================

``sbc_est_tag`` is not used. ``acq_pre_time`` is taken with every
``acq_found``.

Constants
---------

The table gives the fixed values of the schedule, all in groups.

================  =====  ===================================================
Name              Value  Meaning
================  =====  ===================================================
ISSUE_LEAD        72     descriptor issued this far before the prefix start
APP_LEAD          80     application point before the preamble prefix start
REPORT_LEAD       88     latest report of a preamble position before its
                         prefix start
FIRST_MARGIN      8      a first region is strobed at least this far before
                         its start group plus N
TRAIN_MARGIN      4      a tracking-only window starts at least this far
                         after the time base at its issue
STEP_MAX          256    largest part of the lock step taken by one symbol
step bound        N/32   largest first-estimate step taken at once when no
                  + 8    first estimate of the lock was set aside
                  + L
                  + 2B
WIN_GAP           7      least window spacing beyond the previous window's N
widening          N/16   first region widening on each side (N >> ACQ_ERR_SHIFT)
================  =====  ===================================================

Schedule
--------

A frame is a preamble (symbol index 0) and K data symbols of N + L groups
each. The schedule keeps a cursor, the scheduled prefix start S and index of
the next symbol, and the configuration, tag and number of the current frame.

At ``seq_lock_acq`` the cursor is set to ``acq_pre_time`` with index 0, the
frame takes the active configuration and tag and the number ``seq_frame``, and
window control pulses ``win_frame_start`` with ``win_frame_demod`` low. The
preamble itself has passed. Until the first region is issued the schedule
skips every symbol that is a preamble or whose widened region could no longer
be correlated, that is, when S - 2B - N/16 + N - FIRST_MARGIN is before the
latest group's time base. Skipped symbols are not tracked.

The correlator correlates a region with start s while the groups from s + N
on pass its taps, so a first region may be strobed after its start. With the
preamble reported at the end of its prefix plateau, the first region is
therefore the first data symbol of the lock frame. With K of 2 or more its
estimate arrives before the preamble of the next frame is issued. With K = 1
it arrives after that issue but before the issue of the next data symbol (see
Demodulation).

Each symbol is issued when the time base reaches S - ISSUE_LEAD, or
S - ISSUE_LEAD - N/16 for a first region. At the issue the cursor moves by
N + L of the current frame. After symbol K it reaches the next preamble, and
window control then

1. waits for the lock step while the step is expected for this preamble (see
   First estimate), but not after the time base reaches S - REPORT_LEAD,
2. pulses ``win_frame_valid`` with ``win_frame_pre`` = S, which is therefore
   computed from the old N, L and K and includes a step part taken in step 1,
3. waits for ``seq_frame_go`` (the application point of the new frame),
4. takes ``reg_act_cfg`` and ``reg_act_tag`` as the new frame's configuration
   and tag and increments the frame number.

The step is expected for the preamble when the first region has been issued,
no first estimate has arrived since the lock, and the preamble is not the
symbol issued right after the first region. A step part taken at the report
moves the application point with the preamble, so the preamble is issued
ahead of its region like any other symbol.

A preamble descriptor carries ``FLAG_CFG_NEW`` when a configuration was applied
at its frame's application point and ``FLAG_LATE`` when that application was
late. Every descriptor of a frame carries the frame's tag.

Region Descriptor
-----------------

The table gives the region of a symbol with scheduled prefix start S (after the
symbol's own schedule move).

===============  ==========================  ==================================
Field            Normal region               First region
===============  ==========================  ==================================
win_rgn_start    S - 2B                      S - 2B - N/16
win_rgn_end      S + L + 2B                  S + L + 2B + N/16
win_rgn_sched    S                           S
win_rgn_first    0                           1
===============  ==========================  ==================================

The first region after lock is the first issued symbol. It is always a data
symbol, so that it never precedes an application point. Its descriptor carries
``FLAG_LOCK_FIRST`` and a move of 0. A first estimate set aside for the step
bound (see First estimate) makes the next data symbol issued a first region
again. That region is widened and strobed as a first region, but its
descriptor carries neither ``FLAG_LOCK_FIRST`` nor a move of 0. It may be strobed after its start (see
Schedule). Every other region is strobed ahead of its start, a step part
included, because its descriptor is issued when the time base reaches
S - ISSUE_LEAD, ISSUE_LEAD - 2B groups (8 at B 32) before the region start.
Every region is strobed at least FIRST_MARGIN groups before its start group
plus N, and the window of every issued symbol starts after its issue.

**Correlation order.** The correlator takes a region with start r, end t
and symbol length N while the groups from r + N to t + N pass its taps, so
the region of an issued symbol must not start its correlation before the
previous region's ends: r + N >= t_prev + N_prev. Without a step part this
holds for every symbol except the one right after a first region, whose
widening ends its correlation N/16 later. When N falls at that symbol (a
preamble whose frame takes a smaller N) the condition can fail, and the
symbol is then skipped like the symbols before the first region: it is not
issued and takes no sequence number, and when it is a preamble its frame is
reported with ``win_frame_demod`` low at that point. A step part is taken
only when the symbol's region still meets the condition with the part.

The descriptor holds the symbol's sequence number (one per issued region,
counting from 0 after reset and kept across losses of lock), frame number,
symbol index, tag, the frame's configuration codes, the move, and the flags.
The block exponent is 0.

Estimates and Decisions
-----------------------

Every offset of an estimate is relative to ``win_rgn_sched`` of its symbol s.
An estimate gives an ISI-free run from i to p, with i = ``sbc_est_isi`` and
p = ``sbc_est_end``. When ``sbc_est_noisi`` is set, the best subblock stands in
for the run, so i = ``sbc_est_max`` + B/2 and p = ``sbc_est_max`` + B. For an
estimate of symbol s with prefix L and subblock length B, the prefix-end
error is e = p - L.

The best subblock also stands in for the run of a first region when
``sbc_est_max`` >= ``sbc_est_end``, that is, when the run ends before the best
subblock starts. The first region is widened and evaluated from one symbol,
so at a low SNR a lone noise position ahead of the prefix can pass the
threshold and be the first confirmed position. Its run would step the
schedule onto noise, and the later regions, which are only 4B + L wide, would
no longer hold the prefix.

The delay spread d is the ISI end measured from the schedule, moved by the
prefix-end error only when the schedule is late.

    d = min(L, max(0, i - min(e, 0)))

d therefore lies in [0, L], and it is never below the ISI end measured from
the schedule when that end is inside the prefix. An above-threshold run
longer than L (a subblock that straddles the prefix end still passes at the
default threshold) gives d = i, not a negative value.

Estimates are taken in sequence order while tracking, and each one must arrive
at least 12 cycles before symbol s + 2 is issued (its issue time is
S(s+2) - ISSUE_LEAD). A bound assertion checks this. Decisions from the estimate of s take effect
from symbol s + 2, whatever the arrival time, so the outcome does not depend on
the correlator's latency.

**First estimate.** The estimate of a first region moves the schedule by its
prefix-end error e, the step. The step is applied to the first symbol
(preamble or data) with sequence number s + 2 or later that can take its part
in order (see Correlation Order below), and whose issue time, moved by the
part, has not yet passed, that is, S + part - ISSUE_LEAD is not before the
time base when the part is taken. The part is taken before
the symbol's issue time is computed. A preamble takes its part before its
position is reported (see Schedule) when S + part - REPORT_LEAD has not
passed then and the part is not below -128, so that the application point
moves with it. Its N and B are not known then, and -128 keeps it in order
for every N and B (N - 4B >= 128). Otherwise it is checked again at its issue
as any other symbol. A symbol that cannot take the part
is issued without it, and the part goes to the next symbol, which always
meets both conditions because symbols are N + L apart. A step larger than STEP_MAX either way is split: a
symbol takes STEP_MAX with the sign of e, and each following symbol takes the
rest in the same way until it is used up. STEP_MAX covers the acquisition
error bound N/32 + 8 plus 3B/2 at N 4,096 (184), so a step inside the bound
is taken by one symbol. The step is complete at the symbol that takes its
last part. A loss of lock drops a step part not yet taken, the held report
and the wait for ``seq_frame_go``. Each symbol that takes a part counts as taking the
step below.
Because the schedule moves by the whole of e, the stored spread becomes the
ISI end measured from the stepped schedule, min(L, max(0, i - e)), the held
prefix-end error E becomes 0, and the no-ISI state is entered when the best
subblock stood in for the run. A first
estimate without an ISI-free position, or with a run that ends before its
best subblock, therefore steps from the timing maximum, and demodulation
starts all the same. The report of the first region carries d as for any
other estimate, formed from the run that was used, and ``FLAG_NOISI`` only
when ``sbc_est_noisi`` is set.

**Step bound.** A first estimate whose prefix-end error lies beyond
N/32 + 8 + L + 2B either way is set aside when it is the first such estimate
of the lock. The bound is the acquisition error bound on flat channels, plus
L for an echo up to the prefix length and 2B for the region around the
prefix, so the step of a first region read on the prefix stays within it. The schedule is not
moved, no step is expected from that estimate, a preamble waiting for it is
reported at once, and the next data symbol issued is a first region again
(see Region Descriptor). Its estimate steps the schedule whatever its size,
so demodulation starts about one frame later and is never withheld. At
N 2,048, L 8 and B 8 the bound is 96. A first region read across a delay
jump of 56 samples gives a step of about 140, which is set aside, and the
next first region, read on time, gives the step. The correlation order holds
for that region, because it follows a normal region and
r + N - (t_prev + N_prev) = N - 2B - N/16 - 2B_prev is at least 112 for
every legal pair of configurations.

**Epochs.** An epoch starts at each symbol that takes a step part, at the
first issued symbol of a frame whose N, L or B differs from the previous frame
(its preamble, or its first data symbol when the preamble was skipped), and at
a symbol whose M differs from the epoch's M. M is ``reg_sbc_avg`` (0 counts as 1, above
16 as 16) sampled in the cycle of the symbol's ``win_rgn_valid``, the cycle in
which the correlator samples it, so both units use the same M for every
region. At the first symbol of an epoch a decision made for the next symbol is
dropped. The first symbol of an epoch started by the step or by a new N, L or B
takes no schedule move. An epoch started by a new M is only known at the
strobe, after the symbol's move has been applied, so that move stays.

**Schedule moves.** The estimate of s is used when the step has been taken and
u = s - (first symbol of the epoch) is at least M - 1, so that the correlator's
average holds only symbols of the epoch. This freezes moves after a
configuration change until the average holds only new-configuration symbols.
The correction for moves made inside the averaging span is kept in two
registers, W and D, with mv(k) the move applied to symbol k:

* W = mv(first symbol of the epoch) and D = 0 when u = M - 1,
* otherwise W' = W + mv(s) - mv(s - M) and D' = D + M·mv(s+1) - W'.

D equals the sum over the averaged symbols i of the moves made between i and
s + 1, so x = M·e_g - D is M times the error relative to the schedule of s + 1.
With an ISI-free region the error is taken against the last position end at
or before L, e_g = e + (L mod B/2), and otherwise e_g = e. L mod B/2 is 8 at
B 32 with L an odd multiple of 8 and 0 in every other configuration. Position
ends lie on the B/2 grid from S - 2B, so at L 88 and B 32 the last passing
subblock ends at L - 8 or L + 8 and never at L. Taken against L, every
estimate would exceed the hysteresis and move the schedule in every symbol.
The move of symbol s + 2 is +1 when x > M·``reg_win_hyst``, -1 when
x < -M·``reg_win_hyst``, and 0 otherwise or when the estimate has no ISI-free
region. ``reg_win_hyst`` is sampled with the estimate.

**Delay spread and prefix end.** A used estimate sets the stored spread d and
the no-ISI state (its ``sbc_est_noisi``) from symbol s + 2 on. From the same
symbol it updates the held prefix-end error E with its own e:

    E' = max(e, E - 1)

A later prefix end is taken at once, and an earlier one is followed by one
sample per used estimate. Every used estimate updates E, with or without an
ISI-free region. The lock start and every symbol that takes a step part set
E to 0. E therefore never leaves the range of e, -(L + B) to 2B.

The stored spread places the window only in the ISI-free state, where it is
a channel property. E places it only in the no-ISI state. It is the distance
of the prefix end from the schedule, which a change of N, L or B leaves as it
is, because the schedule moves by the old N + L at the change. d, E and the
state are kept through every configuration change.

Requirements on the Correlator
------------------------------

Window control relies on the following behaviour of ``vz_sbc``, and bound
assertions check each point:

* exactly one estimate per region descriptor while tracking, in sequence
  order, with the descriptor's tag,
* ``sbc_est_max`` the offset of the position with the largest coefficient,
  also when no position is above the threshold,
* each estimate at least 12 cycles before the issue of the symbol two later,
* the average over the last M regions, with M sampled in the cycle of the
  region's ``win_rgn_valid``, as window control samples it.

A region that the correlator drops without an estimate leaves its record open
until the loss of lock, and the symbol two later takes no decision.

Window Placement
----------------

Only the prefix end moves the schedule. The window of a symbol starts at
S + w, where w is the window offset in samples from the scheduled prefix start.
Its target is the later of the backoff point L - backoff and the guard point g,
limited to 0 to L - (L mod B/2). The schedule can lie up to L mod B/2 late
when e_g reads 0, and the limit keeps such a window at or before the prefix
end. With d the stored spread,

    g = min(d + B/2, floor((d + L)/2))

so the window keeps B/2 from the measured ISI end, or sits in the middle of an
ISI-free run shorter than B. The backoff is ``reg_win_backoff`` sampled at the
issue. The window therefore starts at the backoff point unless that lies
closer to the ISI end than the guard, and never past the prefix end.

In the no-ISI state no ISI end is measured and no estimate moves the
schedule, so the schedule keeps whatever error it had when the state was
entered. Both points are then measured from the held prefix end L + E. The
backoff point is L + E - backoff and the guard point is the centre of a
subblock of the symbol's own B that ends there, g = L + E - B/2, so the
target is

    w_target = min(L, max(0, L + E - min(backoff, B/2)))

After a lock step E is 0 and the target is L - min(backoff, B/2). The stored
spread is not read in this state, because it depends on the L and B of the
estimate that set it.

The prefix end is held because a single estimate often reads it early and
almost never late. When an echo leaves an ISI-free run shorter than B, the
subblocks over the echo's ISI have nearly equal coefficients, and the best of
them can end anywhere up to L - B samples before the prefix end. A subblock
that ends after the prefix end correlates the body with the next symbol and
is the best one only by noise.

At the first issued symbol, at the symbol that takes the step and at the
first issued symbol of a frame with a new N, L or B, w takes the target at
once. Otherwise w moves by at most one sample per symbol towards it (see Move
Field for a symbol whose schedule moves back).

Every window starts at least N_prev + WIN_GAP groups after the start of the
previous window of the lock, N_prev being that window's length, as the FFT
requires (N + 7 is also the shortest spacing of 263 groups at N 256). Only a
symbol whose w jumps or that takes a step part can come closer. Its w is then
raised to the least offset that keeps the spacing, and when that offset lies
past L the symbol is not windowed at all, and a preamble's frame is not
demodulated (its data symbols can still be tracking-only). For example, with
N 1,024, B 16 and L 256 changing to 16, a tracking-only window at w 240
followed by a preamble that takes a step of -48 and jumps to w 0 would start
992 groups after it. The preamble needs w 39, more than its L, so it is not
windowed.

The guard matters when the backoff is about as long as the ISI-free run. With
L 8, B 8, backoff 8 and a flat channel the backoff point is the prefix start,
where a schedule one sample early already puts the window into the previous
symbol. The guard places it at 4, which leaves four samples of timing error on
either side.

Example: N 1,024, delay spread 128, backoff 32, B 16. With L 256 the window
offset is 224. When L changes to 144 the offset becomes max(112, min(136, 136))
= 136 at the new preamble, so the window starts 8 samples after the ISI end and
not 16 samples inside the ISI, and the schedule stays where the prefix end puts
it.

Example without an ISI-free region: a lock step taken at N 4,096, L 512
and B 32 leaves the schedule 7 samples ahead of the prefix, and the frames
then change to N 256, L 8 and B 8 with a backoff of 8. No estimate of the new
frames finds an ISI-free run. Their best subblock, on the 4-sample grid, ends
8 samples after the scheduled prefix end, so e = 8 and the target is
min(8, 8 + 8 - 4) = 8, one sample after the true prefix start. The target
L - B/2 = 4 would start the window 3 samples before it.

Example with an echo inside the prefix: N 256, L 32, B 8, backoff 8, a second
path 28 samples after the first, and a schedule on the true prefix, so E = 0
and the target is 28, the end of the echo's ISI. One estimate whose best
subblock starts at the prefix start reads e = -24. It lowers E to -1 and the
target to 27, and the next estimate that reads 0 restores both. The target
L + e - B/2 = 4 of that estimate alone would put the window 24 samples into
the echo's ISI, and at a frame with a new N, L or B it would be taken at once.

A descriptor carrying ``FLAG_NOISI`` was placed in the no-ISI state. Such a
symbol is windowed and demodulated like any other, and the lock is kept.

First-Window Margin
-------------------

From lock until a symbol takes its first tracking decision, the target is
held at the later of L - B and the guard point g:

    w_target' = min(w_target, max(L - B, g))

The schedule is then placed by the step alone, that is, by the prefix end of
a single estimate. Its last above-threshold subblock overlaps the prefix, so
that end is less than B late. When the measured ISI end d lies at least 3B/2
before the prefix end (d <= L - 3B/2), g is at most L - B, and a window that
starts at most at L - B starts before the true prefix end. This covers every
window placed from the step: the demodulated windows and the tracking-only
windows that take or follow the complete step. The windows placed from the
acquisition timing alone (see Tracking-Only Symbols) are not covered.

With a shorter ISI-free run the window keeps the guard, B/2 from the measured
ISI end or the middle of the run, because the estimate can also be early by up
to B/2 when the subblock across the prefix end does not pass. The two errors
together exceed such a run, and a first estimate late by more than L - g then
puts the windows past the prefix end until the first decision. With L 8, B 8
and a flat channel the window starts 4 samples into the prefix.

The limit is a window offset and not a schedule move, so the stored spread
and the reported delay spread are not biased by it. The symbol that takes
the first decision drops the limit, and from there w moves to the new target
one sample per symbol. At the default backoff of B/2 the limit moves the
window B/2 deeper into the prefix than the backoff point.

Move Field
----------

The move field of symbol q is the change of window start from the previous
issued symbol beyond the nominal spacing: the step part or schedule move
applied to q plus w(q) - w(q-1). It is 0 for the first symbol after lock. The
field is DESC_MOVE_W = 12 bits wide and carries the move exactly. The largest
move is a step part of STEP_MAX plus an offset change of at most L, which
is 256 + 1,024 = 1,280 in magnitude against the field's limit of 2,047.
A move outside the field would be saturated to -2,048 to +2,047, and a bound
assertion checks that this never happens.

Within a demodulated frame the data symbols take no step part, so their
move is at most one sample for the schedule plus one for the offset, and
never below -1, because the offset does not move back in a symbol whose
schedule moves back. Window starts within a demodulated frame are therefore
at least N + L - 1 >= N + WIN_GAP groups apart, and the spacing rule of
Window Placement never raises them. At a frame with a new
N, L or B the field carries the whole offset change, and the channel
estimator reinitializes from that preamble.

Demodulation
------------

The decision is taken per frame at the issue of its preamble. A frame is
demodulated when the lock step is complete by then, the last part taken by
the preamble itself included, and the preamble is windowed (see the spacing
rule in Window Placement). Its preamble and data symbols are then all
placed from the step, and every data symbol of the frame is windowed for
demodulation. A bound assertion checks that the data symbols of a
demodulated frame take no step part and have a move in [-1, 2].

A frame whose preamble is issued before the step is complete is not
demodulated. After a lock this is the lock frame, and also the next frame
when its preamble is issued before the first estimate arrives (the first
region is the last data symbol of the lock frame, which is every lock with
K = 1), when a step part of that preamble was deferred (see First estimate),
when the first estimate was set aside for the step bound, when the step
still has parts left for its data symbols (a step of more
than STEP_MAX), or when the preamble is skipped for the correlation order or
not windowed for the spacing. The first demodulated frame thus never starts from a preamble
windowed from the acquisition timing. No symbol of a frame that is not
demodulated is windowed, except the tracking-only symbols below, so
demodulation always starts at a preamble.

Window control pulses ``win_frame_start`` with ``win_frame_demod`` at the
issue of each preamble. A frame whose preamble the schedule skipped (the lock
frame, a frame entered before the first region is issued, and a preamble
skipped for the correlation order) is reported with ``win_frame_demod`` low
when the schedule enters it or skips the preamble. The sequencer
counts every frame reported without demodulation as skipped, so a lock
counts the lock frame as skipped, together with the frames before the first
demodulated one (one more frame for every lock with K = 1).

Tracking-Only Symbols
---------------------

A data symbol of a frame that is not demodulated is windowed for tracking
alone, while tracking, when its window start lies at least TRAIN_MARGIN
groups after the time base at its issue and one of the following holds:

* it is the first region,
* it is issued after the first region, no step part has been taken by it or
  an earlier symbol, and L > N/16 + 2B,
* the lock step is complete at its issue, its own last part included.

The first two are placed from the acquisition timing. The symbol after a
tracking-only window of the second kind can take the lock step. While the
acquisition error lies within the first region's widening, the step moves
that symbol back by less than N/16 + 2B, and the prefix condition then keeps
its window at least N + WIN_GAP groups after the tracking-only one. A larger
acquisition error is caught by the spacing rule of Window Placement. The first region itself is never followed by the step. A
symbol of the third kind is placed from the complete step, and no later
symbol takes a step part.

A lock therefore has a tracking-only window placed from the step whenever a
data symbol of a frame that is not demodulated is issued at or after the
symbol that completes the step. This holds for every prefix when the first
region is data symbol K - 2 or earlier, or the last data symbol of the lock
frame. When the first region is data symbol K - 1 of the lock frame, the
next preamble completes the step and starts demodulation, so the lock frame
holds no data symbol after the step. With L <= N/16 + 2B the symbols before the
step cannot be windowed either, because the step on the next
preamble could move that preamble's window closer than N + WIN_GAP groups to
it,
and the first region's own window has usually passed at its issue. The
channel estimator then receives no tracking-only window, and its trackers
start from a zero rate.

The channel estimator uses these windows to measure the rate of the timing
slope between them and the first demodulated preamble, and emits nothing for
them. The descriptor carries ``FLAG_TRAIN``, the move field is formed as for
any other symbol, and the window is forwarded like any other, so it adds no
FFT stall. The report half carries ``FLAG_TRAIN`` and ``win_rpt_demod`` low,
and the frame still counts as skipped. ``SYM_IN`` counts these windows,
``SYM_OUT`` does not.

DC Windows
----------

Window control reports to the input stage each window that its DC removal
can measure over. ``win_dcw_valid`` pulses in the cycle of a symbol's
``win_rgn_valid`` when the symbol is windowed, for demodulation or for
tracking alone, and the lock step is complete at its issue, its own last
part included. These are the windows of demodulated frames and the
tracking-only windows of the third kind (section Tracking-Only Symbols). The
first region and the windows placed from the acquisition timing give no
event. The table gives the fields.

=================  ===========================================================
Field              Value
=================  ===========================================================
win_dcw_sched      S, the scheduled prefix start after the symbol's own move
win_dcw_start      S + w, the window start after the spacing rule
win_dcw_ncode      N code of the symbol's frame
win_dcw_pre        1 when the symbol is a preamble
=================  ===========================================================

The symbol is issued ISSUE_LEAD groups before S and w is not negative, so
the event leads its window start by at least 64 groups of the TD bus time
base, and a bound assertion checks this. Events come in sequence order, and
the NCO increment is constant over every reported window (section FFT
Forwarding).

FFT Forwarding
--------------

Window control decides at slot 0 of each four-cycle frame what it pushes in
that frame's slots. The FFT input follows the TD bus by two cycles.

===========================================  =========================================
State at slot 0                              Pushes in the frame
===========================================  =========================================
no window open, no start                     bubble on every slot below NUM_ANT
window start (group time at or after start)  the group, ``win_sos`` on slot 0
window open, group released                  the group (``win_valid``)
window open, no group released               nothing (the FFT holds)
window aborted                               a zero group on every slot below NUM_ANT
===========================================  =========================================

A window is N groups, N·NUM_ANT valid pushes. ``win_desc`` carries the
descriptor from ``win_sos`` to the next window start.

When ``seq_lock`` falls while a window is open, the window is completed with
zero groups, one per four-cycle frame regardless of the input, then bubbles
resume. From the first zero group on, ``win_desc`` has ``FLAG_ABORT`` set, so a
consumer that registers the descriptor at ``win_sos`` must OR the flag over the
window's pushes. A window that was issued but had not started is cancelled.

``win_sym_bound`` pulses, while tracking, two cycles after the TD bus carries
slot 0 of the first released group at or after the end of each issued symbol's
window position (S + w + N), windowed or not. The NCO increment therefore changes in
the gap between two windows, which is at least L - 2 groups.

Report Half
-----------

Every issued symbol gets exactly one report half, in sequence order. The table
gives its fields.

================  ================================================================
Field             Value
================  ================================================================
win_rpt_desc      the issued descriptor, with FLAG_NOISI when the symbol's own
                  estimate has no ISI-free region, or FLAG_ABORT (see below)
win_rpt_timing    w, the window start relative to the scheduled prefix start
win_rpt_spread    d, or L when the estimate has no ISI-free region
win_rpt_demod     the symbol was windowed for demodulation (low for FLAG_TRAIN)
================  ================================================================

A report follows its estimate by nine cycles. When ``seq_lock`` falls, every
issued symbol whose estimate has not arrived is reported with ``FLAG_ABORT``,
timing w, spread 0, and ``win_rpt_demod`` low for a cancelled window.
Estimates that arrive after the fall are ignored.

Reset
-----

``rst_n`` clears the schedule, the open records, the sequence count and the
FFT stream state. The outputs are low in reset and bubbles start in the first
frame after it.
