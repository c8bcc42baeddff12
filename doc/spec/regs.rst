Registers, Statistics and Interrupt
===================================

The control block consists of three modules on ``clk``, all reset by
``sys_rst_n`` (the synchronized ``rst_n``). ``vz_regs`` is the APB4 completer.
It holds the control and parameter registers and the soft-reset handshake, and
it multiplexes every read. Its submodule ``vz_regs_cfg`` holds the shadow,
pending and active configuration sets and checks each commit.
``vz_stats`` holds the saturating counters and answers reads of its own address
range. ``vz_irq`` holds the sticky event status and drives the interrupt line.
Offsets, fields and reset values are defined once in ``vz_regmap.vh``, which
all three modules include, and the software header ``vz_ofdmrx_regs.h`` carries
the same values. The register map and every rule that software can observe are
given in the interface specification, sections "Register Map" to "Interrupt".
This section adds what is seen at the unit ports.

Ports
-----

The table lists the ports of ``vz_regs`` beyond the APB4 signals, which are
those of the top level.

==================  ===================  ====  =============================================
Port                Width                Dir   Meaning
==================  ===================  ====  =============================================
rst_n               1                    in    ``sys_rst_n``
rx_rst_n            1                    in    receive-path reset, read as STATUS.SRST_DONE
ob_quiet            1                    in    soft-bit stream closed out
rp_quiet            1                    in    report stream closed out
seq_search          1                    in    STATUS.SEARCH
seq_lock            1                    in    STATUS.LOCK
seq_demod           1                    in    STATUS.DEMOD
seq_frame           FRAME_W              in    STATUS.FRAME
seq_tag             TAG_W                in    STATUS.TAG (issued tag)
seq_apply           1                    in    application pulse
seq_apply_late      1                    in    the application is late (with seq_apply)
in_pwr              NUM_ANT·32           in    per-antenna power, antenna 0 in bits 31:0
in_pwr_valid        1                    in    in_pwr is new
in_nco_inc          NCO_W                in    NCO increment in force
st_rd_addr          12                   out   PADDR, to ``vz_stats``
st_rd_data          32                   in    counter word at st_rd_addr
st_rd_hit           1                    in    st_rd_addr is a counter word
st_clear            1                    out   clear every counter (one cycle)
irq_status          16                   in    sticky status of ``vz_irq``
irq_enable          16                   out   IRQ_ENABLE
irq_w1c             16                   out   bits cleared this cycle (one cycle)
reg_rx_enable       1                    out   CTRL.RX_ENABLE
reg_srst_req        1                    out   CTRL.SOFT_RESET
reg_rx_hold         1                    out   holds the receive path in reset
reg_<parameter>     see section 2        out   parameter registers (ANT_EN to LOL_COUNT, SBC_MODE)
reg_act_cfg         CFG_W                out   active configuration (``vz_defs.vh`` layout)
reg_act_tag         TAG_W                out   active tag
reg_pend_cfg        CFG_W                out   pending configuration
reg_pend_frame      FRAME_W              out   target frame of the pending set
reg_pend_valid      1                    out   a pending set exists
reg_pend_now        1                    out   the pending set was committed IMMEDIATE
reg_events          EV_W                 out   EV_CFG_ILLEGAL only, the other bits are 0
==================  ===================  ====  =============================================

``vz_stats`` takes ``ev_vec``, ``in_ovf``, ``in_clip``, ``st_clear`` and
``st_rd_addr`` and returns ``st_rd_data`` and ``st_rd_hit``. ``vz_irq`` takes
``ev_vec``, ``irq_enable`` and ``irq_w1c`` and returns ``irq_status`` and
``irq``. The wiring between the three modules is that of the top level.

Timing at the Unit Ports
------------------------

The read path and the address decode are registered. ``vz_regs`` captures the
read word, the error answer and the decoded write target at the end of every
cycle in which PSEL is high and the transfer has not completed, and it asserts
PREADY in the ACCESS cycle that follows a capture. The read multiplexer,
including the one in ``vz_stats``, therefore has a full cycle from PADDR.

Every register output is a flip-flop, except ``st_clear``, ``irq_w1c``,
``reg_events`` and ``st_rd_addr`` (which is PADDR). The first three are formed
in the ACCESS cycle of the transfer that completes, from PSEL, PENABLE, PWDATA,
PSTRB and flip-flops of ``vz_regs``, and they act at the clock edge that ends
that cycle. This keeps a read that follows a clear, a W1C or an illegal commit
coherent with it.

The table gives the latency of each input to its effect.

=================================  ==========================================================
Input in cycle t                   Effect
=================================  ==========================================================
``ev_vec`` bit, ``in_clip``,       counter incremented at the end of cycle t, status bit set
``in_ovf``                         at the end of cycle t, ``irq`` updated at the end of t+1
``seq_apply`` with pending set     active set, tag, LATE and pending flag at the end of cycle t
``in_pwr_valid``                   IN_PWR words at the end of cycle t
``ob_quiet`` and ``rp_quiet``      ``reg_rx_hold`` at the end of cycle t (request at least one
                                   cycle old)
``seq_*`` status, ``in_nco_inc``   read live, in the SETUP cycle of a read
=================================  ==========================================================

Configuration Check
-------------------

The commit check is evaluated from the shadow registers in every cycle. The
cause bits are independent, except that the L rule is evaluated only when the N
and B codes are legal. The table gives the rules in code units (L code = L/8).

==========  ===========================================================
Cause bit   Set when
==========  ===========================================================
ERR_N       N code > LOG2_NMAX - 8 (includes codes 5 to 7)
ERR_CODE    B code > 2, D code > 2 or modulation code > 4
ERR_L       L code < B/8 or L code > N/32
ERR_K       K = 0
==========  ===========================================================

A configuration is legal when no cause bit is set. The active and the pending
sets are legal at every clock edge out of reset, which the bound checker
asserts.

Resets
------

The register block has one reset, ``rst_n``. It is asserted asynchronously and
released through the two-stage synchronizer of the top level, so the block
leaves reset at the second rising edge of ``clk`` after ``rst_n`` rises. The
receive path, reset by ``rx_rst_n``, leaves reset two edges later. The soft
reset resets the receive path only. The table lists what each reset does to the
state of the block.

==============================  ==========================  ==========================
State                           ``rst_n``                   Soft reset
==============================  ==========================  ==========================
CTRL, parameters, IRQ_ENABLE    reset values                kept
Shadow configuration            defaults (``CFG_DEF_*``)    kept
Active configuration and tag    defaults, tag 0             kept
Pending set                     cleared, defaults           kept, applied later
CFG_STATUS flags                cleared                     kept
IN_PWR words                    0                           kept
Counters                        0                           kept, keep counting
IRQ status and line             0                           kept
APB port                        PREADY low                  unaffected
STATUS fields from the          reset values of the         reset values of the
sequencer                       sequencer                   sequencer
==============================  ==========================  ==========================

The receive path produces no events while it is in reset, so counters and
status bits hold still during a soft reset unless software acts on them. A
pending set that survives a soft reset is applied by the sequencer after the
receive path leaves reset, following its normal rules.

The soft-reset handshake runs as follows. Writing CTRL.SOFT_RESET to 1 raises
``reg_srst_req`` at the end of the ACCESS cycle. ``reg_rx_hold`` rises at the
first clock edge at which the request has been high for at least one whole
cycle and both ``ob_quiet`` and ``rp_quiet`` are high. From then on
``rx_rst_n`` is low (it is asserted asynchronously by the hold), and the hold
no longer depends on the quiet inputs. Writing SOFT_RESET to 0 drops the
request and the hold at the end of the ACCESS cycle, and ``rx_rst_n`` rises two
clock edges later. Clearing the bit before the hold has risen withdraws the
request without a reset. The output buffer and report assembler must raise
their quiet outputs only while ``reg_srst_req`` is high and their stream is
closed with TVALID low, must lower them in the cycle after the request falls,
and must start no transfer while the request is high.

Verification
------------

The unit testbench (``dv/unit/regs``) drives the three modules wired as in the
top level, with the two reset synchronizers, on both builds and under both
simulators. Its register model is written from the interface specification. The
bound checker ``vz_regs_sva.sv`` holds the APB4 requester and completer rules,
the legality of the active and pending sets, the commit and apply invariants,
the soft-reset hold conditions, and shadow models of the status and counter
updates. Counter saturation is tested by depositing values near the top,
because 2³² events cannot be simulated.

A synthesis run of the three modules with the two reset synchronizers, at the
slow corner with 500 ps of input and output delay on every port, met the
2.604 ns clock by the synthesis estimate. The longest path runs from PSEL
through ``st_clear`` to the counter inputs, with about 70 ps to spare. No
layout was run.
