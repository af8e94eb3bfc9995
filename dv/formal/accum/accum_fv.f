// =============================================================================
// accum_fv.f : count check harness, simulation file list
// =============================================================================
-f dv/unit/hist_bank/hist_bank.f
dv/formal/accum/mlh_accum_fv.sv
