-f rtl/mlh_sim.f
rtl/event/mlh_event_stats.sv
