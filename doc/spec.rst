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

Sampling-Clock Offset
---------------------

The sample clocks of transmitter and receiver may differ by an offset ε. The
receiver supports \|ε\| ≤ 400 ppm as long as the drift per symbol
\|ε\|·(N + L) is at most 1/2 sample. Every N 256 and 512 configuration
therefore supports the full 400 ppm, while N 4,096 with L 1,024 is limited
to 97 ppm. Window control and the rate seeds of the channel estimator are
designed for this range.

Receiver Structure
==================

The receiver is one streaming pipeline on ``clk``. Every antenna delivers at
most one sample every four cycles, so the time-domain path is a four-slot
time-division stream in which slot a of each four-cycle frame carries antenna
a. Nothing between the sample inputs and the output buffer can be stalled, and
every unit accepts one item in every cycle. Only the output buffer (soft bits)
and the report FIFO (reports) absorb backpressure.

Internal Buses
--------------

The units exchange the buses listed below. The descriptor layout is fixed in
``rtl/include/vz_desc.vh``.

================  ==========================================================
Bus               Content and timing
================  ==========================================================
TD                ``in_td_slot`` counts 0 to 3 in every cycle. A released
                  sample group fills one four-cycle frame with
                  ``in_td_valid`` high in slots 0 to NUM_ANT-1 and carries
                  the group's time base. Disabled antennas carry zeros.
taps              the TD bus after a fixed latency with the same slot's
                  samples N/2 and N groups earlier
region            one descriptor per tracked symbol ahead of its correlator
                  region: region start and end, scheduled prefix start,
                  first-after-lock flag and the symbol descriptor
estimates         one per region, offsets in samples from the scheduled
                  prefix start
FFT input         one push per used slot, a bubble outside windows, no push
                  for a missing group inside a window
FD                items from subcarrier -N/2 to N/2-1, the antennas of one
                  subcarrier as consecutive items, descriptor at the first
combined          one item per data subcarrier of a data symbol with y and G
                  in one scale
================  ==========================================================

Symbol Descriptor
-----------------

Window control creates one descriptor per windowed symbol and every unit
presents it with the first item of the symbol. The table lists its fields.

=============  =====  ========================================================
Field          Bits   Meaning
=============  =====  ========================================================
seq            16     symbol sequence number
frame          16     frame number
sym            8      symbol index in the frame (0 is the preamble)
tag            4      configuration tag
N, L, B, D, M  18     configuration codes of the signal format section
K              8      data symbols per frame
move           12     signed window move since the previous symbol, samples
flags          8      no ISI-free region, FFT saturation, abort, late
                      configuration, first of a configuration, first after
                      lock, tracking only (bits 0 to 6 in this order)
bexp           6      signed block exponent (FFT), combiner exponent after
                      the combiner
=============  =====  ========================================================

A tracking-only symbol is a data symbol of the frame found at lock that is
windowed so that the channel estimator's trackers can settle before the first
demodulated preamble. The channel estimator consumes it and emits no items for
it, and its report is marked as not demodulated.

.. include:: spec/input.rst
.. include:: spec/acq.rst
.. include:: spec/sbc.rst
.. include:: spec/win.rst
.. include:: spec/seq.rst
.. include:: spec/fft.rst
.. include:: spec/chest.rst
.. include:: spec/chest_dft.rst
.. include:: spec/chest_engine.rst
.. include:: spec/mrc.rst
.. include:: spec/demap.rst
.. include:: spec/obuf.rst
.. include:: spec/report.rst
.. include:: spec/regs.rst
.. include:: spec/cordic.rst

Memories
========

Every RAM of the units is an instance of one of two wrappers in
``rtl/common``. ``vz_ram_sp`` has one port for reads and writes, and
``vz_ram_dp`` has one read port and one write port. Arrays above 4,096 bits
are tiled from the ASAP7 RAM macros and smaller ones are flip-flops. A read
returns its word in the next cycle, and rd_data holds that word until the
next read. A read and a write of one address in the same cycle of
``vz_ram_dp`` return the old word. The table lists the ports.

==========  ============  =====================  ===============================
Wrapper     Port          Width                  Meaning
==========  ============  =====================  ===============================
both        clk           1                      clock
both        rst_n         1                      asynchronous reset, active low
vz_ram_sp   en            1                      access in this cycle
vz_ram_sp   wr_en         1                      the access is a write
vz_ram_sp   addr          ADDR_W                 word address
vz_ram_dp   wr_en         1                      write in this cycle
vz_ram_dp   wr_addr       ADDR_W                 write address
vz_ram_dp   rd_en         1                      read in this cycle
vz_ram_dp   rd_addr       ADDR_W                 read address
both        wr_data       WIDTH                  word written
both        rd_data       WIDTH                  word of the last read
==========  ============  =====================  ===============================

rst_n clears the read flag and the row select of the macro form, so the
select of rd_data is known from reset. The words and the held output are not
reset, and rd_data is unknown from reset until the first read. A user must
therefore take rd_data only after a read of its own since reset.

Errors
======

The table lists each error and its effect. Each error has a counter and an
interrupt status bit (see the interface specification).

===============================  ============================================
Error                            Effect
===============================  ============================================
input FIFO overflow              sample lost, counted per antenna, lock lost,
                                 search restarts
clipped input sample             counted per antenna
FFT saturation                   flagged in the descriptor and report,
                                 counted per symbol
no ISI-free region               flagged in the descriptor and report, window
                                 at the held prefix end L + E minus the
                                 smaller of backoff and B/2, within 0 to L,
                                 where E follows a later best-subblock end at
                                 once and an earlier one by one sample per
                                 estimate (window control), counted
missed preamble while locked     counted, lock lost after the programmed
                                 number in a row
illegal configuration commit     rejected, error status, interrupt
late configuration commit        applied at the next frame with the late flag
output buffer full at SOS        whole symbol dropped, counted, drop flag on
                                 the next delivered symbol
report half with the early-half  report dropped, counted, only after the
FIFO full                        report port was stalled (report assembler,
                                 Drops)
unmapped APB address             PSLVERR
===============================  ============================================

Throughput and Latency
======================

Every unit accepts one item in every cycle, so full-rate input on every
antenna never overflows the input stage while the receive path runs. The FFT
latency is 2·2^LOG2_NMAX pushes plus its pipeline for every size. At most
ceil((2·2^LOG2_NMAX + pipeline) / 263) + 1 symbols are in flight between the
FFT input and the channel estimator's output (33 in the large build, 17 in the
small one), where 263 groups is the shortest symbol spacing (N 256, L 8, one
backward schedule move). The FFT descriptor FIFO and the report assembler's
early-half FIFO are sized from this bound. The output buffer holds the largest
symbol of the build plus 512 beats, which covers a decoder stall of 2,048
cycles at the peak input of one beat per four cycles.
