Output Buffer
=============

``vz_obuf`` buffers soft-bit beats by whole symbols and delivers them on the
soft-bit AXI4-Stream port. It takes one beat per data subcarrier from the
demapper, decides at each SOS whether the symbol fits, and either stores all
of it or drops all of it. The receive path never waits for the port, so the
buffer is the only place where decoder stalls are absorbed.

Ports
-----

The table lists the ports.

================  ===========  ====  ===============================================
Port              Width        Dir   Meaning
================  ===========  ====  ===============================================
clk               1            in    clock
rst_n             1            in    asynchronous reset, active low
reg_srst_req      1            in    soft reset request
reg_out_mode      1            in    not used (the mode travels in TDATA bit 63)
dm_valid          1            in    beat present
dm_sos, _eos      1            in    first and last beat of a symbol
dm_sc             SC_W         in    subcarrier index
dm_data           SB_DATA_W    in    TDATA
dm_csi            CSI_W        in    CSI
dm_desc           DESC_W       in    descriptor, valid with dm_sos
sb_tvalid         1            out   AXI4-Stream TVALID
sb_tready         1            in    AXI4-Stream TREADY
sb_tdata          SB_DATA_W    out   TDATA
sb_tuser          SB_USER_W    out   TUSER
sb_tlast          1            out   TLAST, last beat of a symbol
ob_drop           1            out   pulse, a symbol was dropped
ob_sym_out        1            out   pulse, a whole symbol was delivered
ob_quiet          1            out   soft reset close-out complete
================  ===========  ====  ===============================================

Storage
-------

Beats are stored in pairs as two-beat words in one one-port RAM
(``vz_ram_sp``). A stored beat holds TDATA, the subcarrier index, the CSI and
first and last markers (87 bits, 174 per word). Each symbol starts on a new
word, so a symbol of n beats takes ceil(n/2) words. The capacity is the
largest symbol of the build plus 512 beats plus 8 words for the padding of
odd symbols. The table gives the sizes.

=======  ===========  ===============  ==============  ==============
Build    LOG2_NMAX    Largest symbol   Words           Symbol headers
=======  ===========  ===============  ==============  ==============
large    12           3,190 beats      1,859           23
small    11           1,596 beats      1,062           14
=======  ===========  ===============  ==============  ==============

Sequence number, tag and drop flag are kept once per symbol in a header FIFO
of (2·words)/173 + 2 entries.

A nonzero parameter ``BUF_WORDS`` sets the number of words instead, and the
header FIFO follows it by the same formula. Both builds leave it at 0. The
proofs of the buffer set it to three words.

The RAM takes at most one access per cycle. A word is written in the cycle
in which its second beat (or the last beat of an odd symbol) has passed the
two input registers, and that write always wins. Reads use the other cycles:
one word is read when the buffer holds a word and a four-beat queue in front
of the port has room for two more beats. Input beats arrive at most once per
four cycles, so writes take at most one cycle in eight and the port can
sustain one beat per cycle.

Admission
---------

At each SOS the symbol's exact beat count is the number of data subcarriers
for N, D and the stagger phase s = (j - 1) mod 3 of the symbol index j. With
Ku = 13N/32 and the pilot offset o = s·D/3, the count is
2Ku - floor(Ku/D)·2 when o = 0 and
2Ku - (floor((Ku - o)/D) + 1) - (floor((Ku - D + o)/D) + 1) otherwise.
The unit reads it from a constant table of the 45 cases and computes the
phase from the base-4 digit sum of j. The table gives the counts.

=====  =============  =============  =============
N      D = 6          D = 12         D = 24
=====  =============  =============  =============
256    174, 173, 173  192, 190, 190  200, 199, 199
512    348, 346, 346  382, 381, 381  400, 398, 398
1024   694, 693, 693  764, 762, 762  798, 797, 797
2048   1388, 1386,    1526, 1525,    1596, 1594,
       1386           1525           1594
4096   2774, 2773,    3052, 3050,    3190, 3189,
       2773           3050           3189
=====  =============  =============  =============

Each cell gives the counts for phase 0, 1 and 2. Illegal codes reserve
3,190 beats.

The symbol is admitted when the words in the buffer plus ceil(count/2) do
not exceed the capacity and the header FIFO has room. The words in the
buffer are those written and not yet read into the port queue. Otherwise
every beat of the symbol is discarded, ``ob_drop`` pulses once, and the next
admitted symbol carries the drop flag on all its beats. Beats of an admitted
symbol beyond its count are discarded (an assertion flags them). Admission
does not depend on the soft reset request.

With input at one beat per four cycles and the port stalled for 2,048
cycles, 512 beats arrive, so a stall of that length never causes a drop as
long as the port drains faster than the input in the long run.

TUSER
-----

TUSER fields are given in the interface section of the streams. Sequence
number, tag and drop flag are the same on every beat of a symbol. The first
flag marks the first beat and TLAST the last. ``ob_sym_out`` pulses in the
cycle after the TLAST beat of a complete symbol is taken; a close-out beat
does not count.

Soft reset close-out
--------------------

The soft reset request acts on the port alone. Input beats are admitted and
stored under the rules above whether or not a request is out, and only the
loading of the port stops. When ``reg_srst_req`` is seen, a beat that is
being presented stays on the port until TREADY takes it. If a packet is then
open (a beat without TLAST has been taken since the last TLAST), the unit
presents one close-out beat with TLAST, the abort flag, zero TDATA, and the
sequence number and tag of the open symbol. When that beat is taken, or at
once if no packet is open, ``ob_quiet`` is raised and TVALID stays low while
the request stays high. ``rst_n`` then empties the buffer. If
``reg_srst_req`` is still high when ``rst_n`` is released, the unit goes
quiet again at once without presenting a beat.

A request that falls before ``rst_n`` is withdrawn. A close-out that has
begun still runs to its end, because the open packet is already cut, but
``ob_quiet`` is not raised once the request is low and falls in the cycle
after the request falls. The unit then pops the rest of the cut symbol from
the port queue, one beat per cycle and without presenting it, up to and
including its last beat. Beats of the cut symbol that have not yet arrived
are popped as they come, so the port resumes only after the last beat of
the cut symbol has entered the buffer. The port then delivers the symbols
held, in order. These include every symbol admitted while the request was
high. A symbol refused for room while the request was high is dropped and
flagged as at any other time. The cut symbol counts neither as delivered
nor as dropped. If it carried the drop flag, the flag is carried on every
beat of the next symbol delivered, because the beats that showed it were
not delivered as a symbol.

The table lists the close-out states. Input beats are taken in every state.

======  ============================  ========  ==============================
State   Entered                       ob_quiet  Left
======  ============================  ========  ==============================
RUN     reset, request low after      0         request high
        DRAIN, CLOSE or QUIET
DRAIN   request high in RUN           0         presented beat taken, or none
                                                presented
CLOSE   open packet after DRAIN       0         close-out beat taken
QUIET   request still high after      1         request low
        DRAIN or CLOSE
======  ============================  ========  ==============================

Reset
-----

``rst_n`` clears pointers, counters, the header FIFO, the queue, the port
and the close-out state. While it is low TVALID is low and no beat is taken.
A beat with SOS in the first cycle after reset is admitted normally.

Bound checks
------------

``vz_obuf_sva`` asserts the AXI4-Stream rules (TVALID held and TDATA, TUSER
and TLAST stable until taken), no TVALID in reset or while quiet, quiet
entered only on request, held while the request is high and left in the
cycle after it falls, no symbol beat started while the request is high, the
close-out beat form, no beat presented while the rest of a cut symbol is
popped, the buffer and queue bounds, one RAM access per cycle, beats within
the admitted count, and an SOS only after the previous symbol ended.
``vz_obuf_formal_sva`` keeps a copy of every admitted symbol and compares
each delivered beat and header with it, through withdrawn requests as well.
