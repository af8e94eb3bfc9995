-f rtl/mlh_sim.f
rtl/event/mlh_event_pkg.sv
rtl/event/mlh_prbs_check.sv
rtl/event/mlh_event_rx.sv
