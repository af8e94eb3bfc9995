-f rtl/mlh_sim.f
