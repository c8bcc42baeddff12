Transform Engine
================

``vz_chest_engine`` computes the inverse and forward transforms of the
DFT-domain channel interpolation. It is a radix-2² single-path delay feedback
(SDF) pipeline built from the FFT's stage, twiddle and delay-line modules, for
sizes M = 2^m from 32 to 2^(LOG2_NMAX-1) chosen per pass. The antennas share
one datapath and the engine takes one item in every cycle. Stages above the
pass size are bypassed, so the latency scales with M. Outputs leave in
bit-reversed order with the raw 18-bit values. An inverse pass halves at
every stage and reports the peak bit length of its output, and a forward pass
uses one fixed scaling schedule chosen by M, so all forward passes of a set
share one scale.

The datapath word is 18 bits per component (36 bits per complex value), the
FFT's width. Inputs enter as 4·x, every 18×18 product of the twiddle
multipliers fits one pipeline stage at 384 MHz, and the FFT's twiddle table
is used unchanged. The estimate-set path reduces the 18-bit results to its
own 16-bit words.

Ports
-----

The table lists the ports. NUM_ANT is 2 or 4, and LOG2_NMAX is 11 or 12.

================  ============  ====  ===============================================
Port              Width         Dir   Meaning
================  ============  ====  ===============================================
clk               1             in    clock
rst_n             1             in    asynchronous reset, active low
eng_slot          2             out   slot of an item taken in this cycle
eng_valid         1             in    input item present
eng_first         1             in    item 0 of a pass (group 0, antenna 0)
eng_log2m         4             in    m = log2 M (5 to LOG2_NMAX-1), with eng_first
eng_inverse       1             in    inverse pass, with eng_first
eng_fixed         1             in    fixed scaling schedule, with eng_first
eng_i, eng_q      16            in    input value, two's complement
eng_abandon       1             in    drop every pass in flight
eng_busy          1             out   a pass is in flight
res_valid         1             out   output item present
res_first         1             out   position 0, antenna 0 of a pass
res_last          1             out   position M-1, antenna NUM_ANT-1 of a pass
res_ant           2             out   antenna of the item
res_i, res_q      18            out   output value v, two's complement
res_sat           1             out   the item passed a saturation
res_done          1             out   one-cycle pulse after the last item of a pass
res_exp           5             out   peak bit length b of the pass, with res_done
res_sat_count     LOG2_NMAX+2   out   saturated items of the pass, with res_done
================  ============  ====  ===============================================

res_exp and res_sat_count hold their values until the next res_done.

Passes and Handshake
--------------------

A pass is M groups of NUM_ANT items. Group n (n = 0 to M-1) carries input
x_a(n) of every antenna a in NUM_ANT consecutive cycles, antenna 0 first, and
the groups follow each other with no gap. The input of a pass therefore takes
exactly M·NUM_ANT consecutive cycles with eng_valid high, the first of them
with eng_first. Disabled antennas carry zero.

eng_slot counts 0 to NUM_ANT-1 in every cycle from reset. The item taken in a
cycle belongs to antenna eng_slot, so eng_first is only allowed where eng_slot
is 0. The stage delay lines need this fixed phase, and holding it also keeps
the latency constant.

The configuration (eng_log2m, eng_inverse, eng_fixed) is taken with
eng_first. The rules for starting a pass are as follows.

1. While eng_busy is low, a pass of any configuration may start.
2. While eng_busy is high, a pass may start only with the configuration of
   the passes in flight, and not before the cycle after the last input item
   of the previous pass. Passes of one configuration can therefore follow
   each other back to back.
3. eng_valid is low outside the input cycles of a pass.

eng_busy rises in the cycle after eng_first and falls in the cycle after the
res_done of the last pass in flight. A set thus runs its inverse pass,
waits for its res_done (rule 1 then allows the change to the forward
configuration) and feeds its G forward passes back to back.

An eng_abandon pulse drops every pass in flight, including one whose input
is incomplete. eng_busy is low in the next cycle, and a pass of any
configuration may start from that cycle. From that cycle on, no res_valid,
res_last or res_done of a dropped pass appears, and res_exp and
res_sat_count keep their values. Items of a dropped pass may still be inside
the delay lines, but they leave ahead of the next pass and are never combined
with its items, so the outputs of the next pass are exactly those of a pass
that started from reset.

Arithmetic
----------

Every input component enters as 4·x in an 18-bit word. An inverse pass
exchanges the in-phase and quadrature components at the input, and again at
the output, so the stages always compute the forward transform. The exchange
is exact, because swap(DFT(swap(x))) is the unnormalized inverse DFT of x.
The steps below then act on the swapped values.

1. The pass enters the stage of delay 2^(m-1) groups. The stages of larger
   delay and their multipliers are bypassed. The active stages have delays
   2^d groups for d = m-1 down to 0.
2. Each stage counts the groups of the pass from its first item (position p).
   It stores the items of positions with bit d of p clear. For an item with
   bit d set it takes the stored item a (position p - 2^d) and the new item
   b. When d is even and bit d+1 of p is set, b is replaced by -j·b first.
   The sums S = a + b and differences T = a - b are exact 19-bit values per
   component.
3. A halving stage sends (S + 1) >> 1 and stores (T + 1) >> 1 (arithmetic
   shift, so rounding is half up). A keeping stage sends S and stores T. Both
   saturate each component to the 18-bit range. The stored value leaves
   2^d groups later, so the stage output at position p is the result for the
   pair (p, p + 2^d) when bit d of p is clear and the stored value of the
   pair (p - 2^d, p) when it is set.
4. After the active stages with d = 2, 4, 6, 8 and 10 a multiplier rotates
   every item by the FFT's twiddle rule (steps 3 and 4 of its datapath) with
   the same table, rounding and saturation.
5. The pipeline leaves transform bin (forward) or tap (inverse)
   bitrev_m(q) at output position q.

A pass without eng_fixed is a halving pass, in which every active stage
halves, whatever the direction. With eng_fixed, the stages with d < k(M),
k(M) = floor(m/2), keep and the others halve, so the first s(M) = m - k(M)
active stages halve. The result is

   v_a(q) ≈ 4·2^-s · sum over n of x_a(n)·exp(∓j·2·pi·n·bitrev_m(q)/M)

with the minus sign for a forward pass and the plus sign for an inverse pass,
and s = m for a halving pass. The table gives the schedule for every size.
The last column is the largest input magnitude \|x\| for which no
saturation can occur on a fixed-schedule pass, from the error bound below.

=====  ==  ==============  ================  ==========  ===  ===  ============
M      m   active stages   rotating          keeping     s    k    safe \|x\|
                           multipliers       stages
=====  ==  ==============  ================  ==========  ===  ===  ============
32     5   d = 4 to 0      d = 4, 2          d = 1, 0    3    2    8,190
64     6   d = 5 to 0      d = 4, 2          d = 2 to 0  3    3    4,094
128    7   d = 6 to 0      d = 6, 4, 2       d = 2 to 0  4    3    4,093
256    8   d = 7 to 0      d = 6, 4, 2       d = 3 to 0  4    4    2,045
512    9   d = 8 to 0      d = 8, 6, 4, 2    d = 3 to 0  5    4    2,044
1,024  10  d = 9 to 0      d = 8, 6, 4, 2    d = 4 to 0  5    5    1,021
2,048  11  d = 10 to 0     d = 10 to 2       d = 4 to 0  6    5    1,020
=====  ==  ==============  ================  ==========  ===  ===  ============

On a halving pass the exact partial results never exceed 4·max\|x\|, so no
saturation occurs while every input satisfies \|x\| <= 32,760, as in the FFT.
Halving the first stages keeps every exact partial result of a fixed-schedule
pass at most 4·2^k·max\|x\|, so only values that grow in the keeping stages
can saturate.

An item saturates when any butterfly or multiplier clamps one of its
components. The flag travels with the item and is ORed into both results of
every butterfly it enters, so every item computed from a clamped value
leaves with res_sat set. res_sat_count is the number of output items of the
pass with res_sat set.

The peak bit length b (0 to 17) is the bit length of the OR of the one's
complement magnitudes (v, or ~v when negative) of both components of every
output item of every antenna of the pass. It is reported on every pass. A
left shift by 16 - b brings the largest component of the pass to a 16-bit
magnitude.

Error Bound
-----------

For every pass without a saturated item, every antenna and every output
position, the result meets

   \|v_a(q) - V_a(q)\| <= E

where V_a(q) is the right-hand side of the result formula computed in double
precision (NumPy's FFT of the same 16-bit inputs, scaled by 4·2^-s and
taken at bin bitrev_m(q), with the conjugate form on an inverse pass). With
K(d) = min(d, k) on a fixed-schedule pass and 0 on a halving pass,

   E = sum over halving stages of 2^K(d)/sqrt(2)
       + sum over rotating multipliers of 2^K(d)·(1/sqrt(2) + 2).

Each halving stage rounds by at most 1/sqrt(2). Each multiplier rounds by at
most 1/sqrt(2) and adds at most 2 from the table error (2^-17 per component
on a value of at most 2^17·sqrt(2)). A halving stage never enlarges an
earlier error, a multiplier enlarges it by at most a factor 1 + 2^-16, and a
keeping stage at most doubles it. K(d) counts the keeping stages after the
stage or multiplier of delay 2^d. The table lists E in output LSBs, rounded
up, with the factor of every multiplier included.

=====  =============  ==================
M      halving pass   fixed-schedule pass
=====  =============  ==================
32     9.0            30.2
64     9.7            49.5
128    13.1           76.8
256    13.8           142.8
512    17.2           197.4
1,024  17.9           340.6
2,048  21.4           449.9
=====  =============  ==================

The bound is a worst case over every input. Rounding errors of random data
add in power, so typical errors are far smaller.

Output Order and Latency
------------------------

The output of a pass is M·NUM_ANT items in consecutive cycles. Position q
(q = 0 to M-1) carries bin or tap bitrev_m(q) of every antenna in NUM_ANT
consecutive cycles, antenna 0 first. res_first marks position 0 of antenna 0
and res_last position M-1 of antenna NUM_ANT-1.

If eng_first is in cycle c0, the item of position q and antenna a is on the
output in cycle c0 + (M - 1 + q)·NUM_ANT + a + P(m), and res_done follows
res_last by one cycle, in cycle c0 + (2M - 1)·NUM_ANT + P(m). Both are exact
and constant for each M. P(m) = 2 + δ(m) + 3m + 8·floor((m - 1)/2) counts
the input and output registers, three cycles per active stage and eight per
active multiplier. δ(m) (0 to NUM_ANT-1) aligns the bypass path to the slot
phase of the bypassed stages. The table gives the figures for both builds.

=====  =========  ===========  ==============  =========  ===========  ==============
M      large P    large first  large res_done  small P    small first  small res_done
=====  =========  ===========  ==============  =========  ===========  ==============
32     35         159          287             34         96           160
64     39         291          547             36         162          290
128    47         555          1,067           48         302          558
256    51         1,071        2,095           50         560          1,072
512    63         2,107        4,155           62         1,084        2,108
1,024  67         4,159        8,255           64         2,110        4,158
2,048  75         8,263        16,455          n/a        n/a          n/a
=====  =========  ===========  ==============  =========  ===========  ==============

"first" is the cycle of the first output item after c0, and "res_done" the
cycle of res_done after c0. When G forward passes follow each other back to
back, the res_done of the last one comes (G + 1)·M·NUM_ANT - NUM_ANT + P(m)
cycles after the first item of the first one. A set of one inverse pass and
G = N/M forward passes therefore takes about NUM_ANT·(3M + N) cycles.

Reset
-----

rst_n clears every counter, flag and valid bit. Delay-line storage is not
cleared. Each delay line returns bubbles until its read pointer has wrapped
once after the reset, so a pass may start in the first cycle after the reset
ends with eng_slot 0.

Memories
--------

The table lists the storage of both builds. A one-port line word holds one
group (NUM_ANT items of 37 bits and 5 bits of group data), and a
register-file line holds one item of 42 bits per word. The lines of the
small build's stage of one group are held in registers, because the
butterfly needs its partner two cycles after it arrives, which is shorter
than the three-cycle feedback path of the FFT stage.

====================  ==============================  ==============================
Storage               large (NUM_ANT 4)               small (NUM_ANT 2)
====================  ==============================  ==============================
one-port delay lines  d = 10 to 5, 2,016 × 153 bits   d = 9 to 6, 960 × 79 bits
register-file lines   d = 4 to 0, 124 × 42 bits       d = 5 to 1, 124 × 42 bits
register pair stage   none                            d = 0, in registers
twiddle table         513 × 36 bits, per multiplier   same
====================  ==============================  ==============================

The one-port lines take 308,448 bits in the large build and 75,840 bits in
the small one.

Pipelining
----------

Each butterfly stage takes three cycles and each multiplier eight, as in the
FFT. The register pair stage of the small build takes three cycles too, so
both builds follow one latency formula. The input register, the bypass delay
δ(m) and the output register make up the rest of P(m). Every stage advances
in every cycle, so a pass drains without further input.

``make synth-unit UNIT=vz_chest_engine BUILD=small`` and ``BUILD=large``
synthesized the engine alone at the slow corner. The synthesis estimate of
the layout meets the 2,604 ps clock with 2 ps to spare in the small build
(46,122 cells, 10 RAM macros) and 1 ps in the large one (56,040 cells, 20 RAM
macros). As in the FFT, the 18×18 products of the multipliers are the
longest paths. The engine has not been placed and routed.
