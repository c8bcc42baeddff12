=========================
Vicenza-OFDMRX Coverage
=========================

.. sectnum::

Measurement
===========

Line and branch coverage is measured under Verilator, because the event
simulator of the flow counts none. ``make coverage`` runs the tests of every
unit and the top-level tests with ``SIM=verilator COVERAGE=1``, which builds
each parameter set with Verilator's line, toggle and user coverage. Each set
runs in its own folder ``build/coverage/<unit>/verilator_<set>/`` and leaves
its ``coverage.dat`` there. The data files are merged with
``verilator_coverage --write`` into ``build/coverage/merged.dat``, an
annotated copy of every source is written to ``build/coverage/annotate/`` by
``verilator_coverage --annotate`` (a line with a point hit fewer than once
starts with ``%``), and ``dv/bin/coverage_report.py`` judges the merged data
and writes ``build/coverage/report.txt``.

The target takes the variables in the table below.

==================  ========================================================
Variable            Meaning
==================  ========================================================
``COVERAGE_UNITS``  units to run (default: every ``dv/unit/*/test.mk`` and
                    ``top``)
``COVERAGE_JOBS``   C++ compile jobs of one Verilator build (default 2)
``SEED``            seed of the simulator and of the tests (default 1)
==================  ========================================================

Units run one after another, and every unit runs even when another fails.
``make -j2 coverage`` runs two units at a time.

Counted Points
==============

Only the design files below ``rtl/`` are counted. ``rtl/macros/`` is left
out because it holds the simulation models of the memory macros, which are
not design logic. Testbenches, bound checkers and the reference model are not
counted either. Points are merged over instances and builds, so a point
counts as hit when it was hit in at least one instance of any parameter set.
The table gives the Verilator point types behind each figure.

===========  =============================================  ===================
Figure       Verilator points                               Covered when
===========  =============================================  ===================
Line         every line in the line set (``S``) of a        a point naming the
             ``line`` or ``branch`` point                   line was hit
Branch       ``branch`` points (comment ``if``, ``else``,   the point was hit
             ``cond_then``, ``cond_else``) and ``line``
             points with comment ``if``, ``else``,
             ``elsif`` or ``case``
Cover point  ``user`` point of a ``cover property``, or     count above zero,
             the ``covergroup`` bins of a covergroup        every bin hit
===========  =============================================  ===================

Verilator files case items and the arms of ``if ... else if`` chains under
the ``line`` type, which is why those ``line`` points count as branches.
Toggle points are recorded but not counted.

Verilator places points only in elaborated procedural code and on the
conditional operator. A generate branch that no parameter set elaborates has
no points and does not appear in the figures, and continuous assignments
without a conditional operator carry none. Three files hold instances and
assignments alone (``vz_chest.v``, ``vz_sbc.v``, ``vz_win.v``) and count no
line. A constant condition inside a procedural block keeps both arms as
points, so an arm that only the other build takes is missed when one build
runs alone.

Pass Criteria
=============

The target fails when any of the following holds:

* the total line or the total branch coverage is below 90 %,
* a unit's tests failed (judged as by ``make test-<unit>``, with
  ``dv/known_failures.txt``) or a parameter set left no ``coverage.dat``,
* a file below ``rtl/`` outside ``rtl/macros/`` has no coverage data,
* an exclusion row has no reason or is malformed, matches nothing in a
  measured file, or excludes a line or branch that was hit,
* a cover point of the test plan is missing from ``dv/sva/``, not measured
  or not hit.

Exclusions
==========

``dv/coverage_waivers.tsv`` holds one exclusion per row with three
tab-separated fields: file, line or range, and reason. A range may name a
branch kind (``29:cond_then``) where several branches share a line. A range
without a kind excludes its lines and every point that starts in it, and a
line whose points are all excluded is excluded too. Only code that no input
can reach by design is excluded, such as the default of a full case, the
default of a state register that is loaded only with named states, or an arm
that the arithmetic cannot take. Code that the tests miss is never excluded.
A row that excludes hit code fails, and so does a row that matches nothing,
which catches most rows left behind by an edit of their file.

The exclusions in force are listed in the table below.

=================================  ============  ============================
File                               Range         Reason
=================================  ============  ============================
``rtl/chest/vz_chest_exprom.v``    76            default of a full case on a
                                                 6-bit address
``rtl/chest/vz_chest_logrom.v``    76            default of a full case on a
                                                 6-bit address
``rtl/chest/vz_chest_sinrom.v``    269           both instances form k or
                                                 256 - k with k below 256
``rtl/fft/vz_fft_halve.v``         29:cond_then  the rounded half cannot
                                                 overflow downwards
``rtl/obuf/vz_obuf_beats.v``       22:cond_then  the folded digit sum of a
                                                 byte is at most 5
``rtl/sbc/vz_sbc_dline.v``         142-144       default of a full case on
                                                 the 2-bit slot
``rtl/seq/vz_seq.v``               367           state default
``rtl/win/vz_win_est.v``           412           state default
``rtl/win/vz_win_sched.v``         627           state default
=================================  ============  ============================

Cover Points
============

The test plan (``doc/verification.rst``, section Cover Points) lists eleven
cover points. All eleven are ``cover property`` statements in
``dv/sva/vz_top_sva.sv``, which is bound into the top level only, so they are
measured by the top-level runs alone. ``dv/sva/`` holds no covergroup. The
report gives the count of each point, or states that it is missing, not
measured or not hit.

Measured Figures
================

The figures below were produced by

.. code-block:: sh

   make coverage COVERAGE_UNITS="acq chest common cordic demap fft input \
     mrc obuf regs report sbc sbcwin seq win"

with Verilator 5.052 and seed 1, which runs both builds of every unit and the
five wrapper and two CORDIC parameter sets. Every unit's tests passed, with
``sbc/target_figures`` reported as its listed known issue. The top-level
tests were not part of this run, so ``rtl/top/`` has no data, no cover point
is measured, and the target fails on these two counts alone. The run was
made before the last changes to the channel estimator (slope removal across
subcarrier 0), the acquisition (silent input) and the correlator (M taken at
the region strobe), so those folders' figures are not current. Coverage is
not part of the continuous-integration run yet.

The table gives the figures per design folder after exclusions. A folder's
files are counted from every testbench that instantiates them (``rtl/win/``
from the window control, sequencer and correlator-with-window tests, for
example).

=============  ==================  ==================  ==========
Folder         Lines               Branches            Excluded
=============  ==================  ==================  ==========
``acq``        352 / 352 (100.0)   97 / 98 (99.0)      0 / 0
``chest``      1221 / 1240 (98.5)  710 / 724 (98.1)    3 / 3
``common``     134 / 137 (97.8)    105 / 108 (97.2)    0 / 0
``demap``      200 / 200 (100.0)   51 / 51 (100.0)     0 / 0
``fft``        985 / 985 (100.0)   722 / 722 (100.0)   1 / 1
``input``      222 / 224 (99.1)    93 / 96 (96.9)      0 / 0
``mrc``        204 / 204 (100.0)   67 / 67 (100.0)     0 / 0
``obuf``       172 / 173 (99.4)    112 / 114 (98.2)    1 / 1
``regs``       254 / 254 (100.0)   138 / 138 (100.0)   0 / 0
``report``     77 / 77 (100.0)     32 / 33 (97.0)      0 / 0
``sbc``        621 / 622 (99.8)    214 / 215 (99.5)    2 / 1
``seq``        130 / 137 (94.9)    52 / 55 (94.5)      1 / 1
``win``        594 / 596 (99.7)    156 / 163 (95.7)    2 / 2
``top``        not run             not run
Total          5166 / 5201 (99.3)  2549 / 2584 (98.6)  10 / 9
=============  ==================  ==================  ==========

The constant tables (``*rom.v``) hold 907 of the lines and 899 of the
branches. Without them the figures are 99.2 % of lines and 97.9 % of
branches. Counted per instance and build before merging, 94.7 % of the RTL
line and branch points were hit.

One file is below 90 %: ``vz_chest_track.v`` with 89.6 % of its branches
(112 of 125) and 93.3 % of its lines. The table lists the code that no test
reached, file by file.

=====================  =====================================================
File                   Code not reached
=====================  =====================================================
``vz_chest_track.v``   offset clamp at ±15, abort of a preamble window,
                       weight exponent clamp on both sides, zero pilot sum,
                       SNR saturation, no antenna enabled, gain exponent
                       clamp at ±24
``vz_chest_stats.v``   negative lag exponent, which needs the illegal D code
``vz_acq.v``           a run above the threshold longer than its maximum
``vz_cordic.v``        arctangent entries 22 and 23 and the default (no
                       instance or test has more than 22 stages)
``vz_input.v``         saturation of the DC-removal difference
``vz_obuf.v``          close-out beat held by TREADY low
``vz_obuf_beats.v``    illegal N or D code
``vz_report.v``        close-out beat held by TREADY low
``vz_sbc_rgn.v``       averaging register written as zero
``vz_seq.v``           loss-of-lock count written as zero, receiver disabled
                       while searching and while tracking
``vz_win_est.v``       estimate record not valid at the decision step
``vz_win_sched.v``     averaging register written as zero, idle while locked
                       without a new lock, slot without update, window offset
                       clamps, step of the window one sample later
=====================  =====================================================
