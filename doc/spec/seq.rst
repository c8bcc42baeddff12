Sequencer
=========

``vz_seq`` holds the lock state of the receiver, counts frames, and decides
when the pending configuration of the register block becomes active. It owns
one application point per frame in time-base units and issues the tag of every
configuration it applies. Window control (``vz_win``) owns the symbol schedule
and reports each frame's preamble position to the sequencer, so the two units
agree on frame boundaries without further handshakes.

Ports
-----

The table lists the ports other than ``clk`` and ``rst_n`` (the receive-path
reset).

===================  =========  ====  ===============================================
Port                 Width      Dir   Meaning
===================  =========  ====  ===============================================
in_td_valid          1          in    TD bus group present
in_td_slot           2          in    TD bus slot
in_td_time           32         in    time base of the group
in_ovf               NUM_ANT    in    input overflow, any bit ends the lock
in_lop               1          in    loss of input power, ends the lock
reg_rx_enable        1          in    receiver enable
reg_lol_count        4          in    missed preambles in a row that end the lock
reg_act_cfg          CFG_W      in    active configuration (N, L, K used)
reg_act_tag          TAG_W      in    tag of the active configuration
reg_pend_valid       1          in    a commit is pending
reg_pend_cfg         CFG_W      in    pending configuration (not used)
reg_pend_frame       16         in    target frame of the pending commit
reg_pend_now         1          in    pending commit is flagged immediate
acq_found            1          in    preamble found (taken in search only)
acq_pre_time         32         in    first prefix sample of the found preamble
acq_chk_valid        1          in    preamble check result present
acq_chk_ok           1          in    preamble confirmed (0 = missed)
win_frame_valid      1          in    next preamble position reported
win_frame_pre        32         in    scheduled prefix start of the next preamble
win_frame_start      1          in    window control entered a frame
win_frame_demod      1          in    that frame is demodulated
seq_search           1          out   searching (includes the four lock cycles)
seq_search_start     1          out   pulse, the search (re)starts
seq_lock             1          out   tracking
seq_demod            1          out   the current frame is demodulated
seq_apply            1          out   pulse, pending becomes active
seq_apply_late       1          out   with seq_apply, the target frame had passed
seq_tag              TAG_W      out   tag being issued with seq_apply, else active tag
seq_frame            16         out   current frame number
seq_frame_go         1          out   pulse, application point of a tracked frame done
seq_lock_acq         1          out   pulse, lock declared
seq_lock_lost        1          out   pulse, lock ended
seq_pre_miss         1          out   pulse, a scheduled preamble was missed
seq_frame_skip       1          out   pulse, a tracked frame is not demodulated
===================  =========  ====  ===============================================

``seq_apply``, ``seq_apply_late`` and ``seq_tag`` are combinational from the
sequencer's registers and ``reg_pend_*``, so the register block copies exactly
the pending word that was compared. All other outputs are registered.

Lock States
-----------

The sequencer is idle, searching or tracking. The table gives the transitions.

==========  ==================================================  ===========================
From        Condition                                           To, outputs
==========  ==================================================  ===========================
idle        ``reg_rx_enable`` rises                             search, ``seq_search_start``
search      ``reg_rx_enable`` low                               idle, frame timing dropped
search      ``acq_found``, no restart in the last 4 cycles      4 cycles, then tracking,
                                                                ``seq_lock_acq``
search      a configuration applied, or an input overflow       search, ``seq_search_start``
tracking    ``reg_rx_enable`` low                               idle, ``seq_lock_lost``
tracking    missed preambles in a row reach the limit,          search, ``seq_lock_lost``,
            any ``in_ovf`` bit, or ``in_lop``                   ``seq_search_start``
==========  ==================================================  ===========================

The enable is compared with its value of the previous cycle, and that value is
cleared by reset, so an enable that is already high after a receive-path reset
starts a search. A missed preamble is ``acq_chk_valid`` with ``acq_chk_ok`` low
while tracking. A confirmed preamble clears the count. The limit is
``reg_lol_count``, where 0 counts as 1. An ``acq_found`` within four cycles of a
search restart is ignored, because it belongs to the abandoned search.

Frame Count and Frame Timing
----------------------------

The frame counter ``seq_frame`` is reset to 0 and advances by one at every
application point. The sequencer keeps the scheduled prefix start of the next
preamble, ``next_pre``. While tracking, ``next_pre`` is the value of the last
``win_frame_valid``, and an application point is only taken after such a
report. After an application point the sequencer adds the frame length of the
active configuration, (K+1)(N+L) groups, to ``next_pre`` five cycles later,
when the configuration applied at that point is already active. This value is
replaced by the next report while tracking and is used as it stands in search,
so the frame count keeps running from the time base after a loss of lock. The
frame timing is valid from the first lock until reset or until the receiver is
disabled.

Lock is declared five cycles after ``acq_found``, when ``seq_lock_acq`` and
``seq_lock`` rise together. The found preamble starts
the lock frame, whose number is

* the current frame number if the frame timing is valid and the found preamble
  lies less than half a frame length from the preamble of the current frame,
* the current frame number plus one otherwise.

A short loss of lock therefore keeps the frame numbers of the transmitter.
After reset the first lock frame is frame 1. At lock, ``next_pre`` is set to
the found position plus one frame length, and the lock frame itself is counted
as skipped (window control reports it with ``win_frame_start`` and
``win_frame_demod`` low).

Window control reports every tracked frame once with ``win_frame_start``, at
the issue of its preamble, or when its schedule enters a frame whose preamble
it skips. Once it has issued the first region of a lock, it reports the next
preamble position with ``win_frame_valid`` before the time base reaches that
position minus 80, so the report precedes the application point.
``seq_demod`` follows ``win_frame_demod`` at every ``win_frame_start`` while
tracking and is low otherwise. ``seq_frame_skip`` pulses for every frame start without demodulation while tracking. A lock
therefore counts the lock frame and every following frame up to the first
one whose preamble is issued and windowed with the lock step complete
(``doc/spec/win.rst``, Demodulation). This is one more frame for every lock
with K = 1.

Application Point
-----------------

The application point of the frame whose preamble starts at ``next_pre`` is
the time base ``next_pre - 80``, which is 2·32 groups for the largest region
margin plus a 16-group pipeline allowance. It is taken in the evaluation cycle,
which is two cycles after slot 0 of the first released group with a time base
at or after that value (positions compare as signed differences modulo 2^32).
In that cycle the frame counter advances to f = ``seq_frame`` + 1, and the
pending configuration as it stands in that cycle is compared. The table gives
the outcome.

======================================  ==========================================
Pending commit in the evaluation cycle  Outcome
======================================  ==========================================
none                                    nothing applied
immediate                               applied, not late
target frame = f                        applied, not late
target frame before f                   applied, late
target frame after f                    kept pending
======================================  ==========================================

Frame numbers compare as signed 16-bit differences. A commit that becomes
visible after the evaluation cycle of its target frame is applied at the next
application point with the late flag. When tracking, ``seq_frame_go`` pulses
one cycle after every application point, and window control waits for it
before it takes the configuration of the new frame, so the preamble descriptor
of frame f carries the configuration and the tag that were active after f's
application point. After an application of any kind, pending commits are not
compared for three cycles, while the register block clears its pending flag.

Commits While Not Tracking
--------------------------

While searching, the sequencer applies a pending configuration at once and
restarts the search when

* no frame timing is known (no lock since reset, since the receiver was
  enabled, or since a receive-path reset),
* the commit is immediate,
* the target frame has already passed, that is, it is not after
  ``seq_frame`` (flagged late).

A commit for a later frame waits in search for the application point of that
frame, which the frame count reaches from the time base, and is applied there
with a search restart. A configuration change can therefore never be stranded
in search. For example, N 1,024 to 2,048 committed for frame 100 with lock
lost in frame 98 is applied at frame 100's application point even though no
preamble is found at the old lag, and the search continues at the new lag.

In the idle state a pending commit is applied at once, not late.

A receive-path reset clears the frame timing and keeps the pending commit in
the register block. It is then applied at once after the reset, in the idle
state or in search, before reacquisition, because its target frame can no
longer be placed. This
is a deliberate choice: waiting for a lock could strand a commit that changes
N, which is the case the rule above exists for.

Tags
----

The register block holds the tag and increments it on ``seq_apply``. While
``seq_apply`` is high, ``seq_tag`` is ``reg_act_tag`` + 1 modulo 16, the tag
being issued. Otherwise it equals ``reg_act_tag``. Window control writes the
tag of the frame into every descriptor of the frame.

Reset
-----

``rst_n`` resets the lock state to idle, the frame count to 0 and the frame
timing to invalid. No pending commit is lost, because it is held by the
register block. No output pulses while reset is asserted.
