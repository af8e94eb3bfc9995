// =============================================================================
// mlh_sim.f : simulation file list, block and macro models
// =============================================================================
-f rtl/mlh.f
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_256x32.sv
