=========================
Vicenza-OFDMRX Coverage
=========================

.. sectnum::

Measurement
===========

Line and branch coverage of the RTL is measured under Verilator, because the
event simulator of the flow counts none. Every unit testbench is built with
Verilator's line and user coverage (``SIM=verilator COVERAGE=1``), each
parameter set in its own folder ``build/coverage/<unit>/verilator_<set>/``.
The top-level selection is built the same way by ``make test`` itself, which
runs it under Verilator in any case, and ``make coverage`` takes its data from
``build/test/top/verilator_<build>/`` instead of running it a second time.
When those files are missing, ``make coverage`` runs the selection itself.

The data files are merged by ``verilator_coverage --write`` into
``build/coverage/merged.dat``. ``dv/bin/coverage_check.py`` then keeps the
``line`` and ``branch`` points of the files below ``rtl/`` outside
``rtl/macros/`` (the macro models are not design logic), drops the points of
the exclusion list and writes ``build/coverage/filtered.dat``. The line and
branch figures are the summaries that ``verilator_coverage --filter-type line``
and ``--filter-type branch`` print for that file. An annotated copy of every
source is written to ``build/coverage/annotate/``, where a point hit fewer
than once is marked with ``%``.

Verilator keeps a point for each module and parameter set. A FIFO with two
depths, or a unit in each build, therefore counts twice, and each copy must
be hit by a testbench that instantiates it. Continuous assignments without a
conditional operator carry no point. A module that no testbench instantiates
carries no point either. The set path of the DFT interpolation
(``vz_chest_dft``, ``vz_chest_dft_fill``, ``vz_chest_dft_turn`` and
``vz_chest_dft_rot``) is not yet instantiated in the estimator or under a
testbench, so its lines are not in the figures. The transform engine is
counted through its own testbench.

The target fails when:

* the line or the branch figure is below 90 %,
* a parameter set left no ``coverage.dat``,
* an exclusion row has no reason, matches no point, or excludes a point that
  was hit,
* a cover point of the test plan has no coverage data.

A cover point that was measured and not hit does not fail the target. It is
listed in section 4 and in ``doc/known_issues.rst``. Failed tests are reported
by ``make test``, not here.

The target takes the variables in the table below.

==================  ========================================================
Variable            Meaning
==================  ========================================================
``COVERAGE_UNITS``  units to run (default: every ``dv/unit/*/test.mk`` and
                    ``top``)
``COVERAGE_JOBS``   C++ compile jobs of one Verilator build (default 2)
``TOP_COVERAGE``    coverage in the top-level runs of ``make test``
                    (default 1)
``SEED``            seed of the simulator and of the tests (default 1)
==================  ========================================================

Exclusions
==========

``dv/coverage_waivers.tsv`` holds one exclusion per row with three
tab-separated fields: file, line or range, and reason. A range may name the
point kind (``29:cond_then``) where several points share a line. Only code
that no input can reach by design is excluded. The exclusions in force are
listed in the table below.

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
``rtl/sbc/vz_sbc_dline.v``         166-168       default of a full case on
                                                 the 2-bit slot
``rtl/seq/vz_seq.v``               363           state default
``rtl/win/vz_win_est.v``           487           state default
``rtl/win/vz_win_sched.v``         775           state default
=================================  ============  ============================

Cover Points
============

The cover points are ``cover property`` statements in two checkers bound
into ``vz_ofdmrx``, so only the top-level runs measure them.
``dv/sva/vz_cover_sva.sv`` holds the points of the table below, and
``dv/sva/vz_top_sva.sv`` holds those listed in ``doc/verification.rst``.
``dv/cover_points.tsv`` lists both sets, and each point is reported from the
``user`` points of the merged data.

==================  =========================================================
Cover point         Event
==================  =========================================================
c_n_256 to          region descriptor at each N (c_n_4096 only in the large
c_n_4096            build)
c_b_8 to c_b_32     region descriptor at each B
c_d_6 to c_d_24     region descriptor at each pilot spacing D
c_m_qpsk to         region descriptor at each modulation
c_m_1024qam
c_change_n,         N, L, B, D or modulation differs from the previous
c_change_l,         region, which happens only at a frame boundary
c_change_b,
c_change_d,
c_change_m
c_change_n_l        N and L change at the same frame
c_ob_drop           the output buffer drops a symbol
c_srst_packet       soft reset requested while a soft-bit packet is open
c_lock_lost         loss of lock
c_move_span         window move at a data symbol of stagger phase 1 or 2,
                    inside the span of stored pilots it is interpolated with
c_spread_off_b      measured delay spread that is not a multiple of B
c_spread_eq_l       measured delay spread equal to L, with an ISI-free region
                    reported
c_lock_first        region descriptor with FLAG_LOCK_FIRST, the first region
                    after lock, which is not windowed
c_abort             valid push of the windowed stream with FLAG_ABORT, from
                    the first zero group of a window cut by loss of lock
==================  =========================================================

Three of these points are reached only by a top-level test written for
them. The table names the test and how it reaches the point.

==================  ==============================  ==============================
Cover point         Test                            Stimulus
==================  ==============================  ==============================
c_ob_drop           ``throughput_output_drop``      TREADY held low past the
                                                    depth of the output buffer
c_spread_eq_l       ``delay_spread_at_prefix_end``  channel delayed by 28 samples
                                                    at L 64, so the ISI end
                                                    measured from the schedule
                                                    lies past the prefix end
c_fft_sat           ``chain_fft_saturation``        data symbols 30 dB above the
                                                    nominal level, clipped at
                                                    the front end
==================  ==============================  ==============================

Results
=======

The figures below were measured with Verilator 5.052 and seed 1 over every
unit testbench (every parameter set) and the top-level selection of both
builds as ``make test`` ran it with coverage, then merged and judged by
``make coverage-report``, in the last ``.ci/run`` on a fresh clone. Every
unit's tests passed apart from their listed known issues, and the top-level
runs failed only tests listed in ``dv/known_failures.txt``. The line figure
is 95.6 % in release 1.0 and 91.5 % now, over 25,159 design points against
about 18,700 then. Which lines account for the fall was not analysed.

==========================================  =============================
Figure                                      Value
==========================================  =============================
Line coverage (``--filter-type line``)      91.5 % (9,249 of 10,104)
Branch coverage (``--filter-type branch``)  96.7 % (14,557 of 15,055)
Design points kept, excluded                25,159, by the rows of dv/coverage_waivers.tsv
Cover points hit                            39 of 39
==========================================  =============================

Both figures are above 90 %, so the target passes, and every cover point of
the plan was hit. The three points that only unit tests reached before
(``c_ob_drop``, ``c_spread_eq_l`` and ``c_fft_sat``) were hit 10, 22 and 12
times, and ``c_lock_first`` and ``c_abort``, sampled where their flags occur,
380 times and in 506,984 cycles.

In that run the coverage step, which runs the unit testbenches again under
Verilator and merges them with the top-level data of ``make test``, took
1,133 s in the shared job pool of ``.ci/run``. The merge, exclusions and
cover points took 6 s.

With the coverage counters, the input evaluation of the top level became one
generated function of 11,600 lines, which the C++ compiler took over 50
minutes on. The coverage builds therefore split generated functions past
2,000 statements (``--output-split-cfuncs``), and the small build's top level
then built in 75 s.
