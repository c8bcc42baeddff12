Demapper
========

``vz_demap`` turns each combined data subcarrier (y, g) into max-log soft
bits for Gray-mapped square QAM with 2, 4, 6, 8 or 10 bits. The decision
thresholds of each axis are scaled by g, so the unit contains no division.
It accepts one item in every cycle and returns every item exactly 16 cycles
later, with its SOS, EOS, subcarrier index and CSI. The symbol mode sends y
and g in place of the soft bits. ``vz_demap_lane`` computes one soft bit and
is instantiated ten times.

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
mrc_g             MRC_G_W      in    g, unsigned
mrc_desc          DESC_W       in    descriptor, valid with mrc_sos
dm_valid          1            out   item present
dm_sos, _eos      1            out   first and last item
dm_sc             SC_W         out   subcarrier index
dm_data           SB_DATA_W    out   TDATA of the soft-bit beat
dm_csi            CSI_W        out   channel state information
dm_desc           DESC_W       out   descriptor, updated with dm_sos and held
================  ===========  ====  ===============================================

The modulation (descriptor field M), the scale and the mode are registered
when the SOS item enters and apply to every item of that symbol, so a
register write in mid-symbol takes effect at the next symbol. Modulation
codes 5 to 7 are never committed and demap as 1024-QAM. A new SOS must not
enter while the previous SOS item is still in the pipeline (16 cycles), which
the combiner guarantees because a symbol holds at least 173 items.

Arithmetic
----------

Each axis has M = 2^m levels (m = 1 to 5 bits per axis) at l·c with l odd
from -(M-1) to M-1 and c = sqrt(3 / (2(M² - 1))). The metric of level l is
f(l) = g·c²·l² - 2·c·l·y, which differs from |y - g·c·l|²/g by a term common
to all levels, so the max-log LLR of a bit is min f over the levels with the
bit at 1 minus min f over the levels with the bit at 0. All steps below are
exact integer operations on the values at the ports.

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

1. Threshold unit u = floor(g·C / 2^12), which is c·g with four fraction
   bits (22 bits unsigned). Scale gain G = floor(C·s / 2^6) (18 bits).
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
   y. The lane forms e = u·t - Y, then a = e·d, which is never negative.
4. a is clamped to 2^25 - 1. Because G is at least 39 for any s ≥ 1, a
   clamped value always saturates the result.
5. P = a·G, split into the partial products of a[17:0] and a[24:18].
6. Magnitude = min(31, floor(P / 2^25) + bit 24 of P), that is, P / 2^25
   rounded half up and saturated.
7. The Gray label bit of level j at p is j_p XOR j_(p+1) (j_m = 0). The soft
   bit is +magnitude when that label bit is 0 and -magnitude when it is 1, so
   a positive soft bit means the bit is more likely 0.

The result is LLR = sat31(round(f_diff · s / 2^13)) to within the rounding of
u and G, with f_diff the float max-log metric difference in the units of y
and g. The scale register is therefore an unsigned Q4.4 number: the reset
value 16 (1.0) gives one soft-bit step per 2^9 units of f_diff. Soft bits are
six-bit two's complement in the range -31 to +31; -32 never occurs, and
s = 0 gives all zeros.

The LLR of label bit b_i goes to TDATA bits [6i+5:6i]. Bits b0 to b(m-1)
are the in-phase label from its most significant bit down, and b(m) to
b(2m-1) the quadrature label the same way, as in the bit order of the
signal format. TDATA bits above 12m are zero.

The CSI is the top of g: 255 when g[17] is set, otherwise g[16:9].

Symbol mode
-----------

With the mode taken as 1 at the SOS, TDATA carries y and g of every item.
Bit 63 of TDATA is the mode bit, set in symbol mode and clear in soft-bit
mode, so every beat identifies its own layout. The table gives the symbol
mode layout.

===========  ===========================
TDATA bits   Content
===========  ===========================
17:0         y in-phase, two's complement
35:18        y quadrature, two's complement
53:36        g, unsigned
62:54        zero
63           1 (symbol mode)
===========  ===========================

The output buffer copies bit 63 into the symbol-mode flag of TUSER.

Reset
-----

``rst_n`` clears the valid, SOS and EOS pipeline, the output markers, the
held descriptor and the symbol context (scale 0, QPSK, soft-bit mode), so
nothing leaves the unit in the 16 cycles after reset except items that
entered after it. An item in the first cycle after reset is processed
normally.

Bound checks
------------

``vz_demap_sva`` asserts SOS and EOS only on valid items, one SOS in flight,
the fixed latency of valid and SOS, and zero padding bits in both layouts.
