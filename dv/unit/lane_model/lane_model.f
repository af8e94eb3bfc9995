// =============================================================================
// lane_model.f : lane model and its unit testbench
// =============================================================================
dv/model/mlh_lane_model_pkg.sv
