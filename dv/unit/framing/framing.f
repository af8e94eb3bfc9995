// =============================================================================
// framing.f : framing checker testbench file list
// =============================================================================
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
