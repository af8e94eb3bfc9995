rtl/pkg/mlh_pkg.sv
rtl/zoom/mlh_zoom.sv
