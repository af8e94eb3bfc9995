// =============================================================================
// coinc_fv.f : router with the filtered-row checker
// =============================================================================
-f dv/unit/router/router.f
dv/formal/router/mlh_router_coinc_fv.sv
