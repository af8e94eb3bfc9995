rtl/pkg/mlh_pkg.sv
rtl/zoom/mlh_ghost_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/zoom/mlh_ghost_log.sv
rtl/zoom/mlh_ghost_entry.sv
rtl/zoom/mlh_ghost_decide.sv
rtl/zoom/mlh_ghost.sv
