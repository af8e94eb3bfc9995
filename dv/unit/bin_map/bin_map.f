// =============================================================================
// bin_map.f : bin mapping unit testbench file list
// =============================================================================
-f rtl/mlh_sim.f
rtl/accum/mlh_accum_pkg.sv
rtl/accum/mlh_bin_map.sv
