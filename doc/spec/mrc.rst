Combiner
========

``vz_mrc`` combines the antennas of every data subcarrier of a data symbol
with the weights the channel estimator sends at each symbol start. It forms
y = Σa wa·conj(Ha)·ra and G = Σa wa·\|Ha\|² over the enabled antennas, with
wa = 2^g/σa², so that y ≈ G·x for the unit-power constellation point x and G
is the post-combining SINR scaled by 2^g. G is computed from the channel and
noise-variance estimates and does not include the error of the channel
estimate itself. Preambles, pilots and guards are not forwarded. The unit has
no storage beyond its pipeline and accepts one item in every cycle.

Ports
-----

The table lists the ports. The estimator bus is described with the channel
estimator.

=====================  ============  ====  ================================================
Port                   Width         Dir   Meaning
=====================  ============  ====  ================================================
clk, rst_n             1             in    clock, asynchronous reset (active low)
in_ant_en              NUM_ANT       in    enabled antennas, a disabled one gets weight 0
ce_*                   bus           in    estimator output including ``ce_g_exp``
mrc_valid              1             out   one combined data subcarrier
mrc_sos, mrc_eos       1             out   first and last data subcarrier of the symbol
mrc_sc                 SC_W          out   subcarrier k
mrc_y_i, mrc_y_q       18            out   combined value, two's complement
mrc_g                  18            out   combined gain, unsigned
mrc_desc               DESC_W        out   descriptor, valid with mrc_sos
=====================  ============  ====  ================================================

``mrc_desc`` is the symbol's descriptor with the block-exponent field replaced
by g (6-bit two's complement). The FD block exponent has no meaning after the
combiner, and g lets a consumer recover the absolute SINR as G·2^-g.

Arithmetic
----------

The weights of a symbol are taken with its ``ce_sos`` and apply from that
item on. The output shift, the data-symbol flag and the descriptor of a symbol
are kept in one of two context banks, and every item carries the bank of its
own symbol down the pipeline. A symbol can therefore follow the previous one
without a gap, and the last subcarrier of a symbol leaves with that symbol's
descriptor. Let m and e be the weight mantissa and exponent of an antenna and
Emin the smallest e of an enabled antenna with m ≠ 0 (63 if there is none).
For each item of antenna a:

1. u = round(m·h >> s), s = 14 + min(e - Emin, 31), saturated to 18 bits
   (round adds 2^(s-1) and shifts arithmetically),
2. ty = (ui·ri + uq·rq) + j(ui·rq - uq·ri) and tg = ui·hi + uq·hq,
3. the sums over the antennas of a subcarrier (40 bits),
4. y = round(Σty·2^(14-Emin)) and G = round(Σtg·2^(14-Emin)), a right shift
   with rounding when Emin > 14 and a left shift otherwise, then y is
   saturated to ±(2^17 - 1) and -2^17, and G to 0 to 2^18 - 1.

Because every weight carries 2^g from the estimator, the mean of G lies
between 2^8 and 2^12 whatever the input level, and a change of block exponent
between symbols leaves G unchanged.

Output Timing
-------------

One subcarrier is held back so that the last data subcarrier can carry
``mrc_eos``. A combined subcarrier leaves when the next one is ready, and the
held one leaves when ``ce_eos`` passes the accumulator. There is at most one
output every second cycle and at most one per subcarrier. A reset drops the
held subcarrier and everything in the pipeline. Items after a reset are
combined with the weights of the next ``ce_sos``.

Verification
------------

The table lists the unit tests, which run on both builds against the
bit-exact model. The estimator tests also check the combiner on their own
streams.

====================  ===========================================================
Test                  Checks
====================  ===========================================================
random_symbols        random channels, weights with exponent spreads up to 40,
                      dense input and one subcarrier per four cycles
symbols_back_to_back  symbols and preambles with no gap between them, each
                      item with its own symbol's scale and descriptor
disabled_antennas     in_ant_en overrides the weight
saturation            full-scale input and large weights saturate y and G
reset_mid_symbol      a reset inside a symbol drops it, the next one is exact
====================  ===========================================================
