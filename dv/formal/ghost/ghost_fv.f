// =============================================================================
// ghost_fv.f : ghost stage with its checker, simulation file list
// =============================================================================
-f rtl/mlh_sim.f
dv/formal/ghost/mlh_ghost_check.sv
