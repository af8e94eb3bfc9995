// =============================================================================
// mlh.f : synthesis file list of the block
// =============================================================================

// packages
rtl/pkg/mlh_pkg.sv
rtl/event/mlh_event_pkg.sv
rtl/accum/mlh_accum_pkg.sv
rtl/lane/mlh_lane_pkg.sv
rtl/regs/mlh_regmap_pkg.sv
rtl/router/mlh_coinc_pkg.sv
rtl/zoom/mlh_ghost_pkg.sv

// common modules
rtl/common/mlh_fifo.sv
rtl/common/mlh_rr_arb.sv
rtl/common/mlh_sat_counter.sv
rtl/common/mlh_sp_ram.sv

// registers
rtl/regs/mlh_regs_check.sv
rtl/regs/mlh_regs.sv

// event path
rtl/event/mlh_prbs_check.sv
rtl/event/mlh_event_rx.sv
rtl/event/mlh_time_corr.sv
rtl/event/mlh_event_stats.sv
rtl/event/mlh_shot_table.sv
rtl/event/mlh_pass_track.sv
rtl/event/mlh_shot_fire.sv
rtl/event/mlh_shot_seq.sv

// router
rtl/router/mlh_admit.sv
rtl/router/mlh_coinc_reject.sv
rtl/router/mlh_coinc.sv
rtl/router/mlh_bank_queue.sv
rtl/router/mlh_crossbar.sv
rtl/router/mlh_router.sv

// accumulator
rtl/accum/mlh_bin_map.sv
rtl/accum/mlh_hist_bank.sv
rtl/accum/mlh_readout_seq.sv
rtl/accum/mlh_bank_stats.sv

// lanes
rtl/lane/mlh_recip_seed.sv
rtl/lane/mlh_recip_step.sv
rtl/lane/mlh_recip.sv
rtl/lane/mlh_isqrt.sv
rtl/lane/mlh_mul_pipe.sv
rtl/lane/mlh_pileup_dead.sv
rtl/lane/mlh_pileup_seed.sv
rtl/lane/mlh_pileup_live.sv
rtl/lane/mlh_pileup.sv
rtl/lane/mlh_lane_err.sv
rtl/lane/mlh_peak_filter.sv
rtl/lane/mlh_peak_thr.sv
rtl/lane/mlh_peak_collect.sv
rtl/lane/mlh_peak_ambient.sv
rtl/lane/mlh_peak_measure.sv
rtl/lane/mlh_peak.sv

// zoom and range
rtl/zoom/mlh_ghost_log.sv
rtl/zoom/mlh_ghost_entry.sv
rtl/zoom/mlh_ghost_decide.sv
rtl/zoom/mlh_ghost.sv
rtl/zoom/mlh_zoom.sv
rtl/range/mlh_div.sv
rtl/range/mlh_range_delay.sv
rtl/range/mlh_range.sv

// output
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
rtl/out/mlh_hist_dma.sv

// top
rtl/top/mlh_top.sv
