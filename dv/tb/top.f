// =============================================================================
// top.f : block with the testbench models
// =============================================================================
-f rtl/mlh_sim.f
-f dv/tb/env.f
dv/tb/mlh_tb_cover.sv
dv/tb/mlh_tb_overrun_monitor.sv
dv/tb/mlh_tb_admit_monitor.sv
