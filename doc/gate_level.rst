=====================================
Vicenza-OFDMRX Gate-Level Block Run
=====================================

.. sectnum::

Method
======

The small build is synthesized as a whole (``vz_ofdmrx_small``) by the
flow's synthesis script at the slow corner, with the RAM macros kept as black
boxes (``make synth-small``, netlist in ``build/synth/small/``). The netlist
is then run in two ways by ``make gate-top``.

* Reset from X (``make gate-top-reset``). The generated testbench of
  ``syn/gate_reset_tb.py`` holds rst_n unknown, asserts it for 8 cycles and
  releases it, with every other input at 0. Every register starts unknown.
  The check passes when every control output is known in reset and in the 16
  cycles after it. Unknown payload outputs are listed for information.
* One frame (``make gate-top-frame``). The top-level harness
  ``dv/top/tb_top.sv`` runs ``gate_one_frame`` of ``dv/top/test_gate.py`` on
  the netlist, which ``dv/top/vz_ofdmrx_gate.sv`` wraps under the name and
  parameters of ``vz_ofdmrx``. The test sends the lock frame and one frame at
  N 256, L 64, B 16, D 12 and 16-QAM on one antenna over a noiseless flat
  channel. It passes when the statistics show one lock, one skipped frame, no
  overflow, drop or loss of lock, every data symbol of the frame is delivered
  once with a report of matching configuration, and every soft bit has the
  sign of the transmitted bit. The netlist has no window bus, so the test
  reads only the two output streams and the registers.

``make gate-top-event`` runs the same one-frame test on the event simulator
from unknown state and stops it after ``GATE_TOP_EVENT_PS`` (3 us by
default).

The simulators and cell models of the runs are listed in the table below.

====================  ==============  ==============================================
Run                   Simulator       Cell models
====================  ==============  ==============================================
``gate-top-reset``    event, 4-state  the platform's Verilog models of the RVT
                                      cells with specify blocks off, and the macro
                                      models of ``rtl/macros/``
``gate-top-event``    event, 4-state  as ``gate-top-reset``
``gate-top-frame``    Verilator,      the netlist flattened by
                      2-state         ``syn/gate_flatten.tcl`` onto the functions
                                      of the slow-corner Liberty files, and the
                                      macro models of ``rtl/macros/``
====================  ==============  ==============================================

Under Verilator every register and every unwritten macro word starts at a
random value (``+verilator+rand+reset+2``), so the one-frame run checks
function and not the spread of unknowns. Only the signals of the harness
module are public (``dv/top/tb_top_public.vlt``).

Results
=======

The synthesis figures of the small build are given in the table below
(``make synth-small``, two threads).

================================  ==============================================
Figure                            Value
================================  ==============================================
Cells                             265,682
Registers                         62,557
Area                              123,227.8 um²
Setup slack, ideal clock          -192.7 ps (TNS -16,199.0 ps)
Setup slack, layout estimate      +51 ps
Clock relaxed                     no
Wall time                         137 s
================================  ==============================================

The gate-level runs gave the results below.

====================  ======================================================
Run                   Result
====================  ======================================================
Reset from X          pass: the seven control outputs (sb_tvalid, sb_tlast,
(``gate-top-reset``)  rp_tvalid, rp_tlast, apb_pready, apb_pslverr, irq)
                      were known in reset and in the 16 cycles after it.
                      sb_tdata, sb_tuser and rp_tdata were partly unknown
                      with their valid low. The run took 9 s.
One frame on the      no unknown control output: the run was stopped at
event simulator       2,609 ns (cycle 1,002) with the seven control outputs
(``gate-top-event``)  known throughout. Before the delay-line change of
                      section 3, rp_tvalid became unknown at 1,768 ns (cycle
                      679) and sb_tvalid at 2,656 ns. The simulator advanced
                      about 1.5 cycles a second with a waveform dump.
One frame under       pass: one lock, one skipped frame, no overflow or
Verilator             drop, the 8 data symbols of the frame delivered once
(``gate-top-frame``)  with matching reports, and 3,056 soft bits with no
                      wrong sign and none at zero, as on the RTL. The test
                      ends at 154,865 ns (59,472 cycles).
====================  ======================================================

The wall times of the one-frame run under Verilator are listed in the table
below. They were measured with two jobs on a shared machine under a load
average of 15 to 20. The steps were run one after the other with the
settings of ``gate-top-frame``: the compile was restarted at -O0 after the
translation, and the test was then started on the built model. The target
has not been timed in one call.

================================  ==============================================
Step                              Wall time
================================  ==============================================
Flattening (``gate-top-flat``)    379 s and 5.4 GB, once per netlist
Verilator translation             990 s and 9.9 GB
C++ compile at -O0, two jobs      575 s
Test run                          402 s (about 150 cycles a second)
Total after flattening            1,967 s (33 minutes)
================================  ==============================================

The total is above the 30 minutes planned for a make target.

The same test passes on the RTL under the event simulator in 102 s
(``make -f dv/unit.mk ROOT=$PWD UNIT=top SIM=event TB_RUNS=small
TB_MODULE=test_gate``). None of these runs is part of continuous integration.

Unknown TVALID on the Event Simulator
=====================================

The unknown rp_tvalid was traced back through the netlist from a waveform
dump of the event run. The registers that turned unknown first along that
path are listed in the table below, newest first, with the cycle in which
each did.

=====  =======================================================================
Cycle  Register
=====  =======================================================================
679    ``u_report.rp_tvalid``
678    ``u_report.u_out.count``, from ``u_report.u_early.count`` (677)
676    ``u_win.u_est.win_rpt_valid``, from ``rec_valid_q`` (675) and
       ``u_win.u_sched.win_rgn_valid`` (674)
672    ``u_win.u_sched.state_q``, from ``frame_cfg_q`` (671)
670    ``u_seq.seq_lock_acq``, from ``u_seq.state_q`` (668)
667    ``u_acq.u_cfo.found_q``, from the CORDIC valid chain and ``e1_valid``
       (646)
644    ``u_acq.u_metric.m8_above``, from ``m7_metric`` (622)
619    ``u_acq.u_metric.m5_metric``, when ``m4_metric`` was first set
79     ``u_acq.u_metric.m4_r``, from ``u_acq.u_sums.sum_half_q`` (75)
70     ``u_sbc.u_dline.sbc_tap_half_i``, from ``hold_half``
=====  =======================================================================

``hold_half`` held a delay-line word read before it was ever written. Such a
word entered the running sums of the acquisition unit and leaves them again
exactly when it reaches the full tap, so the RTL with random initial state
gives correct sums after one window. In four-state simulation the unknown
never cancels, and from cycle 619 it reached the acquisition decision and
every control path behind it. The delay line (``rtl/sbc/vz_sbc_dline.v``)
now counts the words written since reset and reads every tap that reaches
further back as zero. The correlator unit tests (``make test-sbc``) and the
correlator with window control (``make test-sbcwin``) pass with this change.
The figures of ``target_figures`` are unchanged (window 100.0 %, delay spread
83.8 %).

Open Items
==========

The event simulator was run only to cycle 1,002 of the one-frame test, so an
unknown that first appears later is not excluded. The one-frame run under
Verilator is two-state and cannot show one. It also reads the cells through
their Liberty functions, not the platform's Verilog models, so a difference
between the two descriptions of a cell would go unseen.
