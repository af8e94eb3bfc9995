rtl/pkg/mlh_pkg.sv
rtl/range/mlh_div.sv
rtl/lane/mlh_isqrt.sv
