Report Assembler
================

``vz_report`` builds one report per tracked symbol from the window report
half (descriptor, timing, delay spread, demodulated flag), the NCO increment
at that moment (the CFO), the FFT saturation flag and the channel
estimator's SNR, and sends it on the report AXI4-Stream port. The SNR of a
symbol arrives about 2·2^LOG2_NMAX FFT pushes after its window report, so
early halves wait in a FIFO.

Ports
-----

The table lists the ports.

================  ===========  ====  ===============================================
Port              Width        Dir   Meaning
================  ===========  ====  ===============================================
clk               1            in    clock
rst_n             1            in    asynchronous reset, active low
reg_srst_req      1            in    soft reset request
in_nco_inc        NCO_W        in    NCO increment, taken with win_rpt_valid
win_rpt_valid     1            in    window report half present
win_rpt_desc      DESC_W       in    descriptor of the symbol
win_rpt_timing    OFFSET_W     in    timing offset
win_rpt_spread    OFFSET_W     in    delay spread
win_rpt_demod     1            in    the symbol was windowed (an SNR follows)
fft_valid, _sos   1            in    first FFT output item of a symbol
fft_desc          DESC_W       in    FFT descriptor (FLAG_FFT_SAT)
ce_snr_valid      1            in    SNR present
ce_snr_seq        SEQ_W        in    sequence number of the SNR
ce_snr            SNR_W        in    SNR
rp_tvalid         1            out   AXI4-Stream TVALID
rp_tready         1            in    AXI4-Stream TREADY
rp_tdata          RP_DATA_W    out   TDATA
rp_tuser          RP_USER_W    out   TUSER, abort flag
rp_tlast          1            out   TLAST, third beat of a report
rp_drop           1            out   pulse, a report was dropped
rp_quiet          1            out   soft reset close-out complete
================  ===========  ====  ===============================================

Join
----

Every window report half is pushed into the early-half FIFO with the CFO.
Its depth is ceil((2·2^LOG2_NMAX + 64) / 263) + 1, which is 33 in the large
build and 17 in the small one. Beside each entry a slot holds the half's
sequence number, its SNR with a present bit and its FFT saturation flag. An
SNR is written into every held slot with its sequence number that has no SNR
yet, so the first one stays. Each ``fft_sos`` with FLAG_FFT_SAT, except that
of a tracking-only symbol, sets the flag of every held slot with its sequence
number. An SNR or flag that arrives in or before the cycle its half is taken,
or after its half has left, is not kept. The sequence number of the latest
SNR is also kept. All sequence comparisons take the difference modulo 2^16 as
a signed number.

In every cycle the head half is resolved as follows.

1. A half with ``win_rpt_demod`` = 0 is reported without SNR and without
   saturation flag.
2. A demodulated half whose slot holds an SNR is reported with it and with
   the slot's saturation flag.
3. A demodulated half without SNR is reported without one, with the slot's
   saturation flag, once the latest SNR is for its own or a newer symbol.
4. Otherwise the head waits.

A latest SNR older than the head demodulated half is discarded. A resolved
head enters the eight-entry output FIFO, and it is held in the early-half
FIFO while the output FIFO is full. Reports therefore leave in the order of
the window report halves, and a waiting half never loses an SNR or a flag.

Drops
-----

A report is dropped only when its half arrives while the early-half FIFO is
full. The half is not taken, and ``rp_drop`` pulses once in the next cycle.
No report is ever dropped at the output FIFO.

While TREADY is high and no soft reset is requested, a resolved head waits
at most three cycles for room in the output FIFO. The port sends a report in
three cycles, and halves arrive at least 263 pushes apart, which is at least
1,052 cycles because a push takes a four-cycle frame. Every half therefore
leaves the early-half FIFO within three cycles after the SNR latency that the
depth above counts, and that depth leaves 160 pushes in the large build and
48 in the small one beyond it. A half is refused only when TREADY was low or
a soft reset was requested within the last 3·(EARLY_DEPTH + 8 + 1) cycles,
which is 126 cycles in the large build and 78 in the small one.

While the port is stalled, the output FIFO and the early-half FIFO hold
8 + EARLY_DEPTH reports (41 in the large build, 25 in the small one),
counting a report whose beats are being sent. Every later half is dropped
until a report leaves the port.

Packet
------

A report is three 64-bit beats with TLAST on the third. The beat layout is
given in the interface section of the streams. The descriptor's flags are
reported with FLAG_FFT_SAT taken from the FFT.

Soft reset close-out
--------------------

The close-out follows the output buffer. The request stops only the loading
of the port. Halves, saturation flags and SNRs are taken and joined, and
reports enter the output FIFO, under the rules above whether or not a
request is out. When ``reg_srst_req`` is seen, no new beat is loaded and the
presented beat stays until taken. If a report is then open (its first or
second beat was taken), one close-out beat follows with TLAST, TUSER abort
set and zero TDATA, and the cut report leaves the output FIFO as that beat
is loaded. Then ``rp_quiet`` is raised and TVALID stays low while the
request stays high, until ``rst_n``.

A request that falls before ``rst_n`` is withdrawn. A close-out that has
begun still runs to its end, ``rp_quiet`` is not raised once the request is
low and falls in the cycle after the request falls, and the port resumes
with the next report in the output FIFO. Every report held in the two
FIFOs or joined while the request was high is delivered in order. Only the
remaining beats of the cut report are lost, and the cut report counts as
neither delivered nor dropped. A half refused by a full early-half FIFO
while the request was high is counted by ``rp_drop`` as at any other time.
The close-out states are those of the output buffer.

Reset
-----

``rst_n`` empties both FIFOs and their slots, clears the latest SNR, the beat
counter, the port and the close-out state. TVALID is low while it is low, and a half in
the first cycle after reset is taken normally.
