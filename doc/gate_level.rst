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

The synthesis figures of the netlist of the release 1.0 RTL, which the
event-simulator run below used, are given in the following table
(``make synth-small``, one thread).

================================  ==============================================
Figure                            Value
================================  ==============================================
Cells                             316,720
Registers                         73,465
Area                              131,282.5 um²
Setup slack, ideal clock          -322.6 ps (TNS -56,217.0 ps)
Setup slack, layout estimate      -5 ps
Clock relaxed                     no
================================  ==============================================

The reset run and the one-frame run under Verilator were repeated on the
netlist of the current RTL, with the report hold, the lock-step bound, the
seed lag and the antenna measures (379,242 cells, estimate +27 ps,
``syn/results.rst`` section 4). Both passed, with the
results given below for them. The one-frame run on the event simulator was
not repeated.

The gate-level runs gave the results below.

====================  ======================================================
Run                   Result
====================  ======================================================
Reset from X          pass on the current netlist: the seven control outputs (sb_tvalid, sb_tlast,
(``gate-top-reset``)  rp_tvalid, rp_tlast, apb_pready, apb_pslverr, irq)
                      were known in reset and in the 16 cycles after it.
                      sb_tdata, sb_tuser and rp_tdata were partly unknown
                      with their valid low.
One frame on the      stopped before its end on the release netlist: started
event simulator       with ``GATE_TOP_EVENT_PS=170000000`` to run the whole
(``gate-top-event``)  test, it was stopped after 81 minutes, while other
                      runs shared the machine. By then it had captured 12
                      report beats, the last in cycle 11,083, and no soft-bit
                      beat, and the harness had flagged no unknown control
                      output. An earlier netlist ran with the limit at
                      90,000 ns to cycle 34,560 in 75 minutes with every
                      control output known, and delivered 27 report beats
                      and 764 soft-bit beats equal to those of the RTL.
One frame under       pass on the current netlist: one lock, one skipped
Verilator             frame, no overflow or drop, the 8 data symbols of the
(``gate-top-frame``)  frame delivered once with matching reports, and 3,056
                      soft bits with no wrong sign and none at zero, as on
                      the RTL. The test ends at 154,865 ns (59,472 cycles).
                      The target took 2,404 s, of which the test run took
                      929 s, on a machine shared with layout and test jobs.
                      The release netlist passed the same way.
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

Read Data of the RAM Wrappers
=============================

The RAM wrappers (``vz_ram_sp``, ``vz_ram_dp``) reset their read flag and
row select with rst_n, and leave the stored words and the held output
unreset, so rd_data is unknown from reset until the first read. Every
instance in ``rtl/`` was read for a use of rd_data before its first read.
None was found, and the table gives what qualifies each use. The form is the
mapping in the small and the large build.

===========================  =======  =============  =============================================
Instance                     Wrapper  Form           rd_data taken only
===========================  =======  =============  =============================================
``vz_sbc_dline.u_ram``       sp       macro, macro   under half_ok, full_ok or hold_ok, which need
                                                     fill_q words written since reset (two reads
                                                     precede each write), else zero is taken
``vz_sbc_hist.u_hist_ram``   sp       macro, macro   under h2_use_old, set for an entry whose
                                                     read ran in the cycle before
``vz_sbc_hist.u_sum_ram``    sp       macro, macro   under h2_use_sum, as above
``vz_fft_delay_sp.u_ram``    sp       macro, macro   under live_q, set after a full pass of reads
``vz_fft_delay_rf.u_ram``    dp       flip-flops,    under live_q, as above
                                      by stage
``vz_fft_reorder.u_ram``     sp       macro, macro   under og_req, set with the read request
``vz_obuf.u_ram``            sp       macro, macro   under rd_flight, a read in the cycle before
``vz_chest_align.u_ram``     sp       macro, macro   for the grid points of a tracked data symbol,
                                                     after antenna 0's read in the cycle before or
                                                     an earlier read of the symbol (subcarrier 0).
                                                     A preamble uses LS values, so the unknown
                                                     word stays in pipeline registers it ignores
``vz_chest_stats.u_lag``     dp       flip-flops,    under pair_t4, whose push issued the read in
                                      macro          the cycle before
``vz_chest_interp.u_delay``  dp       flip-flops,    under v_q0, a pop in the cycle before
                                      macro
``vz_win_est.u_rec``         dp       flip-flops,    in the states after ST_READ and ST_FLUSH_READ
                                      flip-flops
``vz_win_est.u_moves``       dp       flip-flops,    in the states after its read in ST_IDLE or
                                      flip-flops     ST_RECORD
``vz_fifo.u_ram``            dp       none, macro    under rd_pend, a read in the cycle before
                                      (report early
                                      halves)
===========================  =======  =============  =============================================

Open Items
==========

The event simulator was run only to cycle 34,560 of the one-frame test, which
ends at cycle 59,472, so an unknown that first appears in the last four data
symbols or in the tail is not excluded. At the measured speed the whole test
would take about two hours and ten minutes. The one-frame run under
Verilator is two-state and cannot show one. It also reads the cells through
their Liberty functions, not the platform's Verilog models, so a difference
between the two descriptions of a cell would go unseen.
