rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_rr_arb.sv
rtl/common/mlh_sat_counter.sv
rtl/range/mlh_div.sv
rtl/lane/mlh_isqrt.sv
rtl/range/mlh_range_delay.sv
rtl/range/mlh_range.sv
