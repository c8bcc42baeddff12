FFT
===

``vz_fft`` is a radix-2² single-path delay feedback (SDF) FFT whose size is
chosen per symbol, from 256 points up to 2^LOG2_NMAX. The antennas share one
datapath: the items of a sample group pass every stage in consecutive cycles,
and every delay line holds 2^d groups of NUM_ANT items, so each antenna only
meets its own samples. A fixed scaling schedule keeps the datapath at 18 bits,
a reorder RAM returns the bins in natural order, and each symbol leaves with
one block exponent common to all antennas.

Ports
-----

The table lists the ports. Widths come from ``vz_ports.vh``.

==============  ============  ====  ===========================================
Port            Width         Dir   Meaning
==============  ============  ====  ===========================================
clk             1             in    clock
rst_n           1             in    asynchronous reset, active low
win_push        1             in    advance the pipeline by one item
win_valid       1             in    the item is a sample (else a bubble)
win_sos         1             in    first item of a window
win_slot        2             in    antenna of the item
win_i, win_q    16            in    sample, two's complement
win_desc        DESC_W        in    symbol descriptor, taken with win_sos
fft_valid       1             out   item present
fft_sos         1             out   first item of a symbol
fft_eos         1             out   last item of a symbol
fft_sc          13            out   subcarrier k, two's complement
fft_ant         2             out   antenna
fft_i, fft_q    16            out   mantissa, two's complement
fft_desc        DESC_W        out   descriptor, valid with fft_sos
fft_sat         1             out   one-cycle pulse with fft_sos of a
                                    saturated symbol
==============  ============  ====  ===========================================

Input rules
-----------

The pipeline advances on pushes only. Items are pushed as whole sample
groups: slots 0 to NUM_ANT-1 in consecutive cycles, the same win_valid on all
of them, and at most one group per four-cycle frame, always on the same frame
phase. A window is exactly N valid groups with win_sos on slot 0 of the first.
Groups without win_valid are bubbles. They are never combined with samples and
are dropped at the output. A held frame (no push) inside a window stops the
whole pipeline, so the items keep their places.

The descriptor is taken from win_desc with win_sos, except ``FLAG_ABORT``.
Window control sets that flag in win_desc partway through a window when it
completes the window with zero groups after a loss of lock, so the unit ORs it
over every valid push of the window, from win_sos to the last item of group
N-1. The output descriptor of the symbol carries the result. A flag present
only on bubbles outside a window is not taken.

The first groups of two consecutive windows must be at least 263 pushes
apart (the shortest symbol, N = 256 with L = 8 and one backward slip). The
descriptor FIFO is sized for that spacing. The bound checker asserts every rule
of this section.

Datapath
--------

Every sample enters as 4·x in an 18-bit two's complement word, so the full
16-bit input range fills the word. There are LOG2_NMAX butterfly stages, with
delays of 2^d groups for d = LOG2_NMAX-1 down to 0. Each stage counts the
valid groups of a symbol from its win_sos (position p). For a symbol of
N = 2^n points the steps are as follows.

1. A stage with d >= n passes every item through its delay line unchanged.
   Because p < N, the rule of step 2 never fires there, so no separate mode
   is stored. The N code travels with every item and is used at the output.
2. A stage with d < n stores the items of positions with bit d of p clear and
   sends out the line contents. For an item with bit d set it forms the
   butterfly with the line item a (position p - 2^d) and the new item b. When
   d is even and bit d+1 of p is set, b is replaced by -j·b first (BF2II).
   The stage sends out (a + b + 1) >> 1 and stores (a - b + 1) >> 1, each
   component saturated to 18 bits. Shifts are arithmetic (floor).
3. After the stages of delay 4, 16, 64, 256 and 1,024 groups (d = 2, 4, 6, 8,
   10) a multiplier rotates every item by W = cos t - j·sin t with
   t = 2·pi·e/4,096 and e = (p mod 2^d)·f·2^(10-d), where p is the item's
   position in the stream leaving the stage and f is 0, 2, 1 or 3 for
   floor(p/2^d) mod 4 equal to 0, 1, 2 or 3. For d >= n the exponent is
   always 0, and for an odd n the first active stage (d = n - 1) gets the full
   radix-2 twiddles from the same rule.
4. The twiddle components are round(2^16·cos) and round(2^16·sin) of the
   first octant (r = 0 to 512 of 4,096), mapped to the full circle by
   symmetry. The product is (v·W + 2^15) >> 16 per component, saturated to
   18 bits.
5. The pipeline leaves bin bitrev_n(i) at position i of the symbol.

The table gives the resulting schedule. Every active stage halves, so the
gain from the input sample to the 18-bit result v is 4/N for every size.

======  =============  ========================  ===========  ===========
N       active stages  multipliers that rotate   halvings     v / DFT
======  =============  ========================  ===========  ===========
256     d = 7 to 0     d = 6, 4, 2               8            2^-6
512     d = 8 to 0     d = 8, 6, 4, 2            9            2^-7
1,024   d = 9 to 0     d = 8, 6, 4, 2            10           2^-8
2,048   d = 10 to 0    d = 10, 8, 6, 4, 2        11           2^-9
4,096   d = 11 to 0    d = 10, 8, 6, 4, 2        12           2^-10
======  =============  ========================  ===========  ===========

Saturation
----------

The exact scaled partial results never exceed 4·max\|x\| in magnitude, so no
saturation occurs while every input sample satisfies \|x\| <= 32,760 (the
margin covers the rounding error given under `Error bound`_). Inputs outside that circle,
such as 32,767·(±1 ± j), can saturate in a multiplier. A symbol is saturated
when any butterfly or multiplier clamps one of its samples. The flag travels
with the items, ``FLAG_FFT_SAT`` is set in its output descriptor (an incoming
flag is kept), and fft_sat pulses once with its fft_sos. The clamp of the
normalization step is not counted.

Block floating point
--------------------

While a symbol is written into the reorder RAM the unit ORs the one's
complement magnitude (v, or ~v when negative) of both components of every
item of every antenna. Its bit length b (0 to 17) gives the normalization.

* For b <= 15 the mantissa is v·2^(15-b), exact.
* For b = 16 or 17 the mantissa is (v + 2^(b-16)) >> (b-15), and a positive
  result of 32,768 is clamped to 32,767.

The block exponent is bexp = n + b - 17, a 6-bit two's complement value in
``DESC_BEXP`` (-9 to 12). The output scale is then

   X_k ≈ mantissa · 2^bexp,  X_k = sum over m of x(m)·e^(-j·2·pi·k·m/N),

with x in input LSBs and k the value on fft_sc. The whole symbol is in the
RAM before its read starts (see `Reorder and latency`_), so the exponent is known before the
first item leaves.

Error bound
-----------

For every symbol without ``FLAG_FFT_SAT``, every subcarrier and every antenna,
the output meets

   \|mantissa·2^bexp - X_k\| <= 2^(n-2)·(n/sqrt(2) + T(n)·(1/sqrt(2) + 2)) + E

where T(n) = floor((n-1)/2) is the number of rotating multipliers and
E = 2^bexp when bexp >= n - 1 (the normalization rounds) and 0 otherwise.
Each butterfly adds at most 1/sqrt(2) of rounding, each rotation
1/sqrt(2) of rounding and at most 2 from the table error (2^-17 per
component on a value of at most 2^17·sqrt(2)), and a halving stage never
enlarges an earlier error. The testbench checks this bound on every symbol
against NumPy's double-precision FFT of the same 16-bit samples.

Reorder and latency
-------------------

The reorder RAM holds 2·2^LOG2_NMAX groups and is addressed by the count of
groups (bubbles included) arriving from the last stage, modulo its size.
Every symbol is read in natural order from k = -N/2, one group per arriving
group, starting 2^LOG2_NMAX groups after its first group was written. Output
j of a symbol reads the entry written at bitrev_n(j) XOR 1 after its first.
Because N <= 2^LOG2_NMAX, the symbol is complete when its read starts, reads of
consecutive symbols never overlap, and an entry is read before it is
overwritten, whatever the size sequence. A size change needs no gap: the old
size drains through the stages while the new one fills.

If the first group of a symbol is push number P at the input, the item of
group j and antenna a appears on the output 3·LOG2_NMAX + 50 + a cycles after
input push number P + 2^(LOG2_NMAX+1) - 1 + j. The table gives the
constant for both builds. Input holds add their own cycles, so the latency is
constant when counted in pushes.

=========  =======================  ===================================
Build      pushes (groups)          extra cycles after the last push
=========  =======================  ===================================
large      8,191                    86
small      4,095                    83
=========  =======================  ===================================

Descriptors wait in an in-order FIFO from the cycle after the last push of
their window to the start of the read. Until then the unit holds the win_sos
descriptor and the abort OR in registers. The FIFO depth is
ceil((2·2^LOG2_NMAX + pipeline groups)/263) + 1, which is 33 in the large
build and 17 in the small one. This bound counts the wait from win_sos, so it
covers the shorter wait from the last push, and an assertion checks that the
FIFO never overflows. A second queue of 17 (large) or 9 (small) entries
carries the first address, N code, peak and saturation flag of each written
symbol to the read side.

Reset
-----

rst_n clears every pointer, counter, queue and valid bit. Symbols in flight
are lost and no partial symbol is sent. A window may start in the first cycle
after the reset ends. Delay-line and reorder storage is not cleared: each
delay line returns bubbles until its read pointer has wrapped once after the
reset, and the reorder RAM is only read at entries written since.

Memories
--------

The table lists the storage of both builds. A delay line word is one group
(NUM_ANT items of 37 bits and 5 bits of group data) in a one-port RAM, or one
item of 42 bits in a register file. The one-port lines take one read at the
first item of a group and one write three cycles after the last, on different
frame phases.

====================  ==============================  ==============================
Storage               large (NUM_ANT 4)               small (NUM_ANT 2)
====================  ==============================  ==============================
one-port delay lines  d = 11 to 5, 4,064 × 153 bits   d = 10 to 6, 1,984 × 79 bits
register-file lines   d = 4 to 0, 124 × 42 bits       d = 5 to 0, 126 × 42 bits
reorder RAM           8,192 × 144 bits                4,096 × 72 bits
twiddle table         513 × 36 bits, per multiplier   same
descriptor FIFO       33 × 92 bits                    17 × 92 bits
====================  ==============================  ==============================

Pipelining
----------

Each butterfly stage takes three cycles (line read and position, one 19-bit
add with a 2:1 mux, rounding and saturation). Each multiplier takes eight
(position, exponent add, octant fold, table, quadrant sign, 18×18 products,
37-bit sum, rounding and saturation). The input register adds one cycle and
the reorder nine, which gives the constant of `Reorder and latency`_.

The unit was synthesized alone for both builds at the slow corner. The
synthesis estimate of the layout meets the 2,604 ps clock with 6 ps to spare in
the large build and 23 ps in the small one, and the 18×18 products of the
multipliers are the longest paths. The unit has not been placed and routed.

Verification
------------

The testbench (``dv/unit/fft``) plays stimulus files through a Verilog player
and compares the captured output in Python with the bit-exact model
``vzmodel.fft`` and with NumPy's FFT. Every test starts from a random state of
the unit's storage and checks every item, its cycle, its subcarrier and
antenna, the descriptor and the saturation pulse of every symbol. The table
lists the tests. Each runs on both builds under the event simulator and under
Verilator.

=============================  ==============================================
Test                           What it checks
=============================  ==============================================
sizes_random_and_tones         every size with Gaussian data (2^12 RMS), data
                               uniform in the full-scale disk and full-scale
                               tones, random gaps, no saturation
size_sequence_short_prefix     sizes 4,096 → 256 → 4,096 (2,048 → 256 → 2,048
                               in the small build) and random sizes, all at
                               L = 8, then 256-point symbols 263 pushes apart
                               until the descriptor FIFO holds 31 of 33 (15 of
                               17), constant latency, order, descriptors
bubbles_and_holds              held frames inside windows, gaps of 7 to 40
                               bubbles, holds between windows
saturation_count               overload symbols flagged and pulsed once,
                               clean neighbours not flagged, incoming flag kept
reset_mid_symbol               reset inside a window, the rest of that window
                               pushed without its start, reset with a symbol
                               in flight, window on the first cycle after a
                               reset
abort_mid_window               FLAG_ABORT rising in win_desc partway through
                               windows of 256 to 2^LOG2_NMAX points (after
                               the first group, at a third, on the last
                               group) with zero groups from there on and the
                               flag kept on the following bubbles. Those
                               symbols leave with the flag, their neighbours
                               without it, and a flag present at win_sos is
                               kept. Mantissas are checked bit-exact
=============================  ==============================================

The largest error seen in these runs was 0.27 of the `Error bound`_.
``make test-fft`` runs the CI share (about one and a half minutes on one
core for both builds). ``make test-fft TB_RUNS="small_long large_long"`` runs
the same tests with more symbols (four times as many in the size sweep), which
is kept out of CI.
