// =============================================================================
// env.f : testbench models without the block
// =============================================================================
dv/tb/mlh_tb_pkg.sv
dv/model/mlh_lane_model_pkg.sv
dv/model/mlh_model_pkg.sv
dv/tb/mlh_tb_laser.sv
dv/tb/mlh_tb_sensor.sv
dv/tb/mlh_tb_link_monitor.sv
dv/tb/mlh_tb_apb_master.sv
dv/tb/mlh_tb_stream_sink.sv
dv/tb/mlh_tb_axi_slave.sv
dv/tb/mlh_tb_watchdog.sv
dv/tb/mlh_tb_pin_log.sv
dv/tb/mlh_tb_fire_monitor.sv
