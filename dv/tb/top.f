// =============================================================================
// top.f : block with the testbench models
// =============================================================================
-f rtl/mlh_sim.f
-f dv/tb/env.f
