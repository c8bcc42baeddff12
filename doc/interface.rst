======================================
Vicenza-OFDMRX Interface Specification
======================================

.. sectnum::

Overview
========

Vicenza-OFDMRX is an OFDM inner receiver with one clock, ``clk``, at 384 MHz.
It takes time-domain samples from up to four antennas, delivers soft bits on
one AXI4-Stream port and per-symbol reports on a second, and is controlled
through an APB4 completer with one interrupt line. Two builds are made from the
same RTL. The table lists them.

=======  =========  ===========  ============================
Build    NUM_ANT    LOG2_NMAX    Largest FFT size
=======  =========  ===========  ============================
large    4          12           4,096
small    2          11           2,048
=======  =========  ===========  ============================

Everything on this page holds for both builds unless a build is named.

Ports
=====

Clock and Reset
---------------

The table lists the clock and reset ports.

=========  =====  ====  ==============================================================
Port       Width  Dir   Meaning
=========  =====  ====  ==============================================================
clk        1      in    clock of every port, 384 MHz
rst_n      1      in    reset, active low, asserted asynchronously, released
                        through a two-stage synchronizer
=========  =====  ====  ==============================================================

Front-End Samples
-----------------

The sample inputs are a valid-only bus per antenna. A sample is taken in every
cycle in which its ``adc_valid`` bit is high. Each antenna delivers at most one
sample every four cycles, and the bus cannot be stalled. Antenna a uses bit a
of ``adc_valid`` and bits 16a+15 to 16a of ``adc_i`` and ``adc_q``. The table
lists the ports.

=========  ==============  ====  ==================================================
Port       Width           Dir   Meaning
=========  ==============  ====  ==================================================
adc_valid  NUM_ANT         in    sample present, one bit per antenna
adc_i      16·NUM_ANT      in    in-phase samples, two's complement
adc_q      16·NUM_ANT      in    quadrature samples, two's complement
=========  ==============  ====  ==================================================

Samples that arrive while the receive path is in reset are discarded.

Soft-Bit Stream
---------------

The soft-bit port is an AXI4-Stream transmitter with backpressure. TLAST ends
every symbol. The table lists the ports.

=========  =====  ====  ==================================================
Port       Width  Dir   Meaning
=========  =====  ====  ==================================================
sb_tvalid  1      out   TVALID
sb_tready  1      in    TREADY
sb_tdata   64     out   soft bits of one data subcarrier
sb_tuser   48     out   symbol, subcarrier, CSI, tag and flags
sb_tlast   1      out   last beat of a symbol
=========  =====  ====  ==================================================

Report Stream
-------------

The report port is an AXI4-Stream transmitter with backpressure. TLAST ends
every report. The table lists the ports.

=========  =====  ====  ==================================================
Port       Width  Dir   Meaning
=========  =====  ====  ==================================================
rp_tvalid  1      out   TVALID
rp_tready  1      in    TREADY
rp_tdata   64     out   report word
rp_tuser   1      out   abort flag
rp_tlast   1      out   last word of a report
=========  =====  ====  ==================================================

Both streams hold TVALID low while the receive path is in reset.

Control Port and Interrupt
--------------------------

The control port is an APB4 completer on ``clk``. The table lists the ports.

===========  =====  ====  ==================================================
Port         Width  Dir   Meaning
===========  =====  ====  ==================================================
apb_psel     1      in    PSEL
apb_penable  1      in    PENABLE
apb_pwrite   1      in    PWRITE
apb_paddr    12     in    PADDR, byte address
apb_pwdata   32     in    PWDATA
apb_pstrb    4      in    PSTRB, byte lane enables of a write
apb_pprot    3      in    PPROT, ignored
apb_prdata   32     out   PRDATA
apb_pready   1      out   PREADY
apb_pslverr  1      out   PSLVERR
irq          1      out   interrupt, level, active high
===========  =====  ====  ==================================================

.. include:: interface_streams.rst

Clock and Resets
================

The design has one clock domain. ``rst_n`` resets everything. It is asserted
asynchronously and released through a two-stage synchronizer, so the register
block leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises,
and the receive path two edges after that.

The soft reset (CTRL.SOFT_RESET) resets the receive path alone, once both
streams have closed out. The registers, the active and pending configuration,
the statistics, the interrupt status and the control port keep their state and
keep working through it. Section "Soft Reset" gives the sequence.

No port accepts a transfer while the logic behind it is in reset. Samples are
discarded, both streams hold TVALID low, and the control port holds PREADY low.

Control Port
============

Transfers
---------

The control port follows APB4 with 32-bit data. Transfers complete without wait
states: PREADY is high in the ACCESS cycle that follows a SETUP cycle. The
exception is the first transfer after a reset, described under "Access Around
Resets".

A read returns the register as it stands at the end of its SETUP cycle, so it
reflects every transfer that completed before. A write takes effect at the
clock edge that ends its ACCESS cycle and is visible to the next transfer.
PSTRB selects the byte lanes of a write; bits in lanes whose strobe is low are
left unchanged. PSTRB must be zero during a read. PPROT is ignored, so every
register answers every protection type alike.

PADDR[1:0] must be zero. Reserved bits read as zero and ignore writes. A write
to a read-only register is ignored and completes without error. A write-only
register reads as zero.

Errors
------

PSLVERR is asserted with PREADY, and a transfer answered with PSLVERR has no
effect. The table lists the cases.

=====================================================  =================
Transfer                                               Access
=====================================================  =================
any offset that is not in the register map             read and write
PADDR[1:0] not zero                                    read and write
a per-antenna word of an antenna at or above NUM_ANT   read and write
SBC_AVG with lane 0 strobed and a value of 0 or 17-31  write
COMMIT with PSTRB other than 1111                      write
=====================================================  =================

Access Around Resets
--------------------

While the register block is in reset (``rst_n`` low, and for two edges after it
rises) PREADY and PSLVERR are low. A transfer in progress when ``rst_n`` falls
is abandoned without effect, and the requester must start it again. A transfer
whose SETUP cycle falls inside the reset is held with PREADY low, and it
completes in the second cycle after the block leaves reset (one wait state).
A held write takes effect when it completes, and a held read returns the
reset values. A transfer whose SETUP cycle is the first cycle after
the block leaves reset completes without a wait state, and a write there takes
effect.

The soft reset does not touch the control port. Every transfer during a soft
reset and in the first cycle after the receive path leaves reset completes
without wait state and with the normal effect. While the receive path is in
reset, the STATUS fields taken from the sequencer read their reset values.

Register Map
============

Summary
-------

Offsets are byte offsets from the block's base address. Access types are RW
(read and write), RO (read only), WO (write only, reads zero), W1C (write one
to clear) and A (an action on write, reads zero). The table lists the map.

========  ===============  ======  ==============  ==========================================
Offset    Name             Access  Reset           Content
========  ===============  ======  ==============  ==========================================
0x000     ID               RO      build           identification and build
0x004     CTRL             RW      0x00000000      receiver enable and soft reset
0x008     STATUS           RO      see below       receiver state
0x00C     CFG_STATUS       RO      0x00000000      configuration state
0x010     SHD_CFG0         RW      0x01010102      shadow N, B, D, modulation
0x014     SHD_CFG1         RW      0x00100020      shadow L, K
0x018     COMMIT           A       0x00000000      commit the shadow set
0x020     ACT_CFG0         RO      0x01010102      active N, B, D, modulation
0x024     ACT_CFG1         RO      0x00100020      active L, K
0x028     PEND_CFG0        RO      0x01010102      pending N, B, D, modulation
0x02C     PEND_CFG1        RO      0x00100020      pending L, K
0x030     NCO_INC          RO      0x00000000      NCO increment in force
0x040+4a  IN_PWR(a)        RO      0x00000000      power of antenna a < NUM_ANT
0x080     ANT_EN           RW      all ones        enabled antennas
0x084     DC_SHIFT         RW      0x0000000E      DC-removal shift
0x088     PWR_LEN          RW      0x0000000A      power window, log2 groups
0x08C     LOP_LEVEL        RW      0x00000010      loss-of-power level
0x090     CFO_SHIFT        RW      0x00000004      CFO loop gain shift
0x094     ACQ_THRESH       RW      0x00004000      acquisition threshold Ta
0x098     ACQ_PLATEAU      RW      0x00000010      acquisition plateau length
0x09C     SBC_THRESH       RW      0x0000F0A4      correlator threshold T²
0x0A0     SBC_AVG          RW      0x00000004      moving-average length M
0x0A4     WIN_BACKOFF      RW      0x00000008      window backoff
0x0A8     WIN_HYST         RW      0x00000002      schedule-move hysteresis
0x0AC     CE_TF_SHIFT      RW      0x00000001      channel time-filter shift
0x0B0     CE_NOISE_FLOOR   RW      0x00000010      noise-variance floor
0x0B4     LLR_SCALE        RW      0x00000010      soft-bit scale
0x0B8     OUT_MODE         RW      0x00000000      soft bits or symbol mode
0x0BC     LOL_COUNT        RW      0x00000003      missed preambles before loss of lock
0x0C8     SBC_MODE         RW      0x00000001      correlator threshold mode
0x0C0     IRQ_STATUS       W1C     0x00000000      sticky event status
0x0C4     IRQ_ENABLE       RW      0x00000000      interrupt enable per event
0x0D0     STAT_CTRL        A       0x00000000      clear all counters
0x100+4e  STAT_EVENT(e)    RO      0x00000000      count of event e (0 to 15)
0x140+4a  STAT_CLIP(a)     RO      0x00000000      clipped samples of antenna a < NUM_ANT
0x160+4a  STAT_OVF(a)      RO      0x00000000      lost samples of antenna a < NUM_ANT
========  ===============  ======  ==============  ==========================================

Every other offset, and the per-antenna words of antennas at or above NUM_ANT
(IN_PWR, STAT_CLIP and STAT_OVF words 2 and 3 in the small build), answer
with PSLVERR.

Identification and Control
--------------------------

ID reads a constant that identifies the block and the build, with the fields in
the table. REV holds the release, its major number in bits 7:4 and its minor
number in bits 3:0.

======  =========  ====================================================
Bits    Field      Value
======  =========  ====================================================
7:0     REV        0x10 (release 1.0)
11:8    ANT        NUM_ANT (4 or 2)
15:12   LOG2_NMAX  12 or 11
31:16   MAGIC      0x565A
======  =========  ====================================================

CTRL holds the two control bits in the table.

======  ==========  ======  ==========================================================
Bits    Field       Reset   Meaning
======  ==========  ======  ==========================================================
0       RX_ENABLE   0       the sequencer may search and track
1       SOFT_RESET  0       request, and then hold, the soft reset of the receive path
======  ==========  ======  ==========================================================

Status
------

STATUS shows the receiver state, with the fields in the table. Every field
except SRST_DONE and TAG is the live output of the sequencer.

======  ==========  ==========================================================
Bits    Field       Meaning
======  ==========  ==========================================================
0       SEARCH      the receiver searches for a preamble
1       LOCK        the receiver tracks
2       DEMOD       symbols are demodulated
3       SRST_DONE   the receive path is in reset (``rx_rst_n`` low)
7:4     TAG         the active tag (the tag being issued in the cycle of an
                    application), also while the receive path is in reset
31:16   FRAME       the frame number of the sequencer
======  ==========  ==========================================================

Its reset value is 0x00000008 while the receive path is still in reset and
then that of the sequencer's reset state. During a soft reset TAG keeps the
active tag.

CFG_STATUS shows the configuration state, with the fields in the table.

======  ==========  ======  ==========================================================
Bits    Field       Reset   Meaning
======  ==========  ======  ==========================================================
0       PEND_VALID  0       a pending set waits for its application point
1       PEND_NOW    0       the pending set was committed with IMMEDIATE
2       LATE        0       the last application was late
3       ILLEGAL     0       the last commit was rejected
4       ERR_N       0       last commit: N above the build's maximum or code 5 to 7
5       ERR_CODE    0       last commit: B, D or modulation code illegal
6       ERR_L       0       last commit: L below B or above N/4
7       ERR_K       0       last commit: K = 0
11:8    ACT_TAG     0       tag of the active set
31:16   PEND_FRAME  0       target frame of the pending set
======  ==========  ======  ==========================================================

With PEND_VALID 0, PEND_NOW and PEND_FRAME hold the values of the last legal
commit, or their reset values before the first.

Configuration Words
-------------------

SHD_CFG0, ACT_CFG0 and PEND_CFG0 share one layout, and so do SHD_CFG1, ACT_CFG1
and PEND_CFG1. The codes are those of the frame-format table of the receiver
specification (N code log2(N) - 8, L code L/8, B code 0 to 2 for 8, 16, 32, D
code 0 to 2 for 6, 12, 24, modulation code bits/2 - 1). The table lists the
fields.

========  ======  ======  ======  ==============================================
Word      Bits    Field   Reset   Meaning
========  ======  ======  ======  ==============================================
CFG0      2:0     N       2       FFT size code (1,024)
CFG0      9:8     B       1       subblock size code (16)
CFG0      17:16   D       1       pilot spacing code (12)
CFG0      26:24   MOD     1       modulation code (16-QAM)
CFG1      7:0     L       32      prefix length code (256)
CFG1      23:16   K       16      data symbols per frame
========  ======  ======  ======  ==============================================

The shadow words hold any value written, legal or not. The active and pending
words are read only and always hold a legal set. With PEND_VALID 0 the pending
words hold the set of the last legal commit, or their reset values before the
first.

COMMIT is an action register with the fields in the table. It needs PSTRB 1111.

======  ==========  ==========================================================
Bits    Field       Meaning
======  ==========  ==========================================================
15:0    FRAME       frame at which the set is to apply
16      IMMEDIATE   apply at the next application point, whatever the frame
======  ==========  ==========================================================

Measurements
------------

NCO_INC reads the NCO increment in force (signed, units of 2^-32 cycles per
sample). IN_PWR(a) reads the power measurement of antenna a, as last delivered
by the input stage. All antennas are updated together each time the input
stage completes a power window of 2^PWR_LEN groups. The input-stage section of
the receiver specification defines the scale.

Parameters
----------

Each parameter word holds one field at bit 0. The receiver units sample them as
their own sections of the receiver specification define (for example the
correlator threshold at a region boundary, and the antenna enable on entering
search). The table lists the fields.

==============  ======  ============  ===========================================================
Register        Bits    Reset         Meaning
==============  ======  ============  ===========================================================
ANT_EN          a       all ones      bit a enables antenna a (NUM_ANT bits)
DC_SHIFT        3:0     14            DC-removal shift k, 0 turns the removal off
PWR_LEN         3:0     10            power window of 2^PWR_LEN groups
LOP_LEVEL       15:0    16            loss of power below LOP_LEVEL·256, 0 turns it off
CFO_SHIFT       3:0     4             right shift of the fractional CFO into the NCO loop
ACQ_THRESH      15:0    0x4000        Ta in Q0.16 (0.25)
ACQ_PLATEAU     11:0    16            groups the plateau must hold
SBC_THRESH      15:0    0xF0A4        T² in Q0.16 (0.94), in mode 1 relative to the plateau reference
SBC_AVG         4:0     4             moving-average length M, 1 to 16
WIN_BACKOFF     9:0     8             window backoff in samples
WIN_HYST        7:0     2             hysteresis of schedule moves in samples
CE_TF_SHIFT     2:0     1             time-filter weight 2^-k, 0 replaces
CE_NOISE_FLOOR  15:0    16            floor of the noise-variance estimate
LLR_SCALE       7:0     0x10          soft-bit scale
OUT_MODE        0       0             0 soft bits, 1 symbol mode (y and G)
LOL_COUNT       3:0     3             missed preambles in a row before loss of lock
SBC_MODE        0       1             1 tests against T² times the reference coefficient, 0 against T²
==============  ======  ============  ===========================================================

DC_SHIFT sets a DC-removal time constant of 2^(k-8) FFT lengths of the active
N while the receiver tracks, so one value serves every configuration and the
corner stays near 2^(8-k)/(2π) subcarrier spacings (0.0025 at the reset
value). The input stage adds log2 N - 8 to k itself. While the receiver does
not track, the removal uses min(k, 6) in place of k, a time constant of
2^(min(k, 6)-8) FFT lengths, so that an offset settles before acquisition
can lock on it. From 12 on the removal takes no per-sample step in lock. It
measures the residual over every FFT window placed after the lock step and
corrects the estimate once per window, the first window whole and later
ones as a running mean that reaches this time constant once its weight sum
has settled (input stage specification, Window removal). The signal next to
DC therefore no longer enters the estimate. With 1 to 11 it
steps up after lock one shift at a time, each held for its own time
constant, and reaches k after (2^k - 2^min(k, 6))/256 FFT lengths. The protection against a lock on a settling
offset is required for ACQ_THRESH above the search ceiling e^-2 = 0.1353 (0x22A6
or more). A single step is held below the threshold by the search gear, and
a pulse, a finite rise, a ramp or two steps in a row are rejected by the
acquisition's DC run test, which is not formed while DC_SHIFT is 0. A pulse
near the noise level on one or two antennas can still pass it at ACQ_THRESH
up to 0x2666 (known issues). Noise alone can exceed the threshold at N 256
with one or two antennas below 0x3333, which no DC test prevents.
Writing 0 clears the
DC estimate of every antenna, and the removal starts again from zero when a
non-zero value is written. After a change of DC_SHIFT or of the active N,
after a reset or soft reset, and after a change of ANT_EN taken at a search
start, acquisition finds no preamble for 2N groups while the estimate
settles.

SBC_AVG accepts 1 to 16. A write of 0 or 17 to 31 (with lane 0 strobed) is
answered with PSLVERR and leaves the register unchanged.

Configuration
=============

Shadow, Pending and Active Sets
-------------------------------

The configuration set (N, L, B, D, modulation, K) exists three times. Software
writes the shadow set. A write to COMMIT checks the shadow set against the
build and, when it is legal, copies it into the pending set together with the
target frame and the IMMEDIATE bit. The sequencer later applies the pending set
at an application point: the pending set becomes the active set, the active
tag is incremented and the pending set is cleared. The receiver processes every
symbol with the active set and tags the symbol with the active tag. After a
reset the active set holds the defaults of the table in "Configuration Words",
the tag is 0 and no set is pending.

A second legal commit before the application point replaces the pending set,
its frame and its IMMEDIATE bit. Writes to the shadow words after a commit do
not change the pending set.

Commit Check
------------

A commit is legal when every rule of the table holds. The rules are those of
the frame-format table, checked against the build.

========================================  ==========================
Rule                                      Cause bit when broken
========================================  ==========================
N ≤ 2^LOG2_NMAX (N code ≤ LOG2_NMAX - 8)  ERR_N
B, D and modulation codes legal           ERR_CODE
B ≤ L ≤ N/4                               ERR_L
K ≥ 1                                     ERR_K
========================================  ==========================

ERR_L is only evaluated when the N and B codes are legal. An illegal commit
leaves the pending set unchanged, sets CFG_STATUS.ILLEGAL and the cause bits of
every broken rule, and raises event CFG_ILLEGAL (counted and latched in
IRQ_STATUS) at the end of its ACCESS cycle. A legal commit clears ILLEGAL and
the cause bits. A COMMIT write with a partial PSTRB is refused with PSLVERR and
changes nothing, not even ILLEGAL.

Application Point and Late Commits
----------------------------------

The sequencer specification, section "Configuration Application Point", defines
where the application point of each frame lies, when a set is applied, and when
an application is late (the application point of the target frame has passed,
so the set applies at the next one). The register block records the outcome:
each application sets CFG_STATUS.LATE to whether it was late, raises event
CFG_APPLY and, when late, event CFG_LATE.

On the register side the rule for a commit that meets an application is as
follows. The application copies the pending set that is present in the cycle of
the application. A commit whose ACCESS cycle is that same cycle does not take
part in it: the set it commits becomes the new pending set and waits for a
later application point. An illegal commit in that cycle does not stop the
application.

Soft Reset
==========

The soft reset resets the receive path between configured states without
touching the control state. Software runs it as follows.

1. Write CTRL.SOFT_RESET = 1. Both streams complete the beat they present,
   close the open symbol or report with a final beat that carries TLAST and the
   abort flag, and then go quiet.
2. Poll STATUS.SRST_DONE until it reads 1. The receive path is then held in
   reset. Since the streams wait for TREADY, the reset takes effect only once
   the downstream accepts the closing beats.
3. Write CTRL.SOFT_RESET = 0. The hold falls at the clock edge that ends this
   write's ACCESS cycle, and the receive path leaves reset (``rx_rst_n`` rises)
   at the second edge after it. SRST_DONE reads 0 from then on.

The receive path keeps running while the request is out, and both streams go
on buffering symbols and reports under their normal rules. Only the ports stop.

Clearing SOFT_RESET before SRST_DONE reads 1 withdraws the request. The receive
path is then not reset, but a stream may already have closed its current
packet with the abort flag. Each stream completes its close-out and resumes
with the next symbol or report it holds. The rest of a cut symbol or report
is never delivered, and every other symbol and report is delivered in order.
A symbol or report dropped for lack of room while the request was out is
flagged and counted as in normal operation (section "Statistics").

While the receive path is in reset the register map stays fully accessible,
counters and status bits hold (the receive path raises no events), and a
pending set waits and is applied after the reset under the normal rules.
RX_ENABLE keeps its value.

Statistics
==========

Every event of the table in section "Interrupt" has a 32-bit counter
(STAT_EVENT(e)), and every antenna has a clip counter (STAT_CLIP(a)) and an
input-overflow counter (STAT_OVF(a)). A counter adds one for every cycle in
which its event is asserted and stops at 0xFFFFFFFF. Events OVF and CLIP count
cycles in which any antenna lost or clipped a sample, so they can be lower than
the sum of the per-antenna counters. An event in cycle t is included in a read
whose SETUP cycle is t+1 or later.

Writing STAT_CTRL with bit 0 set and lane 0 strobed clears every counter at the
end of the ACCESS cycle. An event asserted in that same cycle is not lost: its
counter reads 1 after the clear. Other words written to STAT_CTRL have no
effect.

Interrupt
=========

IRQ_STATUS has one sticky bit per event, set at the end of every cycle in which
the event is asserted, whatever IRQ_ENABLE holds. Writing 1 to a bit (in a
strobed lane) clears it at the end of the ACCESS cycle. When an event sets a
bit in the same cycle in which a write clears it, the bit stays set. The table
lists the events. The bit number is also the index of STAT_EVENT.

===  ============  ======================================================
Bit  Event         Asserted for
===  ============  ======================================================
0    SYM_IN        every symbol window pushed into the FFT
1    SYM_OUT       every symbol delivered on the soft-bit stream
2    FFT_SAT       every symbol in which the FFT saturated
3    NOISI         every estimate with no ISI-free region
4    PRE_MISS      every expected preamble not found while locked
5    LOCK_ACQ      every lock
6    LOCK_LOST     every loss of lock
7    FRAME_SKIP    every frame tracked but not demodulated after lock
8    CFG_APPLY     every application of a pending set
9    CFG_LATE      every late application
10   CFG_ILLEGAL   every rejected commit
11   OB_DROP       every symbol dropped by the output buffer
12   RP_DROP       every report dropped
13   LOP           each cycle with loss of input power
14   OVF           each cycle in which an antenna lost a sample
15   CLIP          each cycle in which an antenna clipped
===  ============  ======================================================

``irq`` is a registered level: it is high while any bit is set in both
IRQ_STATUS and IRQ_ENABLE, and it follows them one clock edge later. For an
event in cycle t, ``irq`` is high from cycle t+2. After a W1C or an IRQ_ENABLE
write whose ACCESS cycle is t, ``irq`` shows the new state from cycle t+2.

Requests That Meet
==================

The table collects the outcome wherever two requests can meet on one register
or resource in one cycle. Two APB transfers never meet, because the port
serves one transfer at a time.

==========================================  ============================================
Requests in one cycle                       Outcome
==========================================  ============================================
W1C of an IRQ_STATUS bit and its event      the bit stays set
STAT_CTRL clear and an event                the event's counter reads 1
Commit and application                      the application takes the old pending set,
                                            the commit becomes the new pending set
Illegal commit and application              the application goes ahead, ILLEGAL is set
Write of SOFT_RESET = 0 and both streams    no reset, the request is withdrawn
turning quiet
Write of SOFT_RESET = 1 and both streams    the hold rises one edge after the write,
already quiet                               because it needs the request one cycle old
``in_pwr_valid`` and a read of IN_PWR       the read returns the value before the
                                            update when its SETUP cycle is that cycle
==========================================  ============================================
