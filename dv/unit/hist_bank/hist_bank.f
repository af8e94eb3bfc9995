// =============================================================================
// hist_bank.f : accumulator unit testbench file list
// =============================================================================
-f rtl/mlh_sim.f
rtl/accum/mlh_accum_pkg.sv
rtl/accum/mlh_hist_bank.sv
rtl/accum/mlh_readout_seq.sv
rtl/accum/mlh_bank_stats.sv
