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
  releases it, with every other input at 0. The netlist runs on the event
  simulator with the platform's cell models, no specify blocks, and the macro
  models of ``rtl/macros/``, so every register starts unknown. The check
  passes when every control output is known in reset and in the 16 cycles
  after it. Unknown payload outputs are listed for information.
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

Results
=======

The synthesis figures of the small build are given in the table below
(``make synth-small``, two threads).

================================  ==============================================
Figure                            Value
================================  ==============================================
Cells                             246,717
Registers                         58,466
Area                              120,472.3 um²
Setup slack, ideal clock          -271.4 ps (TNS -15,366.6 ps)
Setup slack, layout estimate      +27 ps
Clock relaxed                     no
Wall time                         257 s
================================  ==============================================

The gate-level runs gave the results below.

====================  ======================================================
Run                   Result
====================  ======================================================
Reset from X          pass: the seven control outputs (sb_tvalid, sb_tlast,
(``gate-top-reset``)  rp_tvalid, rp_tlast, apb_pready, apb_pslverr, irq)
                      were known in reset and in the 16 cycles after it.
                      sb_tdata, sb_tuser and rp_tdata were partly unknown
                      with their valid low. The run took about 45 s.
One frame on the      fail: rp_tvalid became unknown 1,770.7 ns after the
event simulator       start (cycle 680, after configuration and enable) and
(``gate-top-event``)  sb_tvalid 2,656 ns after it, and both stayed unknown.
                      The simulator advanced about 1.6 cycles a second, so
                      the test, about 60,000 cycles long, would take some
                      ten hours. The run was stopped at cycle 1,027.
One frame under       not run to the end: Verilator had not finished
Verilator             translating the netlist with the cell models after
(``gate-top-frame``)  18 minutes (3.1 GB) on a loaded machine, and the run
                      was stopped.
====================  ======================================================

The same test passes on the RTL under the event simulator in about 40 s
(``make -f dv/unit.mk UNIT=top SIM=event TB_RUNS=small TB_MODULE=test_gate``).
None of these runs is part of continuous integration.

Open Items
==========

The unknown TVALID of both streams on the event simulator is not explained
yet. It can come from the cell models, which turn a mux or an AND with an
unknown input into an unknown output where the RTL takes one branch, fed by a
register without reset or by RAM contents that were never written. It can
also be a control path that depends on such a register, which the design
rules forbid. The one-frame test has not passed on the netlist.
