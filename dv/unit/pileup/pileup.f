-f rtl/mlh_sim.f
rtl/lane/mlh_lane_pkg.sv
rtl/lane/mlh_recip_seed.sv
rtl/lane/mlh_recip_step.sv
rtl/lane/mlh_recip.sv
rtl/lane/mlh_pileup_dead.sv
rtl/lane/mlh_pileup_seed.sv
rtl/lane/mlh_pileup_live.sv
rtl/lane/mlh_pileup.sv
dv/model/mlh_lane_model_pkg.sv
