# =============================================================================
# test.mk : top-level tests of the receiver
# =============================================================================

TB_TOP          := tb_top
TB_MODULE       := test_top,test_top_sched,test_top_recovery,test_top_tracking,test_top_dc_recovery,test_top_drift,test_top_report
TB_DUT          := vz_ofdmrx
TB_RTL          := $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/rtl/macros/*.v) \
                     $(filter-out $(ROOT)/rtl/top/%,$(wildcard $(ROOT)/rtl/*/vz_*.v)))) \
                   rtl/top/vz_ofdmrx.v
TB_FILES        := $(TB_RTL) \
                   $(patsubst $(ROOT)/%,%,$(sort $(wildcard $(ROOT)/dv/sva/vz_*_sva.sv))) \
                   dv/top/vz_tb_player.sv \
                   dv/top/vz_tb_ready.sv \
                   dv/top/vz_tb_capture.sv \
                   dv/top/vz_tb_win_capture.sv \
                   dv/top/vz_tb_axis_sva.sv \
                   dv/top/tb_top.sv

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# Each build is verilated once and its tests are split into parts that make
# starts in parallel on the shared model. The long runs (acquisition at every
# N and SNR) are started by make test-top-long.

TOP_BUILDS  := small large
TB_RUNS     := large small
TOP_LONG    := $(addsuffix _long,$(TOP_BUILDS))

TB_PARAMS_small := NUM_ANT=2 LOG2_NMAX=11
TB_PARAMS_large := NUM_ANT=4 LOG2_NMAX=12

# Longest first, from the time of each test in make test-top
TOP_PARTS                := scheddrift schedecho dcwindow dcstep dcstepoffset latestep frames \
                           decisions gearsweep reports group0 combiningcfo combining reconfiguration \
                           acquisition dc all one resets drift throughput lockstep newn spacing \
                           shortn seed spread seedgap stepwait gear cutpre finecfo combiner \
                           lossissue pulse srstlock withdrawsb withdrawrp withdrawlost \
                           withdrawopen withdrawheld tracking slopeseed dcgear \
                           dcpulse lowthresh noisetwin latestepmax noisiecho
TOP_PART_frames          := frame_skip
TOP_PART_dc              := dc_offset
TOP_PART_dcstep          := dc_step_in_(search|lock)$$
TOP_PART_decisions       := hard_decisions
TOP_PART_reconfiguration := (reconfiguration_run|commit_race)
TOP_PART_acquisition     := (acquisition_from_search|evm_n)
TOP_PART_all             := chain_all_antennas
TOP_PART_one             := chain_one_antenna
TOP_PART_resets          := (reset_mid|enabled_antennas)
TOP_PART_drift           := (drift_|signal_loss)
TOP_PART_throughput      := throughput
TOP_PART_tracking        := (outage_noise|noisy_data|new_n_sampling|noisi_prefix)
TOP_PART_lockstep        := (lock_step_back|lock_step_part|first_windows_|k1_dispersive)
TOP_PART_newn            := lock_step_early_new_n
TOP_PART_spread          := (delay_spread_shares|acquisition_isi_free)
TOP_PART_spacing         := tracking_window_spacing
TOP_PART_shortn          := first_region_then_short_n
TOP_PART_seed            := split_step_seed
TOP_PART_seedgap         := seed_gap_split_step
TOP_PART_stepwait        := (step_part_deferred|step_wait_report_lead)
TOP_PART_gear            := dc_gear_dwell
TOP_PART_cutpre          := _cut_preamble
TOP_PART_finecfo         := fine_cfo_
TOP_PART_combiner        := combiner_desc
TOP_PART_lossissue       := lock_loss_at_issue
TOP_PART_pulse           := rst_pulse_short
TOP_PART_srstlock        := srst_after_lock_read
TOP_PART_withdrawsb      := srst_withdrawn_decoder
TOP_PART_withdrawrp      := srst_withdrawn_report
TOP_PART_withdrawlost    := srst_withdrawn_lock_lost
TOP_PART_withdrawopen    := srst_withdrawn_open_symbol
TOP_PART_withdrawheld    := srst_withdrawn_held_symbols
TOP_PART_latestep        := late_lock_step_recovered$$
TOP_PART_latestepmax     := late_lock_step_recovered_n4096
TOP_PART_dcgear          := dc_gear_up_carrier_offset
TOP_PART_gearsweep       := dc_gear_up_offset_sweep
TOP_PART_dcpulse         := dc_pulses_in_search$$
TOP_PART_lowthresh       := dc_pulses_in_search_low_thresh
TOP_PART_noisetwin       := dc_pulses_noise_twin
TOP_PART_noisiecho       := noisi_echo_
TOP_PART_dcwindow        := dc_window_offsets_qam1024
TOP_PART_dcstepoffset    := dc_step_in_lock_offset
TOP_PART_combining       := combining_noisy_antenna
TOP_PART_combiningcfo    := combining_cfo_noisy_antenna
TOP_PART_group0          := noisi_lock_step_group0
TOP_PART_schedecho       := noisi_schedule_echo
TOP_PART_scheddrift      := noisi_schedule_drift
TOP_PART_slopeseed       := slope_seed_offsets
TOP_PART_reports         := reports_
TOP_PART_long            := acquisition_from_search

$(foreach b,$(TOP_BUILDS), \
  $(eval TB_PARTS_$(b) := $(TOP_PARTS)) \
  $(foreach p,$(TOP_PARTS),$(eval TB_PART_$(b)_$(p) := $(TOP_PART_$(p)))) \
  $(eval TB_PARAMS_$(b)_long := $(TB_PARAMS_$(b))) \
  $(eval TB_SHARE_$(b)_long  := model_$(b)) \
  $(eval TB_FILTER_$(b)_long := $(TOP_PART_long)))

$(TOP_LONG): export VZ_TOP_LONG = 1
