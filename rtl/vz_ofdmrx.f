// =============================================================================
// vz_ofdmrx.f : design sources shared by both builds
// =============================================================================

+incdir+include

// RAM macro simulation models (black boxes in synthesis)
macros/fakeram7_2048x39.v
macros/fakeram7_256x32.v
macros/fakeram7_64x256.v
macros/fakeregfile_128x64.v

// common wrappers
common/vz_cordic.v
common/vz_fifo.v
common/vz_ram_dp.v
common/vz_ram_sp.v
common/vz_reset_sync.v

// input
input/vz_input.v
input/vz_input_align.v
input/vz_input_dc.v
input/vz_input_dcrom.v
input/vz_input_dcrot.v
input/vz_input_dcwin.v
input/vz_input_derot.v
input/vz_input_power.v

// acq
acq/vz_acq.v
acq/vz_acq_cfo.v
acq/vz_acq_check.v
acq/vz_acq_dcrun.v
acq/vz_acq_ant.v
acq/vz_acq_wvec.v
acq/vz_acq_metric.v
acq/vz_acq_plateau.v
acq/vz_acq_ref.v
acq/vz_acq_sums.v

// sbc
sbc/vz_sbc.v
sbc/vz_sbc_bank.v
sbc/vz_sbc_confirm.v
sbc/vz_sbc_dline.v
sbc/vz_sbc_eval.v
sbc/vz_sbc_floor.v
sbc/vz_sbc_hist.v
sbc/vz_sbc_norm.v
sbc/vz_sbc_ref.v
sbc/vz_sbc_rgn.v
sbc/vz_sbc_thresh.v

// win
win/vz_win.v
win/vz_win_est.v
win/vz_win_fwd.v
win/vz_win_dec.v
win/vz_win_place.v
win/vz_win_sched.v

// seq
seq/vz_seq.v

// fft
fft/vz_fft.v
fft/vz_fft_bfp.v
fft/vz_fft_delay_rf.v
fft/vz_fft_delay_sp.v
fft/vz_fft_halve.v
fft/vz_fft_reorder.v
fft/vz_fft_stage.v
fft/vz_fft_twiddle.v
fft/vz_fft_twiddle_rom.v

// chest
chest/vz_chest.v
chest/vz_chest_align.v
chest/vz_chest_angle.v
chest/vz_chest_est.v
chest/vz_chest_exprom.v
chest/vz_chest_rcprom.v
chest/vz_chest_wtrom.v
chest/vz_chest_frame.v
chest/vz_chest_interp.v
chest/vz_chest_log2.v
chest/vz_chest_logrom.v
chest/vz_chest_noise.v
chest/vz_chest_seed.v
chest/vz_chest_sinrom.v
chest/vz_chest_stats.v
chest/vz_chest_track.v

// mrc
mrc/vz_mrc.v

// demap
demap/vz_demap.v
demap/vz_demap_lane.v

// obuf
obuf/vz_obuf.v
obuf/vz_obuf_beats.v

// report
report/vz_report.v

// regs
regs/vz_irq.v
regs/vz_regs.v
regs/vz_regs_cfg.v
regs/vz_stats.v

// top
top/vz_ofdmrx.v
