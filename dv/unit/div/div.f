rtl/pkg/mlh_pkg.sv
rtl/range/mlh_div.sv
rtl/range/mlh_range_sqrt.sv
