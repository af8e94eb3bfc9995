// =============================================================================
// mlh.f : synthesis file list of the block
// =============================================================================
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_rr_arb.sv
rtl/common/mlh_sat_counter.sv
rtl/common/mlh_sp_ram.sv
