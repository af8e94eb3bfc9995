// =============================================================================
// coinc_track_fv.f : marker with the tracked event checker
// =============================================================================
-f rtl/mlh_sim.f
dv/formal/coinc/mlh_coinc_fv.sv
