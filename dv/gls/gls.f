// =============================================================================
// gls.f : netlist wrapper, macro model and testbench models
// =============================================================================
rtl/pkg/mlh_pkg.sv
rtl/models/fakeram7_2048x39.sv
rtl/models/fakeram7_256x32.sv
dv/gls/mlh_top.sv
-f dv/tb/env.f
dv/tb/mlh_tb_cover.sv
