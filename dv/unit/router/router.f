// =============================================================================
// router.f : router unit file list
// =============================================================================
-f rtl/mlh_sim.f
rtl/router/mlh_admit.sv
rtl/router/mlh_coinc_reject.sv
rtl/router/mlh_coinc.sv
rtl/router/mlh_bank_queue.sv
rtl/router/mlh_crossbar.sv
rtl/router/mlh_router.sv
dv/formal/router/mlh_router_fv.sv
