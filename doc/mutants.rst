=============================
Vicenza-OFDMRX Mutant Results
=============================

.. sectnum::

Each row below is a deliberate one-line fault in the RTL, applied to a copy of
the checkout under ``build/mutants/<id>`` and never to the product, to show
that the unit tests notice when a line changes.

Method
======

``dv/mutants/draw.py`` lists the lines of each unit where one of its fault
operators applies, splits them into control and datapath lines, and draws them
once with ``shuf`` from a fixed seed, half from control logic. Every row of
``dv/mutants/mutants.tsv`` holds the old text, the new text and the test that
is expected to catch the fault. The table holds 30 rows.

``dv/mutants/run.py`` copies ``rtl``, ``dv``, ``tools`` and the Makefile,
replaces the line in the copy and runs the row's test target there. A mutant
is killed when a test fails, the simulator stops on an assertion or the
testbench's cycle watchdog fires. A failure that shows only the shortfalls
listed for its test and build in ``dv/known_failures.txt`` is no kill, and
neither are a copy that does not build and a wall-clock time-out. A survivor is settled in one of three ways:

* a new directed test in the unit's test module, with expected values from
  the unit's model, that passes on the design and fails on the mutant,
* an equivalence proof in ``dv/mutants/eqy/<id>.eqy`` that passes,
* a waiver with a written reason in ``dv/mutants/waivers.tsv``, for at most
  two rows.

No design is weakened so that a fault gets caught.

Equivalence Proofs
==================

A proof compares the unit, or the submodule that holds the line, in the
design (gold) with the mutant copy (gate). The RAM wrappers are replaced by
``dv/mutants/eqy/vz_ram_ports.v``, which passes the enables, and the address
and write data only while enabled, to a black box whose read data is a free
input. Registers that start without a reset value are undefined in gold, and
gate must equal gold wherever gold is defined, so every output after a reset
is compared.

The mutated register is left unmatched, and the partitions that read it are
amended with the control registers that decide when it is read. Each partition
is proved by sby with ``abc pdr``. The ``sat`` strategy of eqy is not used,
because it passed a control case (``in_valid_a`` and ``in_sos_a`` both reset
to one in the output buffer) that ``abc pdr`` refutes.

The table lists the proofs.

===  ===============================  ========================  ====================================
Id   Proof scope                      Parameters                Argument
===  ===============================  ========================  ====================================
8    ``vz_win_est``                   none                      ``fill_q`` is read in ST_E5 and
                                                                ST_E6 only, and ST_E4 writes it on
                                                                every path into them
18   ``vz_obuf``                      LOG2_NMAX 8               ``in_valid_a`` is read through
                                                                ``take``, which needs ``in_sos_a``
                                                                or ``keep``, both zero until the
                                                                first clock after reset
25   ``vz_fft_reorder``               NUM_ANT 2, LOG2_NMAX 11   ``rd_first`` reaches an enabled RAM
                                                                read only through ``rd_act``, and
                                                                the start that sets ``rd_act``
                                                                loads ``rd_first``
===  ===============================  ========================  ====================================

Results
=======

The table gives every row with its result. The results come from one ``make mutants`` run over all twelve units on the
checkout at commit ``b80f1b8``, with the working-tree change of
``rtl/acq/vz_acq_metric.v`` (``m5_metric`` gated by a nonzero R) then present.
Rows 6, 11, 13 and 24 had moved in that run and rows 28 to 30 were not drawn
yet. Their results come from a second run (``python3 dv/mutants/run.py
--units sbc,win,chest,common``), in which ``run.py`` finds a line that edits
above it have moved by its exact text within 40 lines. Rows 18, 19, 20 and
31 come from a third run on the output buffer and report assembler without
the soft-reset flush (``make mutant-simulate-<id>`` and
``make mutant-prove-18``), where row 20 holds the new text of its line and
each row gave the result it had before. File paths
are relative to ``rtl``, and a killed row names the tests that failed or the
assertion that stopped the simulator.

The line numbers of rows 3 to 6, 8, 11, 12, 14, 15, 19, 20 and 27 to 29
and 31 were set to the current line of their exact text after the report
hold, the step bound, the seed lag and the antenna measures had moved them,
row 6 by 58 lines. No row's text, operator or test changed.

The ``.ci/run`` of release 1.0 on a fresh clone ran every row again with
``make mutants``: 26 killed, 3 proved equivalent (rows 8, 18 and 25) and 1
waived (row 11), none surviving. Every row found its line, where edits had
moved it, by its exact text. The line of row 11 stands twice within 40 lines
of its table position in ``vz_chest_stats.v`` since the estimator gained its
pair count, and the nearer one, the reset of ``pc_count`` that its waiver
describes, was taken. Row 28 was killed in the run before: after the
running-sum adds of the correlator were split over two stages, the stray
write after reset reaches the first region, which gives one estimate more
than the model, and assertions of ``vz_sbc_sva`` fail with it. Its waiver was
removed.

Rows 28 to 30 run the small correlator run without its two figure tests
(``small_rest``), which take most of that run's time. With that selection
rows 29 and 30 were killed again (``make mutant-simulate-29`` and ``-30``, 242
and 234 s), and row 28 survived in that earlier run.

Rows 1 to 4 were redrawn on the same text after the acquisition and the input
stage were split into submodules, and rows 1 to 5 were run again
(``python3 dv/mutants/run.py --units acq,input``). Each was killed by the same
tests as before. Rows 22 and 23 follow their lines into ``vz_regs_cfg`` and
row 12 into ``vz_chest_align``, which were split from ``vz_regs`` and
``vz_chest_est``. Row 6 follows its line through the renaming of the window
control's registers. Row 21 left the table because the report port's
close-out no longer assigns the abort bit on a line of its own, and row 31 was
drawn in its place from the report unit's datapath lines
(``dv/mutants/draw.py --kind datapath``). Rows 6 to 8, 20 and 31 were run
again (``python3 dv/mutants/run.py --units report,win``): rows 6, 7, 20 and 31
were killed and row 8 was proved equivalent. The other rows were run again
on the final design (``python3 dv/mutants/run.py --units`` with the remaining
eleven units, four at a time, on a loaded machine): every row was killed or
waived as before, except that the proofs of rows 18 and 25 ran past the
default limit of 600 s. Run alone (``run.py --prove``), row 18 was proved
equivalent in 10 minutes and row 25 in 6.4 minutes, so the CI sequence gives
each proof 30 minutes.

.. list-table::
   :header-rows: 1
   :widths: 4 7 8 18 22 22 25 14

   * - Id
     - Unit
     - Class
     - File:line
     - Old text
     - New text
     - Test that catches it
     - Result
   * - 1
     - input
     - control
     - input/vz_input_align.v:82
     - ``if (!rst_n) ovf_q <= {NUM_ANT{1'b0}};``
     - ``if (!rst_n) ovf_q <= {NUM_ANT{1'b1}};``
     - ``test-input TB_RUNS=small``: td_framing_skew, disabled_antennas and 4 more
     - killed
   * - 2
     - input
     - datapath
     - input/vz_input_power.v:181
     - ``assign lop_cond  = (|ant_en) & (&(below | ~ant_en)) & (reg_lop_level != 16'd0);``
     - ``assign lop_cond  = (|ant_en) & (&(below | ~ant_en)) & (reg_lop_level == 16'd0);``
     - ``test-input TB_RUNS=small``: dc_power_clip_lop
     - killed
   * - 3
     - acq
     - control
     - acq/vz_acq.v:132
     - ``group_full_q <= 1'b0;``
     - ``group_full_q <= 1'b1;``
     - ``test-acq TB_RUNS=small``: n_change_confirmed, reset_and_search_restart and 1 more
     - killed
   * - 4
     - acq
     - control
     - acq/vz_acq_plateau.v:74
     - ``if (run_length_q == {RUN_W{1'b0}}) begin``
     - ``if (run_length_q != {RUN_W{1'b0}}) begin``
     - ``test-acq TB_RUNS=small``: search_sweep, n_change_confirmed and 4 more
     - killed
   * - 5
     - acq
     - datapath
     - acq/vz_acq_metric.v:63
     - ``norm_shift = {SHIFT_W{1'b0}};``
     - ``norm_shift = {SHIFT_W{1'b1}};``
     - ``test-acq TB_RUNS=small``: weak_input
     - killed
   * - 6
     - win
     - control
     - win/vz_win_est.v:382
     - ``first_step_q <= held_first_q && !step_done;``
     - ``first_step_q <= held_first_q || !step_done;``
     - ``test-win TB_RUNS=small``
     - killed
   * - 7
     - win
     - control
     - win/vz_win_fwd.v:145
     - ``else if (active_q && abort_q)``
     - ``else if (active_q || abort_q)``
     - ``test-win TB_RUNS=small``: track_basic, drift_slips and 11 more
     - killed
   * - 8
     - win
     - datapath
     - win/vz_win_est.v:293
     - ``fill_q         <= 1'b0;``
     - ``fill_q         <= 1'b1;``
     - ``test-win TB_RUNS=small``
     - proved equivalent
   * - 9
     - seq
     - control
     - seq/vz_seq.v:223
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-seq TB_RUNS=small``: commit_race, commit_replace and 7 more
     - killed
   * - 10
     - seq
     - datapath
     - seq/vz_seq.v:172
     - ``app_time_q <= next_pre_q - APP_LEAD[TIME_W-1:0];``
     - ``app_time_q <= next_pre_q + APP_LEAD[TIME_W-1:0];``
     - ``test-seq TB_RUNS=small``: commit_race, stranded_pending
     - killed
   * - 11
     - chest
     - control
     - chest/vz_chest_stats.v:334
     - ``pc_count <= {(LAG_AW+1){1'b0}};``
     - ``pc_count <= {(LAG_AW+1){1'b1}};``
     - ``test-chest TB_RUNS=small``
     - waived (see Survivors)
   * - 12
     - chest
     - control
     - chest/vz_chest_align.v:83
     - ``else if (wr_go) wr_pend <= 1'b0;``
     - ``else if (wr_go) wr_pend <= 1'b1;``
     - ``test-chest TB_RUNS=small``: assertion vz_chest_sva.sv:58
     - killed
   * - 13
     - chest
     - datapath
     - chest/vz_chest_interp.v:116
     - ``wp    <= wp + 1'b1;``
     - ``wp    <= wp + 1'b0;``
     - ``test-chest TB_RUNS=small``
     - killed
   * - 14
     - mrc
     - control
     - mrc/vz_mrc.v:309
     - ``v_m5 <= v_m4 & last_m4;``
     - ``v_m5 <= v_m4 | last_m4;``
     - ``test-mrc TB_RUNS=small``: random_symbols, disabled_antennas and 3 more
     - killed
   * - 15
     - mrc
     - datapath
     - mrc/vz_mrc.v:306
     - ``v_m5      <= 1'b0;``
     - ``v_m5      <= 1'b1;``
     - ``test-mrc TB_RUNS=small``: symbol_at_reset_release
     - killed
   * - 16
     - demap
     - control
     - demap/vz_demap.v:460
     - ``dm_eos   <= 1'b0;``
     - ``dm_eos   <= 1'b1;``
     - ``test-demap TB_RUNS=small``: assertion vz_demap_sva.sv:40
     - killed
   * - 17
     - demap
     - datapath
     - demap/vz_demap_lane.v:164
     - ``assign saturate = over_s15 | (&low_s15);``
     - ``assign saturate = over_s15 & (&low_s15);``
     - ``test-demap TB_RUNS=small``: llr_every_modulation, llr_against_float_maxlog and 5 more
     - killed
   * - 18
     - obuf
     - control
     - obuf/vz_obuf.v:108
     - ``in_valid_a   <= 1'b0;``
     - ``in_valid_a   <= 1'b1;``
     - ``test-obuf TB_RUNS=small``
     - proved equivalent
   * - 19
     - obuf
     - datapath
     - obuf/vz_obuf.v:51
     - ``(LOG2_NMAX == 11) ? 1596 :``
     - ``(LOG2_NMAX != 11) ? 1596 :``
     - ``test-obuf TB_RUNS=small``: stalls_of_2048_no_drop, stall_before_largest_symbol and 2 more
     - killed
   * - 20
     - report
     - control
     - report/vz_report.v:206
     - ``end else if ((emit & emit_snr) | snr_stale) begin``
     - ``end else if ((emit | emit_snr) | snr_stale) begin``
     - ``test-report TB_RUNS=small``: reports_without_snr
     - killed
   * - 22
     - regs
     - control
     - regs/vz_regs_cfg.v:153
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``test-regs TB_RUNS=small``: test_commit_replace_and_apply, test_commit_meets_apply and 3 more
     - killed
   * - 23
     - regs
     - datapath
     - regs/vz_regs_cfg.v:113
     - ``assign err_l     = n_ok & b_ok & ((shd_l_q < l_min) | (shd_l_q > l_max));``
     - ``assign err_l     = n_ok & b_ok & ((shd_l_q < l_min) | (shd_l_q >= l_max));``
     - ``test-regs TB_RUNS=small``: test_commit_legal_illegal, test_commit_replace_and_apply and 2 more
     - killed
   * - 24
     - common
     - control
     - common/vz_fifo.v:51
     - ``count <= count + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};``
     - ``count <= count + {{ADDR_W{1'b1}}, push} - {{ADDR_W{1'b0}}, pop};``
     - ``test-common TB_RUNS=deep``
     - killed
   * - 25
     - fft
     - control
     - fft/vz_fft_reorder.v:262
     - ``rd_first <= {ADDR_W{1'b0}};``
     - ``rd_first <= {ADDR_W{1'b1}};``
     - ``test-fft TB_RUNS=small``
     - proved equivalent
   * - 26
     - fft
     - control
     - fft/vz_fft_reorder.v:266
     - ``rd_count <= rd_count + 1'b1;``
     - ``rd_count <= rd_count + 1'b0;``
     - ``test-fft TB_RUNS=small``: sizes_random_and_tones, size_sequence_short_prefix and 4 more
     - killed
   * - 27
     - fft
     - datapath
     - fft/vz_fft_stage.v:55
     - ``assign rot_now = (RADIX4 == 1) & pos_now[POS_W-1];``
     - ``assign rot_now = (RADIX4 != 1) & pos_now[POS_W-1];``
     - ``test-fft TB_RUNS=small``: sizes_random_and_tones, size_sequence_short_prefix and 4 more
     - killed
   * - 28
     - sbc
     - control
     - sbc/vz_sbc_hist.v:247
     - ``h4_valid <= 1'b0;``
     - ``h4_valid <= 1'b1;``
     - ``test-sbc TB_RUNS=small_rest``
     - killed (``taps_and_lag``, ``worked_case`` and others, ``vz_sbc_sva``)
   * - 29
     - sbc
     - control
     - sbc/vz_sbc_rgn.v:269
     - ``wr_ptr <= {QPTR_W{1'b0}};``
     - ``wr_ptr <= {QPTR_W{1'b1}};``
     - ``test-sbc TB_RUNS=small_rest``
     - killed
   * - 30
     - sbc
     - datapath
     - sbc/vz_sbc_norm.v:40
     - ``assign mag_any = mag_a | mag_b | mag_c | mag_d;``
     - ``assign mag_any = mag_a & mag_b | mag_c | mag_d;``
     - ``test-sbc TB_RUNS=small_rest``
     - killed
   * - 31
     - report
     - datapath
     - report/vz_report.v:287
     - ``pkt_open  <= 1'b0;``
     - ``pkt_open  <= 1'b1;``
     - ``test-report TB_RUNS=small``
     - killed

Survivors
=========

The simulation runs left seven survivors. Their handling is as follows.

* Row 5 (acquisition). The normalization shift of R is zero when R stays
  below 2^17, and the mutant turns it into 31, which clears the mantissas and
  marks every group above the threshold. No test drove a level that low. The
  new test ``weak_input`` plays preambles of about 6 LSB RMS (N 256 and 512),
  checks that R stays below 2^17 over the stream, and compares every threshold
  decision and every ``acq_found`` event with the model. On the mutant no
  preamble is found.
* Row 8 (window control). Proved equivalent (see the proofs above).
* Row 11 (channel estimator). Waived in ``dv/mutants/waivers.tsv``. The
  line has since moved (from 267 to 295), so the row is no longer judged. The
  reset value of ``pc_count`` is
  read only by the pilot pair of an item that reaches the statistics before
  the first symbol start after reset. The front end takes items only from a
  symbol start on, the start item is antenna 0, and the start clears
  ``pc_count``. In the second run the moved line was found again and the
  row survived and stands waived. An eqy proof on ``vz_chest`` (NUM_ANT 2, LOG2_NMAX 8 and 11)
  has to carry the 13-stage control pipeline from the FFT input, and its one
  open partition (``u_stats.pair_t4``) ended in a time-out under ``abc pdr``
  after 9 minutes.
* Row 15 (combiner). With ``v_m5`` reset to one, ``v_m5b`` is high for one
  clock after reset and passes the subcarrier combined last before the reset,
  if it was data and a data symbol starts on the first clock after the reset.
  The new test ``symbol_at_reset_release`` cuts a data symbol after a data
  subcarrier, resets, and starts the next symbol on that clock. The design
  combines it exactly, and the mutant sends one extra subcarrier.
* Row 18 (output buffer). Proved equivalent.
* Row 28 (correlator history). Survived and was waived in earlier runs. It
  is killed on the present design (see Results).
* Row 25 (FFT reorder). Proved equivalent.

Running
=======

``make mutants`` runs the rows of the units in ``MUTANT_UNITS`` (default all
units of the table) as make jobs, so ``make -j`` sets how many run at a time.
Each row is copied, simulated and, where it has a proof, proved as separate
steps of ``dv/mutants/run.py``. A row's proof starts together with its
simulation because the proofs are the longest jobs, and its result counts
only when the simulation leaves the mutant alive. The rows of the units with
the longest tests and the longest proofs start first. The target fails on any
survivor that is neither proved nor waived and on any row that does not build
or did not run. ``make mutants-eqy`` runs the proofs alone and fails unless
every one passes. The results are written to ``build/mutants/results.tsv``
and ``build/mutants/proofs.tsv``.
