-f rtl/mlh_sim.f
rtl/event/mlh_event_pkg.sv
rtl/event/mlh_shot_table.sv
rtl/event/mlh_pass_track.sv
rtl/event/mlh_shot_fire.sv
rtl/event/mlh_shot_seq.sv
rtl/event/mlh_time_corr.sv
