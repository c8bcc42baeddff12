Pipelined CORDIC
================

``vz_cordic`` is a shared pipelined CORDIC with one micro-rotation per
stage. It accepts one item in every cycle and returns each result a fixed
number of cycles later. Every item selects its own mode, so vectoring and
rotation items can be mixed in one stream. The acquisition, the input stage
NCO and the subblock correlator instantiate it.

Parameters and ports
--------------------

The table lists the parameters.

==========  =======  =========================================================
Parameter   Default  Meaning
==========  =======  =========================================================
IN_W        18       width of x and y, two's complement
ANGLE_W     16       width of the angle, two's complement fraction of pi
STAGES      16       number of micro-rotations (at most 24)
==========  =======  =========================================================

The table lists the ports.

==============  ===========  ====  ============================================
Port            Width        Dir   Meaning
==============  ===========  ====  ============================================
clk             1            in    clock
rst_n           1            in    asynchronous reset, active low
in_valid        1            in    item present
in_rotate       1            in    1 rotation, 0 vectoring
in_x, in_y      IN_W         in    input vector
in_angle        ANGLE_W      in    rotation angle (ignored in vectoring)
out_valid       1            out   result present
out_x, out_y    IN_W         out   result vector, saturated
out_angle       ANGLE_W      out   vectoring angle or rotation residual
==============  ===========  ====  ============================================

An angle a stands for a·pi/2^(ANGLE_W-1) radians, so the code range covers
[-pi, pi) and angle arithmetic wraps modulo 2·pi.

Function
--------

In vectoring mode the result is out_angle = atan2(y, x) and
out_x = K·sqrt(x² + y²), with out_y close to zero. The angle covers the full
circle. An input on the negative real axis returns the code of -pi, and the
zero vector returns angle 0.

In rotation mode the result is (out_x, out_y) = K·R(angle)·(x, y), where R is
the counter-clockwise rotation by the angle. out_angle is the residual angle
left after the last stage and is close to zero.

K is the CORDIC gain, the product of sqrt(1 + 2^-2i) over the stages. It is
1.6467603 for 16 stages and agrees with that value to seven digits for any
larger count. Neither mode compensates it. A user that needs unit gain must
scale by 1/K = 0.6072529 itself.

Arithmetic
----------

The datapath is fixed by the following steps, which a bit-exact model follows.

1. x and y are sign-extended by two bits and given three fraction guard bits
   (IN_W + 5 bits). The angle accumulator z has three fraction guard bits
   (ANGLE_W + 3 bits, wrapping).
2. Quadrant fold. In vectoring mode an input with x < 0 is negated and z
   starts at the code of pi, otherwise z starts at 0. In rotation mode an
   angle whose two top bits differ (\|angle\| >= pi/2) negates the input and
   starts z at angle + pi, otherwise z starts at the angle.
3. Stage i (i = 0 to STAGES-1) turns counter-clockwise when z >= 0 in
   rotation mode or y < 0 in vectoring mode. A counter-clockwise step computes
   x - (y >> i), y + (x >> i) and z - a(i), the other step
   x + (y >> i), y - (x >> i) and z + a(i). Shifts are arithmetic (floor).
4. a(i) = round(atan(2^-i)/pi·2^31), rounded again to the guard-bit scale by
   adding 2^(31-(ANGLE_W+3)) and shifting right by 32-(ANGLE_W+3).
5. Output. x and y are rounded by adding 4 and shifting right by three
   (floor), then saturated to IN_W bits. The angle is rounded the same way and
   wraps.

The internal width never overflows for any input, because K·sqrt(2) < 4.
out_x and out_y saturate only when K times the input magnitude exceeds
2^(IN_W-1) - 1. A user that needs the magnitude must keep the input below
2^(IN_W-1)/1.6468.

Latency and reset
-----------------

The latency is STAGES + 2 cycles, from the clock edge that samples in_valid to
the edge after which out_valid is high (18 cycles with 16 stages). Only the
valid pipeline is reset. A reset drops every item in flight, and an item
presented in the first cycle after the reset ends is processed normally.
The bound checker ``vz_cordic_sva`` asserts this latency on every instance
and that out_valid stays low until the first item can have crossed the
pipeline.

Accuracy
--------

The table gives the bounds that the unit test checks against double-precision
results, for input magnitudes from 2^(IN_W-6) up to
(2^(IN_W-1) - 1)/(K·sqrt(2)). The angle LSB is pi/2^(ANGLE_W-1).

==================  =========================================================
Result              Bound
==================  =========================================================
vectoring angle     2.5 LSB
vectoring out_x     2.5 units of the input scale
rotation (x, y)     3 + K·\|v\|·2^(2-ANGLE_W), as a Euclidean distance
==================  =========================================================

Below a magnitude of 2^(IN_W-6) the angle error grows roughly in inverse
proportion to the magnitude, because the guard bits no longer carry the
residual. Users normalize their input before a vectoring item when the angle
matters.
