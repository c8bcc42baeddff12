DFT-Domain Interpolation
========================

Release 1.1 adds a second frequency interpolation to ``vz_chest``. It
estimates the channel impulse response from the grid of one symbol, keeps the
taps that the measured delay spread covers, and transforms them back to every
used subcarrier. The cubic path of the channel estimator is unchanged. It
still serves pilots, preambles, the trackers, the noise estimate, the items
next to the band edges and every symbol for which no DFT estimate is usable.

The interpolation mode (cubic or DFT) is a field of the configuration set, so
it is applied at a named frame and carried in every descriptor. In a DFT
frame the unit takes a snapshot of the grid at the preamble and at every
fourth data symbol. A snapshot becomes an estimate set: every used subcarrier
of every antenna, in a frame from which the timing slope has been removed,
with one phase reference and one block exponent. Sets are computed by the
transform engine of the channel estimator (Transform Engine) and published
into the front half of a double-buffered RAM. Each data item of a DFT frame
then reads its subcarrier's word from the front half and aligns it to its own
symbol, exactly as the cubic path aligns a stored grid value.

A set is computed in six steps: capture of the snapshot symbol's grid, slope
removal, fill of DC and the guard band, an M-point inverse transform per
antenna (M = N/G, G = D/3), the tap window, and G forward passes. M runs from
32 (N 256, D 24) to 2^(LOG2_NMAX-1). Rotations, rounding and the exponent
convention are those of the cubic path (Channel Estimator, Alignment).

Notation
--------

rot(w, θ, db) is the aligned value of Channel Estimator, Alignment: the
10-bit phase φ = ((θ + 2^21) >> 22) mod 1024 selects c and s from the
quarter-wave table, re = wi·c - wq·s, im = wi·s + wq·c, and each component is
sat16((x + 2^(sh-1)) >> sh) with sh = 16 - db. θ is a 32-bit phase in units
of 2^-32 cycle, and every product with it is taken modulo 2^32. For θ = 0 and
db = 0 the value is unchanged.

Shifts are arithmetic (floor). n = log2 M, Ku = 13N/32, and the grid index of
grid point g is m = (g/G) mod M. The used grid points are the multiples of G
with 1 <= \|g\| <= Ku, whose indices are 1 to mH and M - mH to M - 1 with
mH = 13M/32. Index 0 is DC, and the S - 1 indices mH + 1 to M - mH - 1 with
S = 3M/16 lie in the guard band.

Ports
-----

The table lists the ports that ``vz_chest`` adds. The transform engine is a
submodule, and its ports are given in Transform Engine.

=====================  ===============  ====  ===================================================
Port                   Width            Dir   Meaning
=====================  ===============  ====  ===================================================
reg_dft_pre            11               in    margin before the first path, samples
reg_dft_post           11               in    margin after the delay spread, samples
reg_dft_edge           11               in    edge band, subcarriers
ce_dft_event           4                out   published, refused, skipped, abandoned (pulses)
ce_snr_dft             1                out   DFT flag of the symbol, valid with ce_snr_valid
=====================  ===============  ====  ===================================================

The DFT flag also leaves in ``ce_desc`` as ``FLAG_DFT`` (flag bit 7), which
the combiner, demapper and output buffer pass on. The mode, the delay spread
and the window offset arrive in ``fft_desc`` (see Registers, Descriptor and
Streams).

Snapshots
---------

The unit decides at the ``fft_sos`` of every symbol whether the symbol is a
snapshot. A snapshot symbol carries the DFT mode in its descriptor and is one
of the following:

* a preamble without ``FLAG_ABORT``,
* a data symbol j with j mod 4 = 0 and 4 <= j <= K - 3, without
  ``FLAG_ABORT`` or ``FLAG_TRAIN``, whose N and D equal those of the last
  valid preamble.

The data symbols are limited to j <= K - 3 so that their set is complete
before the next preamble (see Memories and Cycle Budget), which can then take its own
snapshot. Data symbols with j > K - 3 are not snapshots and are not counted.

A set is in progress from the ``fft_sos`` of the snapshot that starts it
through its end cycle, in which it is complete or refused (see Forward
Passes), or until it is abandoned. The engine counts as busy for that whole
time, capture included. A snapshot is handled as follows.

1. When the engine is busy, the snapshot is skipped and counted. The set in
   flight goes on, and it is published unless it is refused. Only a preamble
   can find the engine busy, and a bound assertion checks that no data
   snapshot does.
2. Otherwise ``reg_dft_pre``, ``reg_dft_post`` and ``reg_dft_edge`` are
   sampled, and the snapshot is refused and counted when the descriptor
   carries ``FLAG_NOISI`` or when the window is longer than M, that is
   pre + d + post + 1 > M (see Tap Window). ``FLAG_NOISI`` means that window
   control placed the symbol in the no-ISI state, from the held prefix end
   and not from a measured ISI end, so no delay spread bounds the taps. The
   engine stays idle.
3. Otherwise the engine takes the snapshot, and the sampled values are kept
   with the set.

Capture
-------

The unit writes the grid value v(g) of every used grid point g of the
snapshot symbol into the capture RAM at word m, antenna a in lane a. v(g) is
the value that the cubic interpolation uses (Channel Estimator, Frequency
Interpolation). In a data symbol it is the aligned value, updated at the
symbol's own pilots, and in a preamble it is the LS value. Each grid point is written once, 16 bits
for I and Q sign-extended into the RAM word. Every lane is captured, and a
disabled antenna gives a set of zeros.

The set takes the references of its snapshot symbol. The table gives them.

============================  ========================  ========================
Reference                     Data snapshot             Preamble snapshot
============================  ========================  ========================
slope R_ref                   Rpred of the symbol       R0, latched once known
phase on the lock scale Pset  Ppred + Φ (mod 2^32)      Φ after its update
block exponent bexp_ref       bexp of the symbol        bexp of the preamble
============================  ========================  ========================

R0 is known 90 cycles after the fourth subcarrier above Ku has entered
(Channel Estimator, Mode Changes, Errors and Reset), and the preamble's set
starts its transform only then. A data snapshot's references are known at its
``fft_sos``.

Lock Phase Scale
----------------

The common phase P of the cubic path restarts at every preamble, so a set
taken in one frame could not be compared with a symbol of the next. The unit
therefore keeps a 32-bit phase offset Φ per lock. Φ is cleared by reset and
at every symbol that breaks the sequence (Channel Estimator, Phase and Slope
Trackers). At each preamble that neither breaks the sequence nor carries
``FLAG_ABORT`` it advances by the phase that the trackers predict for the
preamble,

    Φ' = Φ + Ppost + ρP (mod 2^32),

with Ppost and ρP as they stand at the preamble's ``fft_sos``, after the
update of the previous symbol and before the preamble changes them (the
trackers finish before the next symbol starts, Channel Estimator, Mode
Changes, Errors and Reset). A symbol's phase on the lock scale is then its Ppred
plus Φ, and a set's phase reference Pset is on that scale. A set of the
previous frame therefore stays valid across the preamble, which the first data
symbols of every frame need while the preamble's own set is in the engine.

Slope Removal and Fill
----------------------

The transform input is formed as the capture RAM is read, in index order m = 0
to M - 1. Every used grid value is turned back by its slope,

    u(m) = rot(c(m), -g·R_ref, 0),

with c(m) the captured value of grid point g. A pure delay, the window's
backoff included, then leaves a flat grid, so the fill below is exact for it.

DC takes the value that the cubic rule of stencil 5 gives at k = 0 in the
slope-removed frame. Per component,

    u(0) = sat16((-10923·u(M-2) + 43691·u(M-1) + 43691·u(1) - 10923·u(2) + 2^15) >> 16).

The weights are the Lagrange weights at f = 0 over -2G, -G, G and 2G with
2^16 = 1.0 (the cubic path's weight ROM leaves this row out, because no item
uses it).

The guard band is filled by a straight line from the last used grid point
(index mH, subcarrier Ku) to the first (index M - mH, subcarrier -Ku) across
the wrap. For j = 1 to S - 1 the weight is
w(j) = floor((2^17·j + S) / (2S)), the nearest integer to 2^16·j/S, and per
component

    u(mH + j) = u(mH) + ((w(j)·(u(M - mH) - u(mH)) + 2^15) >> 16).

The product takes 34 bits, and the result lies between its two end values,
so it needs no saturation. The table gives S and mH. The RTL can step w(j)
with a constant quotient and remainder per M, and needs no divider.

=======  =====  =====  ==========
M        mH     S      Gap points
=======  =====  =====  ==========
32       13     6      5
64       26     12     11
128      52     24     23
256      104    48     47
512      208    96     95
1,024    416    192    191
2,048    832    384    383
=======  =====  =====  ==========

Inverse Transform
-----------------

The engine transforms u(m) of every antenna in one inverse pass of size M,
input in natural order with the antennas of one index in consecutive cycles.
Its output is the 18-bit value

    v(i) ≈ 4·(1/M)·Σm u(m)·exp(+j2π·m·i/M),   i = 0 to M - 1,

with the arithmetic of Transform Engine. v(i) is written back into the
capture RAM at word i, so the RAM holds the impulse response in place of the
grid. The engine delivers the output in bit-reversed order, and the unit
computes the address of each value. Tap index i corresponds to a delay of i
samples modulo M, so the response repeats every M samples.

The unit starts the pass with ``eng_first`` in a cycle in which ``eng_slot``
is 0, with ``eng_log2m`` = n, ``eng_inverse`` = 1 and ``eng_fixed`` = 0. When
the inverse pass has not saturated, the unit starts the first forward pass
after the inverse pass's check cycle (see Forward Passes), again at
``eng_slot`` 0, with ``eng_inverse`` = 0 and ``eng_fixed`` = 1, and feeds the
G forward passes back to back (Transform Engine, Passes and Handshake). The
engine's ``res_exp`` covers every tap and is not used.

Tap Window
----------

A window placed x samples before the scheduled prefix end delays every path
by x. With the window offset w of window control (measured from the scheduled
prefix start, carried in the descriptor), x = L - w. The slope removal moves
every path back by the delay Δ that R_ref represents,

    Δ = -((Rs + 2^(31-log2 N)) >> (32 - log2 N)),

with Rs the value of R_ref as a signed 32-bit number, so Δ is the nearest
integer to -Rs·N/2^32 and lies within ±N/2. The first path then lies
near x - Δ and the last near x - Δ + d, with d the stored delay spread of
window control (carried in the descriptor).

The kept taps are the delays n = a to e with

- a = x - Δ - pre,
- e = x - Δ + d + post,

so the window holds W = pre + d + post + 1 taps. n is a signed integer, and
a and e fit 14 bits, two's complement. Tap n is stored at index n mod M. A window with W > M is refused at the
snapshot (see Snapshots), so every index holds at most one kept tap. The
delay n, not its index, enters the forward turn below. The two differ by a
multiple of M for a window that wraps, which it usually does, because Δ is
about x plus the mean delay of the channel and a is then negative.

For example, at N 1,024, D 12 (M 256), L 256 and a backoff of 32 (w 224,
x 32), a slope for a delay of 35.3 samples gives Δ = 35. With d 16, pre 8 and
post 16 the kept taps are the delays -11 to 29 (W 41), stored at indices 245
to 255 and 0 to 29, and the paths at 0 and 10 of the channel lie at -3
and 7.

The exponent of the response is formed over the kept taps only, so that the
fill error and noise outside the window do not set the scale. b is the bit
length (0 to 17) of the OR of the one's complement magnitudes (v, or ~v when
negative) of both components of every kept tap of every antenna. Each kept
tap is normalized as it is read for a forward pass:

- for b <= 14, t = v·2^(14-b), exact,
- for b >= 15, t = (v + 2^(b-15)) >> (b-14).

Every component of t then lies within ±2^14, so the turn below never
saturates. b is complete with the last output of the inverse pass, before
the first forward pass starts.

Forward Passes
--------------

For each residue r = 0 to G - 1 the engine runs one forward pass of size M,
input in natural order like the inverse pass. The input of index i is the
turned tap

    x(i) = rot(t(i), -r·n·2^(32-log2 N), 0)

when i holds the kept tap of delay n, and zero otherwise. Its output in
position p is

    v(p) ≈ 4·2^-h(M)·Σi x(i)·exp(-j2π·i·mp/M),   mp = bitrev_n(p),

which is H at subcarrier k = G·mp + r in the slope-removed frame, taken
modulo N into -N/2 to N/2 - 1. The passes follow each other without a gap.

Every pass uses one fixed scaling schedule chosen by M. The first h(M) active
stages of the engine halve as the FFT's stages do, and the remaining n - h(M)
stages do not, with every butterfly and multiplier saturated to 18 bits. The
table gives the schedule, with d the delay exponent of a stage
(d = n - 1 is the first).

=======  ===  ======  =========================  ========================
M        n    h(M)    Stages that do not halve   Guard over a single tap
=======  ===  ======  =========================  ========================
32       5    3       d = 1, 0                   4 bits
64       6    3       d = 2 to 0                 4 bits
128      7    4       d = 2 to 0                 5 bits
256      8    4       d = 3 to 0                 5 bits
512      9    5       d = 3 to 0                 6 bits
1,024    10   5       d = 4 to 0                 6 bits
2,048    11   6       d = 4 to 0                 7 bits
=======  ===  ======  =========================  ========================

h(M) = ceil(n/2). A single kept tap with its largest component at 2^14 gives
a stored value of 2^(14-h(M)), which leaves the guard of the table before a
value reaches 2^15. The ratio of the largest component of H to that of the
largest tap grows with the square root of the number of taps of comparable
power, so the guard grows by one bit for every factor of four in M, the
factor by which the longest window grows. Because the halving stages come
first, every intermediate value stays below the final peak in exact
arithmetic, and only a set whose final value exceeds the range can saturate.

The stored value is q = sat16((v + 2) >> 2) per component. The clamp of this
rounding is not a saturation. Every pass has the same scale, so the set has
one exponent,

    e_set = bexp_ref + h(M) + b - 16,

and q·2^e_set is the estimate in the units of the FFT output (FFT, Block
floating point) with the slope R_ref removed. e_set lies within -22 to +19
and is held in 6 bits, two's complement.

The fixed schedule and the one exponent b serve every antenna, which limits
the precision of a set at large M. A single kept tap with its largest
component at 2^14 gives a stored value of 256 at M 2,048, so a flat channel
is held with about 8 bits. With a double-precision transform in place of the
engine, a single path on an integer delay gives an rms error of -51 dB
against the float chain of Tests of Release 1.1 at N 4,096 and G 2, and
-88 dB at N 1,024 and G 4. An antenna weaker than the one that sets b loses
its level difference in full. In a bit-level model of the chain at N 4,096
and D 6, a noiseless 9-path channel with W 125 gives -40.8 dB on the antenna
that sets b, -20.8 dB on an antenna 20 dB weaker and -11.0 dB on one 30 dB
weaker, each against that antenna's own rms. At N 1,024 and D 12 the antenna
20 dB weaker is at -35.1 dB. The cubic path keeps such an antenna near its
16-bit quantization. A schedule chosen by b for all G passes of a set would
keep that precision and still give the set one exponent. Release 1.1 keeps
the schedule chosen by M, and the loss is a stated limit of the DFT path.
These figures come from NumPy models written from this section and not from
the project's model, so no make target has measured them yet.

The unit checks ``res_sat_count`` in the cycle after every ``res_done`` of a
set, the pass's check cycle. A set is refused when the count is not zero,
because a clipped value lies at the strongest subcarriers, where the cubic
value is good. The check cycle that completes or refuses a set is its end
cycle. It is the check cycle of the last forward pass for a complete set,
and the first check cycle with a non-zero count for a refused one.

In the end cycle of a refused set the unit raises DFT_REFUSE and pulses
``eng_abandon``, which drops the forward passes still in flight. No pass is
started after a pass that saturated, so a saturated inverse pass is followed
by no forward pass, and the pulse then finds the engine idle. Nothing of the
refused set is written from its end cycle on, and ``eng_busy`` is low from
the next cycle, when the set path is idle and a new snapshot can take the
engine. The words that the refused set wrote into the back half are never
read, because a half is read only after a complete set has been written into
it. The front set stays in use, and DFT_ABANDON is not raised.

Set Storage and Publication
---------------------------

The estimate-set RAM has two halves, each a one-port RAM of 2^LOG2_NMAX words
of NUM_ANT·32 bits. The forward passes write the back half, and the read
path reads the front half. Subcarrier k is stored at address
k mod 2^LOG2_NMAX, antenna a in bits 32a to 32a + 31 with I in the lower 16
bits, as in the grid RAM. Every output of a pass is written, guard
subcarriers included, and only the used ones are ever read.

Each half has a record in registers. The table lists its fields.

=============  =====  ===============================================
Field          Bits   Meaning
=============  =====  ===============================================
valid          1      the half holds a usable set
N, D           3, 2   configuration codes of the snapshot symbol
tag            4      configuration tag of the snapshot symbol
seq            16     sequence number of the snapshot symbol
Pset           32     phase reference on the lock scale
e_set          6      exponent of the set, two's complement
edge           11     edge band sampled at the snapshot
=============  =====  ===============================================

The last value of a set is written no later than its end cycle, and a set
without saturation is complete from then on. At the first ``fft_sos`` of any
symbol after the end cycle the halves swap: the complete set becomes the
front half with its record, and the published event is raised. The symbol of
that ``fft_sos`` is the first to read it. Every symbol reads the half that was
the front at its own ``fft_sos``, so a symbol never mixes two sets. The tail
of the previous symbol may still read the old front for up to
(3G + 1)·NUM_ANT + 23 cycles (123 at most) after its last item, and the next
set writes that half only after a capture and an inverse pass, at least
3.6·N cycles after that ``fft_sos``. The tag and
sequence number serve the bound checker, which asserts that a symbol never
reads a set taken before the last break of the sequence.

Read Path
---------

At the ``fft_sos`` of a data symbol the unit selects the DFT path when all of
the following hold:

* the symbol's descriptor carries the DFT mode,
* the symbol has a valid estimate (N and D of the last valid preamble) and is
  not tracking-only,
* the front half is valid, and its N and D equal the symbol's.

The selection holds for the whole symbol, and it is the symbol's DFT flag.
Every data item with \|k\| <= Ku - edge of a selected symbol, with edge from
the front record, then takes the DFT value as its h. Pilots, preamble items,
data items within the edge band at either band edge (\|k\| > Ku - edge) and
every item of a symbol that is not selected take the cubic value. An edge band
of Ku or more leaves no DFT item, while the flag is still set. The received
value, the pilot update, the trackers, the noise estimate and the weights do
not depend on the DFT path.

The DFT value of an item at subcarrier k and antenna a is

    h = rot(q, k·Rpred + Ppred + Φ - Pset, db),   db = e_set - bexp,

with q the word's lane a, Rpred, Ppred and bexp of the current symbol, and
db clamped to ±15 as in the cubic path. The turn by k·Rpred restores the
slope of the current symbol, which includes every window move since the
snapshot. The phase term brings the set's phase to the symbol's on the lock
scale, and db rescales it to the symbol's block exponent. Both turns are one
rotation by the summed phase, as in Alignment, so the read path needs one
complex multiplier. k·Rpred is accumulated by adding Rpred once per
subcarrier (modulo 2^32), which is exact.

The read is issued when the item is released for the cubic interpolation, and
the DFT value replaces the cubic one at the output. The rotation is pipelined
as the alignment (one 18×18 multiply or one add of up to 32 bits per stage),
so the unit still accepts one item in every cycle, and its output still
follows the releasing item by 23 cycles.

Reconfiguration, Errors and Reset
---------------------------------

At every ``fft_sos`` the unit applies the rules below in the order given, and
then the swap, the snapshot decision and the read-path selection. To void a
half clears its valid bit. To abandon a set pulses ``eng_abandon``, which
drops every item in flight, and frees the capture RAM at once. A complete set still
waiting for its swap is abandoned in the same way. An ``fft_sos`` in the end
cycle of a set finds the set still in progress. A preamble snapshot in that
cycle is skipped, no swap is made, and the rules below act on the set as on
any set in progress. A set abandoned by them in its end cycle counts as
abandoned only, whether it was complete or refused.

1. A symbol that breaks the sequence voids both halves, abandons the set in
   the engine and clears Φ. Every new lock starts with such a symbol, because
   the first region after lock either carries ``FLAG_LOCK_FIRST`` or is not
   windowed and leaves a gap in the sequence numbers. Inside a lock a gap
   comes only from a symbol issued without a window, whose frame is then not
   demodulated, so the rule costs no set in steady operation.
2. A symbol in the cubic mode voids both halves and abandons the set in the
   engine. The change to cubic therefore takes effect with the first symbol of
   the cubic frame, and a later change back to DFT never uses an older set.
3. A preamble without ``FLAG_ABORT`` voids every half and abandons a set in
   the engine whose N or D differs from its own, and then advances Φ (see
   Lock Phase Scale).

The table gives the outcome of each event.

=========================================  ======================================================
Event                                      Effect on the DFT path
=========================================  ======================================================
N or D change at a preamble                both halves void, a set in the engine abandoned, the
                                           preamble is the first snapshot of the new
                                           configuration, cubic until its set is published
L, B, modulation or backoff change         sets stay valid, the window moves are restored by
                                           k·Rpred on the read path
change to DFT at a frame                   its preamble is the first snapshot, cubic until its
                                           set is published
change to cubic at a frame                 both halves void and a set in the engine abandoned
                                           at its first symbol
preamble while the engine is busy          the set in flight goes on and is published unless
                                           it is refused, the snapshot is skipped and counted
window moves between snapshot and use      restored on the read path
refused set (FLAG_NOISI, W > M,            counted, the engine idle from the cycle after
saturation)                                the end cycle, the front set stays in use while
                                           it is usable, else cubic
break of the sequence (new lock)           both halves void, a set in the engine abandoned,
                                           Φ cleared
aborted symbol                             reads the front set like any data symbol, is no
                                           snapshot and changes no state
reset or soft reset                        both halves void, engine idle, Φ cleared, nothing
                                           counted
=========================================  ======================================================

The estimate-set RAM and the capture RAM are not cleared by reset, because
nothing reads them before a set has been written.

Counters and Flags
------------------

The unit raises four events, each a one-cycle pulse on ``ce_dft_event``. The
table lists them. Each adds one to its counter.

==============  ============================================================
Event           Raised
==============  ============================================================
DFT_PUBLISH     at every swap of a complete set into the front half
DFT_REFUSE      at every refused snapshot, at its ``fft_sos`` or in the end
                cycle of its set when the set saturates
DFT_SKIP        at every preamble snapshot that finds the engine busy
DFT_ABANDON     at every set abandoned in the engine or waiting for its
                swap, except by reset
==============  ============================================================

The DFT flag of a symbol is its read-path selection. It is set in
``FLAG_DFT`` of ``ce_desc`` and given on ``ce_snr_dft`` with the symbol's SNR,
and it is 0 for preambles. The output buffer puts it on every beat of the
symbol (TUSER bit 45), and the report assembler takes it with the SNR into
the report's flags (beat 0, bit 51). A report that lost its SNR carries the
flag as 0.

Registers, Descriptor and Streams
---------------------------------

This section gives the changes of release 1.1 to the interface. They fit the
existing map without moving a field, and they go into the interface
specification and the include files together with the RTL.

**Configuration.** The mode is bit 24 of CFG1 (shadow, active and pending),
and bit 26 of the configuration bus (``CFG_INTERP_LSB``, so ``CFG_W`` becomes
27). Every value is legal, so the commit check is unchanged. The reset value
0 keeps RV_CFG1 at 0x00100020.

========  ======  ========  ======  =============================================
Word      Bits    Field     Reset   Meaning
========  ======  ========  ======  =============================================
CFG1      24      INTERP    0       0 cubic interpolation, 1 DFT interpolation
========  ======  ========  ======  =============================================

**Parameters.** Three parameter words are added, each with one field at bit 0.
The unit samples them at each snapshot that does not find the engine busy.

========  ===========  ======  ======  ======================================================
Offset    Register     Bits    Reset   Meaning
========  ===========  ======  ======  ======================================================
0x0E0     DFT_PRE      10:0    24      taps kept before the first path, samples
0x0E4     DFT_POST     10:0    72      taps kept after the delay spread, samples
0x0E8     DFT_EDGE     10:0    2       subcarriers at each band edge that keep the cubic value
========  ===========  ======  ======  ======================================================

The reset values were chosen by a study of the float chain on 50 held-out
realizations of the exponential test channel (``make study-dft``), at N 1,024
and 4,096, D 6 and 12, L 256, 5 to 30 dB and four antennas, with the least
mean estimate error over these 24 conditions as the criterion. The delay
spread was taken as the reference delay spread of the channel and x as the
window offset at the reset backoff. DFT_POST is long because the test
channel's paths reach 127 samples while its reference delay spread lies near
the -13 dB level. The study fixes DFT_POST firmly. Its first run, whose range
of DFT_PRE ended at 8, chose DFT_PRE 8 and DFT_EDGE 24 and met the same
targets, so these two are only weakly determined. A set needs M of at least
97 + τ taps with these values, so at N 256 every set of D 12 or 24 is refused
and the cubic value serves. Smaller margins must be programmed for the DFT
mode at N 256.

**Events and counters.** Four events are added to the event vector (EV_W
becomes 20). Their IRQ_STATUS and IRQ_ENABLE bits are the event numbers.
Their counters cannot follow STAT_EVENT(15) at 0x140, where STAT_CLIP starts,
so they lie at 0x180 + 4·(e - 16).

======  ===============  ======  ======================================================
Event   Name             Offset  Counter
======  ===============  ======  ======================================================
16      DFT_PUBLISH      0x180   sets published
17      DFT_REFUSE       0x184   snapshots refused
18      DFT_SKIP         0x188   preamble snapshots skipped for a busy engine
19      DFT_ABANDON      0x18C   sets abandoned
======  ===============  ======  ======================================================

**Identification.** ID.REV reads 0x11 (release 1.1).

**Descriptor.** Three fields are appended after ``bexp`` and flag bit 7 is
assigned, so ``DESC_W`` becomes 119. Window control fills the appended fields
at the issue of every symbol. The offset is the one of the symbol's window.
The spread field is the stored delay spread, which placed that window only
when ``FLAG_NOISI`` is clear. A ``FLAG_NOISI`` window was placed from the held
prefix end (Window Control, Window Placement).

=============  =======  ======  ==============================================================
Field          Bits     Width   Meaning
=============  =======  ======  ==============================================================
interp         96       1       interpolation mode of the frame (CFG1.INTERP)
spread         107:97   11      stored delay spread d, samples (0 to L)
woff           118:108  11      window offset w from the scheduled prefix start (0 to L)
FLAG_DFT       flag 7   1       set by the channel estimator when the symbol used a DFT set
=============  =======  ======  ==============================================================

**Streams.** The table lists the new stream bits. Each was zero before.

==============  =========  ==========================================================
Stream          Bits       Content
==============  =========  ==========================================================
soft-bit TUSER  45         DFT flag of the symbol (``SBU_DFT_BIT``)
report beat 0   51         descriptor flag 7, FLAG_DFT from the channel estimator
report beat 2   50         interpolation mode of the symbol (``RPD_INTERP_BIT``)
==============  =========  ==========================================================

Memories and Cycle Budget
-------------------------

The table gives the storage of the DFT path. The engine's delay lines are
those of Transform Engine, Memories, without its twiddle tables and the
small build's register stage.

==============================  ==============================  ==============================
Storage                         large (NUM_ANT 4)               small (NUM_ANT 2)
==============================  ==============================  ==============================
capture and impulse response    2,048 × 144 bits (294,912)      1,024 × 72 bits (73,728)
estimate sets, two halves       2 × 4,096 × 128 bits            2 × 2,048 × 64 bits
                                (1,048,576)                     (262,144)
engine stage delays             2,016 × 153 and 124 × 42 bits   960 × 79 and 124 × 42 bits
                                (313,656)                       (81,048)
total                           1,657,144 bits                  416,920 bits
==============================  ==============================  ==============================

The capture RAM is one-port. Capture writes one word per grid point, and the
inverse pass reads one word per NUM_ANT cycles and writes its outputs, which
start only after its last input (the first output follows the first input by
more than M groups). Each
half of the set RAM takes at most one access per NUM_ANT cycles, the back half
a write and the front half a read per subcarrier (one per four cycles).

**Set time.** A set runs from its snapshot's ``fft_sos`` through the capture,
which ends with the last used grid point about 4·(N/2 + Ku) = 3.625·N cycles
later (3.625·N + 106 for a preamble, which waits for R0), the inverse pass
(NUM_ANT·M cycles of input, then the engine's latency to its ``res_done``),
and the G forward passes (NUM_ANT·N cycles of input and the latency again).
With the engine's pipeline constant P (Transform Engine, Output Order and
Latency, 35 to 75 cycles) and F cycles of the set path's own pipelines and
slot alignment, at most 48, the set time is at most

    T = 3.625·N + 106 + NUM_ANT·(3M + N - 2) + 2P + F.

The table gives the part of T that grows with N.

=====  ==============  ==============
G      large (4 ant.)  small (2 ant.)
=====  ==============  ==============
2      13.63·N         8.63·N
4      10.63·N         7.13·N
8      9.13·N          6.38·N
=====  ==============  ==============

Data symbols of a demodulated frame start at least N + 7 groups apart (the
shortest prefix with one backward move), so four symbol periods are at least
16·(N + 7) cycles. The tightest case is the large build at N 256 and G 2
(M 128, P 47), with T = 3,728 cycles against 4,208. At N 4,096 and G 2
(P 75), T = 56,104 cycles against 65,648. A data snapshot's set is therefore
complete before the next data snapshot and before the next preamble, which
the bound assertion of Snapshots checks.

**Busy preambles.** A preamble finds the engine busy when T is longer than
the time to the previous preamble. When the frame keeps the L and B of the
previous frame, every window of the previous frame is at least N + L - 1
groups from the next, so the time is at least 4·(K + 1)·(N + L - 1) cycles,
with K and L of the previous frame. When the frame has a new L or B, the
window offset of its preamble takes the new target at once, and only the
spacing rule of Window Placement holds for the last interval, so the time is
at least 4·(K·(N + L - 1) + N + 7) cycles. A new N or D abandons the set
instead (see Reconfiguration, Errors and Reset). The table gives the largest
L of the previous frame for which a preamble can find the engine busy, first
for a frame with the same L and B and then for one with a new L or B ("all"
for every legal L). From K 3 on the engine is always free, and so it is for
every G and K that the table leaves out.

=======  ===  ===  ============  ============  ============
Build    G    K    N 256         N 1,024       largest N
=======  ===  ===  ============  ============  ============
large    2    1    all, all      all, all      all, all
large    2    2    48, all       160, 232      576, 864
large    4    1    all, all      all, all      all, all
large    8    1    56, all       168, all      608, all
small    2    1    48, all       112, 216      192, 376
=======  ===  ===  ============  ============  ============

The table assumes sets that complete. A set refused for saturation frees the
engine at its end cycle, so a preamble that the table counts as busy can
then take its own snapshot. The tests therefore take the expected skips from
the model and not from the table.

A skipped preamble leaves the engine to the set in flight, which is published
during the next frame, and the preamble after it finds the engine free. Sets
are then published from every other preamble, and data symbols 1 to 3 of each
frame use the previous frame's set on the lock phase scale.

Tests of Release 1.1
--------------------

The tests below cover the DFT path. The unit tests run in the channel
estimator's testbench (``dv/unit/chest``) against the bit-exact model on both
builds, and compare every set word, the set records, the events and every
item. They also compare each set with the float chain of the same steps
(exact rotations, fill without rounding, double-precision transforms, the
same window and exponent). The float criterion applies to noiseless input
without saturation whose largest grid component (I or Q of any antenna) is at
least 2^13, and it has two parts:

* the rms error over the used subcarriers of every antenna, pooled, is at
  least 35 dB below the pooled rms of the set,
* the rms error of each antenna's set is at least 35 dB below the rms of the
  strongest antenna's set.

The second part is taken against the strongest antenna because one exponent
serves every antenna, and a weaker antenna loses its level difference (see
Forward Passes). In the bit-level model named there, the worst pooled error
of 600 random single-antenna sets at N 4,096 and G 2 (M 2,048), with windows
up to W 2,025 and the largest grid component between 2^13 and 32,000, was
-39.6 dB. A set whose grid magnitude is about 500 gave -33.6 dB, because the
rounding of the inverse pass is then raised by the normalization, and the
input level leaves it out. The top-level tests run under Verilator on the
builds named. None of them has been run yet, because the RTL and the model of
release 1.1 are written from this section.

==============================  =============================================================
Test                            Checks
==============================  =============================================================
chest dft_set_every_size        every M from 32 to 2^(LOG2_NMAX-1), random channels within
                                the window, sets bit-exact and within the float criterion,
                                antennas 10, 20 and 30 dB below the strongest
chest dft_window_backoff        one path at backoffs 0, 8 and 32 and the two paths at 0 and
                                10 with spread 16 at N 1,024, D 12, backoff 32: both paths
                                inside the window, and for a single path on an integer
                                delay an rms error of the DFT items at least 35 dB below
                                the channel
chest dft_pure_delay_fill       noiseless pure delays with every backoff at D 6, 12 and 24,
                                band-edge and inner errors reported against the cubic mode
chest dft_residue_scale         channels whose residues differ in peak at G 2, 4 and 8, one
                                exponent per set, sets that saturate in the inverse pass
                                and in a middle forward pass refused in their end cycle
                                with DFT_REFUSE only and the engine idle from the next
                                cycle, an fft_sos in the end cycle and one in the cycle
                                after it
chest dft_refused_sets          FLAG_NOISI, W = M and W = M + 1, the previous set kept in
                                use, cubic without one
chest dft_read_alignment        window moves of ±1 and a preamble move after the snapshot,
                                exponent steps, Φ across preambles, edge bands 0, 16 and Ku
chest dft_snapshot_schedule     K 1 to 12, snapshots at j = 4 and 8 only when j <= K - 3,
                                the half that every symbol from j 5 to j 12 reads, a data
                                set replacing a data set, busy preamble skipped, swap at
                                the next fft_sos
chest dft_void_rules            N and D change, change to cubic with a set in the engine and
                                one waiting for its swap, sequence gap, FLAG_LOCK_FIRST,
                                reset in the middle of a set, counters of every case
top dft_phase_across_preamble   drift and a residual CFO at K 30 and K 60, data symbols 1 to
                                3 of every frame on the previous frame's set, EVM of those
                                symbols within 1 dB of the later ones
top dft_short_frames            large build, D 6 and D 12, K 1, 2 and 3 with short L and one
                                change of L at K 1 and at K 2: sets published, DFT flags and
                                the four counters as the model gives them
top dft_mode_changes            random mode changes over 40 frames with N and D changes, the
                                DFT flag of every symbol in TUSER and in its report checked
                                against the rules of this section
top dft_lock_loss               loss of lock and soft reset with a set in the engine, no set
                                of the old lock used after relock, counters
top dft_registers               ID.REV, the new registers and counters, CFG1.INTERP through
                                shadow, pending and active sets
==============================  =============================================================

Set Path Ports
--------------

The set path is ``vz_chest_dft``, which holds the capture RAM, the two
halves of the estimate-set RAM with their records, the transform engine, one
shared rotator, ``vz_chest_dft_fill`` (slope removal, DC and guard fill,
inverse input) and ``vz_chest_dft_turn`` (tap window, exponent, forward
input). ``vz_chest`` decides the snapshots and supplies the references, the
capture words and the reads. The table lists the ports of ``vz_chest_dft``.

=================  ===============  ====  ========================================================
Port               Width            Dir   Meaning
=================  ===============  ====  ========================================================
clk, rst_n         1                in    clock, asynchronous reset (active low)
sym_sos            1                in    ``fft_sos`` of every symbol
sym_break          1                in    the symbol breaks the sequence
sym_cubic          1                in    the symbol's descriptor carries the cubic mode
sym_pre            1                in    the symbol is a preamble without ``FLAG_ABORT``
sym_ncode          3                in    N code of the symbol
sym_dcode          2                in    D code of the symbol
sym_snap           1                in    the symbol is a snapshot (see Snapshots)
sym_noisi          1                in    ``FLAG_NOISI`` of the symbol
sym_tag, sym_seq   4, 16            in    configuration tag and sequence number
sym_lcode          8                in    L code (L/8) of the symbol
sym_spread         11               in    stored delay spread d from the descriptor
sym_woff           11               in    window offset w from the descriptor
reg_dft_pre        11               in    DFT_PRE
reg_dft_post       11               in    DFT_POST
reg_dft_edge       11               in    DFT_EDGE
ref_valid          1                in    references of the set in progress are valid
ref_slope          32               in    R_ref
ref_pset           32               in    Pset
ref_bexp           6                in    bexp_ref, two's complement
cap_valid          1                in    grid word of a used grid point
cap_index          LOG2_NMAX-1      in    (g >> log2 G) mod 2^(LOG2_NMAX-1)
cap_last           1                in    the word of grid point Ku
cap_data           NUM_ANT·32       in    grid word, antenna a at bits 32a, I in the lower half
cap_open           1                out   the set in progress takes capture words
rd_en              1                in    read of the estimate-set RAM
rd_half            1                in    half to read, the front half at the reader's ``fft_sos``
rd_addr            LOG2_NMAX        in    k mod 2^LOG2_NMAX
rd_data            NUM_ANT·32       out   word read, one cycle after rd_en
front_half         1                out   half that is the front
front_valid ...    record fields    out   record of the front half (see Set Storage and
                                          Publication): front_valid, front_ncode,
                                          front_dcode, front_tag, front_seq, front_pset,
                                          front_eset and front_edge
dft_event          4                out   published, refused, skipped, abandoned (pulses, bits 0
                                          to 3), one cycle after the cause
set_busy           1                out   a set is in progress
=================  ===============  ====  ========================================================

Every ``sym_*`` input is valid with ``sym_sos``. The references of a data
snapshot may come with its ``sym_sos``. Those of a preamble come when R0 is
known, and the references of a later snapshot are ignored while a set is in
progress. Capture words are taken only while ``cap_open`` is high, and they
must be at least NUM_ANT + 1 cycles apart, which one subcarrier per four
cycles and G >= 2 give. The port is named ``dft_event`` inside the set path
and leaves ``vz_chest`` as ``ce_dft_event``.
