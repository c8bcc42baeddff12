=====================================
Vicenza-OFDMRX Receiver Specification
=====================================

.. sectnum::

Signal Format
=============

Frame
-----

A frame is one preamble symbol followed by K data symbols (K from 1 to 255).
Every symbol is a cyclic prefix of L samples followed by a body of N samples.
Frames follow each other with no gap. The table gives the legal parameter
values.

============  ==============================  ======================
Parameter     Legal values                    Code
============  ==============================  ======================
N             256, 512, 1,024, 2,048, 4,096   log2(N) - 8
L             multiple of 8, B <= L <= N/4    L/8
B             8, 16, 32                       0, 1, 2
D             6, 12, 24                       0, 1, 2
modulation    QPSK, 16, 64, 256, 1024-QAM     0 to 4 (bits/2 - 1)
K             1 to 255                        K
============  ==============================  ======================

N must not exceed the build's maximum (4,096 in the large build, 2,048 in the
small one). A configuration that breaks any rule of the table is illegal.

Subcarriers
-----------

Subcarrier k runs from -N/2 to N/2-1. The used band is 1 <= \|k\| <= Ku with
Ku = 13N/32, so Ku is 104, 208, 416, 832 and 1,664 for the five sizes.
Subcarrier 0 and the subcarriers outside the used band are guards and carry
zero.

Reference sequence
------------------

Preamble and pilot values come from one binary sequence c(m) produced by an
11-bit Fibonacci LFSR with polynomial x^11 + x^9 + 1. The state s[10:0] is set
to all ones at the start of every symbol. Each step computes f = s[10] XOR s[8],
outputs c(m) = f and shifts s to {s[9:0], f}. Step m = 0 belongs to subcarrier
k = -N/2 and the sequence advances once per subcarrier, so the value at
subcarrier k is c(k + N/2). The reference value is p(k) = 1 - 2c(k + N/2).

Preamble
--------

The preamble carries p(k) at every even subcarrier of the used band and zero
elsewhere. Its body therefore consists of two identical halves of N/2 samples.

Pilots
------

Data symbol j (j = 1 to K within the frame) has the stagger phase
s = (j - 1) mod 3 and the pilot offset o = s·D/3. Its pilots are the used
subcarriers with (k - o) mod D = 0 (mathematical modulo, never negative), and
each pilot carries p(k). Over three consecutive data symbols the pilots cover
every multiple of D/3 in the used band. Subcarrier 0 is a multiple of D/3 but
carries no pilot and no preamble value.

Data subcarriers and bit order
------------------------------

Every used subcarrier of a data symbol that is not a pilot is a data
subcarrier. Data subcarriers take bits in increasing k. A modulation of m bits
(m = 2, 4, 6, 8 or 10) takes the next m bits b0 to b(m-1) of the symbol's bit
stream. Bits b0 to b(m/2-1) select the in-phase level (b0 is the most
significant) and the remaining m/2 bits select the quadrature level in the same
way.

On each axis the m/2 bits form the unsigned integer u. The level index is the
Gray inverse j = u XOR (u >> 1) XOR (u >> 2) ..., so neighbouring levels differ
in one bit, and the level is a = (2j - (M - 1))·c with M = 2^(m/2) and
c = sqrt(3 / (2(M² - 1))). The constellation then has unit mean power.

A soft bit is positive when the bit is more likely 0.

Time base
---------

The input stage counts sample groups (one sample of every antenna) in a
32-bit time base that wraps. Every position in the receiver is a time-base
value, and every comparison of two positions uses their difference modulo 2^32
as a signed number.
