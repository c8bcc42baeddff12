Demapper
========

``vz_demap`` turns each combined data subcarrier (y, G) into max-log soft
bits for Gray-mapped square QAM with 2, 4, 6, 8 or 10 bits. The decision
thresholds of each axis are scaled by G, so the unit contains no division.
The combiner scales y and G of a symbol by 2^g, and the unit removes that
factor from the soft bits and the CSI, so both keep their absolute scale when
g changes between symbols. It accepts one item in every cycle and returns
every item exactly 17 cycles later, with its SOS, EOS, subcarrier index and
CSI. The symbol mode sends y, G and g in place of the soft bits.
``vz_demap_lane`` computes one soft bit and is instantiated ten times.

Ports
-----

The table lists the ports.

================  ===========  ====  ===============================================
Port              Width        Dir   Meaning
================  ===========  ====  ===============================================
clk               1            in    clock
rst_n             1            in    asynchronous reset, active low
reg_llr_scale     8            in    soft-bit scale s, taken at each input SOS
reg_out_mode      1            in    1 symbol mode, taken at each input SOS
mrc_valid         1            in    combined item present
mrc_sos, _eos     1            in    first and last item of a symbol
mrc_sc            SC_W         in    subcarrier index
mrc_y_i, _q       MRC_Y_W      in    y, two's complement
mrc_g             MRC_G_W      in    G, unsigned
mrc_desc          DESC_W       in    descriptor with g in DESC_BEXP, valid with mrc_sos
dm_valid          1            out   item present
dm_sos, _eos      1            out   first and last item
dm_sc             SC_W         out   subcarrier index
dm_data           SB_DATA_W    out   TDATA of the soft-bit beat
dm_csi            CSI_W        out   SINR code (section CSI)
dm_desc           DESC_W       out   descriptor, updated with dm_sos and held
================  ===========  ====  ===============================================

The modulation (descriptor field M), the combiner's exponent g (field
DESC_BEXP, six-bit two's complement), the scale and the mode are registered
when the SOS item enters and apply to every item of that symbol, so a
register write in mid-symbol takes effect at the next symbol. Each item
carries its own symbol's values down the pipeline, so symbols can follow
each other without a gap. Modulation codes 5 to 7 are never committed and
demap as 1024-QAM. A new SOS must not enter while the previous SOS item is
still in the pipeline (17 cycles), which the combiner guarantees because a
symbol holds at least 173 items.

Arithmetic
----------

Each axis has M = 2^m levels (m = 1 to 5 bits per axis) at l·c with l odd
from -(M-1) to M-1 and c = sqrt(3 / (2(M² - 1))). The metric of level l is
f(l) = G·c²·l² - 2·c·l·y, which differs from \|y - G·c·l\|²/G by a term common
to all levels. The combiner's output has noise of variance 2^g·G per complex
sample, so the max-log LLR of a bit is (min f over the levels with the bit
at 1 minus min f over the levels with the bit at 0) · 2^-g. All steps below
are exact integer operations on the values at the ports.

The step constant C = round(c·2^16) depends on the modulation. The table
gives it.

=============  =====  ========
Modulation     m      C
=============  =====  ========
QPSK           1      46341
16-QAM         2      20724
64-QAM         3      10112
256-QAM        4      5026
1024-QAM       5      2510
=============  =====  ========

1. Threshold unit u = floor(G·C / 2^12), which is c·G with four fraction
   bits (22 bits unsigned). Scale gain S = floor(C·s / 2^6) (18 bits).
2. Level decision, one bit per stage from the most significant: the
   residual starts at Y = 16·y. For k = m-1 down to 0, level bit j_k is 1 when
   the residual is zero or positive, and the residual then loses u·2^k (bit
   1) or gains u·2^k (bit 0). The result j is the index of the nearest level
   (l = 2j - (M-1)), clamped to the constellation. A value exactly on a
   threshold takes the upper level.
3. For axis bit p (p = 0 the least significant label bit), the nearest level
   with the other value of that label bit is j' = j with bit p inverted and
   bits below p set to the original bit p. With d = j' - j and
   t = j' + j - (M-1), the metric difference is 4c·d·(u·t - y) in the units of
   y. The lane forms r = u·t - Y, then a = r·d, which is never negative.
4. a never exceeds 2^25 over the full input range (the largest value occurs
   in 1024-QAM at y = -2^17 with u = 0), so it is kept as 26 bits unsigned
   without a clamp.
5. P = a·S (44 bits), split into the partial products of a[17:0] and
   a[25:18].
6. With e = g clamped to -24 to 24, the range the combiner produces, the
   magnitude is min(31, floor(P / 2^(16+e)) + bit 15+e of P), that is,
   P / 2^(16+e) rounded half up and saturated. For e below -15 the shift is a
   left shift, magnitude = min(31, P·2^-(16+e)), which needs no rounding.
   The unit forms this as P·2^9 shifted right by 24 + e, whose bit 0 is the
   rounding bit, in a stage of its own.
7. The Gray label bit of level j at p is j_p XOR j_(p+1) (j_m = 0). The soft
   bit is +magnitude when that label bit is 0 and -magnitude when it is 1, so
   a positive soft bit means the bit is more likely 0.

The result is LLR = sat31(round(f_diff · 2^-g · s / 16)) to within the
rounding of u and S, with f_diff the float max-log metric difference in the
units of y and G, so f_diff · 2^-g is the max-log LLR itself. The scale
register is an unsigned Q4.4 number: the reset value 16 (1.0) gives one
soft-bit step per unit of LLR. A symbol whose y and G are those of another
symbol times 2^k, with g larger by k, gives the same soft bits except where
the truncation of u differs. In the unit tests this moved no soft bit by more
than one step (16-QAM from G = 256, 256-QAM from 512, 1024-QAM from 1024).
1024-QAM with G between 256 and 512 can move a soft bit by two steps. Soft bits are six-bit two's complement in the range -31 to +31;
-32 never occurs, and s = 0 gives all zeros.

The LLR of label bit b_i goes to TDATA bits [6i+5:6i]. Bits b0 to b(m-1)
are the in-phase label from its most significant bit down, and b(m) to
b(2m-1) the quadrature label the same way, as in the bit order of the
signal format. TDATA bits above 12m are zero.

CSI
---

The CSI is the post-combining SINR G·2^-g as a logarithm in eighths of an
octave (0.376 dB per step), so that code c stands for an SINR of
2^((c - 64)/8) and code 64 for 0 dB. With h the position of the leading one
of G, i the three bits of G below it (zeros below bit 0) and e the clamped
exponent of step 6, the code is 8(h - e) + i + 65, limited to 0 to 255. G = 0
gives 0. The code is within one step of 8·log2(G·2^-e) + 64 inside the
range, and 0 and 255 also stand for every SINR below about -23.7 dB and above
about 71.9 dB. Inside the range, a change of g with G following it leaves
the code unchanged.
The CSI follows the same rule in symbol mode. As in the combiner, G comes
from the channel and noise-variance estimates and does not include the error
of the channel estimate itself.

Symbol mode
-----------

With the mode taken as 1 at the SOS, TDATA carries y and G of every item,
both still scaled by 2^g, and the symbol's g as received in the descriptor
(not clamped). y/G is the combined constellation point and G·2^-g the SINR.
Bit 63 of TDATA is the mode bit, set in symbol mode and clear in soft-bit
mode, so every beat identifies its own layout. The table gives the symbol
mode layout.

===========  ==================================
TDATA bits   Content
===========  ==================================
17:0         y in-phase, two's complement
35:18        y quadrature, two's complement
53:36        G, unsigned
59:54        g, two's complement (SBD_GEXP_LSB)
62:60        zero
63           1 (symbol mode)
===========  ==================================

The output buffer copies bit 63 into the symbol-mode flag of TUSER.

Pipeline
--------

The table gives the stage of each step. An item entering in cycle t leaves
in cycle t + 17.

======  ============================================================
Stage   Step
======  ============================================================
1       input register, symbol context
2       threshold unit u, scale gain S, leading one of G
3-7     level decision, one level bit per stage, and the CSI code
8-11    opposite level, midpoint product, metric difference
12      negative difference taken as zero
13-14   partial products and their sum P
15      exponent shift of P·2^9 by 24 + e
16      rounding and saturation
17      sign, bit order and output register
======  ============================================================

Reset
-----

``rst_n`` clears the valid, SOS and EOS pipeline, the output markers, the
held descriptor and the symbol context (scale 0, QPSK, g = 0, soft-bit mode),
so nothing leaves the unit in the 17 cycles after reset except items that
entered after it. An item in the first cycle after reset is processed
normally.

Bound checks
------------

``vz_demap_sva`` asserts SOS and EOS only on valid items, one SOS in flight,
the fixed latency of valid and SOS, zero padding bits in both layouts, and
in symbol mode that TDATA bits 59:54 equal the exponent field of the
presented descriptor.

Verification
------------

The table lists the unit tests, which run on both builds against the
bit-exact model ``vzmodel.demap`` unless noted.

===============================  ==================================================
Test                             Checks
===============================  ==================================================
llr_every_modulation             every modulation, scales 0 to 255 and exponents
                                 across and beyond -24 to 24, corner values
llr_against_float_maxlog         soft bits within 0.75 step of the float max-log
                                 LLR · 2^-g · s/16
symbol_mode_layout               y, G, g and mode bit, symbols back to back with
                                 different g
settings_taken_at_sos            scale and mode written inside a symbol
spaced_and_bursty_input          gaps of 0 to 7 cycles between items
reset_mid_traffic                reset inside a symbol, item right after reset
exponent_change_keeps_llr_scale  back-to-back symbols with y and G scaled by 2^k
                                 and g raised by k: soft bits within one step,
                                 CSI equal, within 1.25 steps of float max-log
csi_code                         CSI against the model and within one step of
                                 8·log2(G·2^-g) + 64, both limits, G = 0
===============================  ==================================================
