-f rtl/mlh_sim.f
rtl/lane/mlh_lane_pkg.sv
rtl/lane/mlh_recip_seed.sv
rtl/lane/mlh_recip_step.sv
rtl/lane/mlh_recip.sv
rtl/lane/mlh_isqrt.sv
rtl/lane/mlh_mul_pipe.sv
rtl/lane/mlh_peak_thr.sv
rtl/lane/mlh_peak_filter.sv
rtl/lane/mlh_peak_collect.sv
rtl/lane/mlh_peak_ambient.sv
rtl/lane/mlh_peak_measure.sv
rtl/lane/mlh_peak.sv
