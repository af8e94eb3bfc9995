// =============================================================================
// coinc.f : coincidence marker unit file list
// =============================================================================
-f rtl/mlh_sim.f
+incdir+dv/unit/coinc
dv/unit/coinc/mlh_coinc_ref_pkg.sv
