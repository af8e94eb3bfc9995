-f rtl/mlh_sim.f
rtl/event/mlh_time_corr.sv
