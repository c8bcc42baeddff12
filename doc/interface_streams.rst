Soft-Bit and Report Streams
---------------------------

Both streams are AXI4-Stream masters on ``clk`` with 64-bit TDATA, TKEEP and
TSTRB all ones (not driven), and no TID, TDEST or TWAKEUP. TVALID never waits
for TREADY, and a beat with TVALID high stays unchanged until TREADY takes
it.

Soft-bit stream
~~~~~~~~~~~~~~~

A packet is one data symbol. Each beat carries one data subcarrier, in
increasing subcarrier order, and TLAST marks the last data subcarrier of the
symbol. A symbol of N, D and symbol index j has exactly the number of beats
given in the output buffer section, unless it is closed early by a soft
reset. A symbol whose window was completed with zero groups after a loss of
lock is delivered, and only its report (FLAG_ABORT) marks it. In soft-bit
mode TDATA bits [6i+5:6i] hold the soft bit of label bit b_i as six-bit
two's complement from -31 to +31, positive for a bit that is more likely 0,
in steps of 16/s units of LLR for the scale register value s. Bits above 12·m (m bits per axis) are zero, and bit 63 is 0. In symbol
mode TDATA holds y, G and the combiner's exponent g (bits 59:54) with bit 63
set. The layout is given in the demapper section.

The table gives the TUSER fields.

===========  ======  ==========================================================
Bits         Name    Meaning
===========  ======  ==========================================================
15:0         seq     symbol sequence number
28:16        sc      subcarrier index k, two's complement
36:29        csi     SINR code, demapper section (zero on a close-out beat)
40:37        tag     configuration tag of the symbol
41           drop    one or more symbols were dropped just before this one
42           abort   close-out beat of a symbol cut by a soft reset
43           symbol  symbol output mode (copy of TDATA bit 63)
44           first   first beat of the symbol
47:45        -       zero
===========  ======  ==========================================================

Report stream
~~~~~~~~~~~~~

A packet is one report of three beats, TLAST on the third. TUSER bit 0 is
the abort flag. The tables give the beats.

Beat 0 identifies the symbol.

===========  ==========================================================
Bits         Content
===========  ==========================================================
15:0         sequence number
31:16        frame number
39:32        symbol index in the frame (0 preamble)
43:40        configuration tag
51:44        descriptor flags, FLAG_FFT_SAT from the FFT
52           SNR present
53           demodulated (windowed and not tracking-only)
63:54        zero
===========  ==========================================================

Beat 1 carries the measurements.

===========  ==========================================================
Bits         Content
===========  ==========================================================
15:0         timing offset, signed samples from the schedule
31:16        delay spread, samples
47:32        SNR (zero when absent)
59:48        signed window move since the previous symbol
63:60        zero
===========  ==========================================================

Beat 2 carries the CFO and the configuration codes.

===========  ==========================================================
Bits         Content
===========  ==========================================================
31:0         CFO as NCO increment, 2^-32 cycles per sample, signed
34:32        N code
42:35        L code
44:43        B code
46:45        D code
49:47        modulation code
63:50        zero
===========  ==========================================================

Abort close-out
~~~~~~~~~~~~~~~

A soft reset never cuts a beat and never joins two packets. Each port
completes the beat it presents. If its packet is then still open, one more
beat follows with TLAST and the abort flag (TUSER bit 42 on the soft-bit
stream, bit 0 on the report stream) and zero TDATA. The soft-bit close-out
beat keeps the sequence number and tag of the cut symbol. The port then holds
TVALID low and reports quiet while the request stays high, and the reset of
the receive path that follows empties both streams. A symbol or report cut
this way is neither counted as delivered nor as dropped, and its remaining
beats are never delivered.

Symbols and reports that arrive while the request is high are buffered
under the normal rules. When the request is withdrawn, each port resumes
with the next whole symbol or report it holds, so only the rest of the cut
packet is lost. A symbol refused for room meanwhile is announced by the drop
flag on the next symbol delivered and counted in OB_DROP, and a report
refused meanwhile is counted in RP_DROP. When the cut symbol carried the
drop flag, the next symbol delivered carries it.
