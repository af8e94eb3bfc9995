# =============================================================================
# framing_record.sby : pixel records against the items of their pixel
# =============================================================================
# Eight pixels, two echoes and two error sources, bounded to depth 8. This
# reaches the records of the first pixels of a row only, because the data
# compare through the reorder slots makes deeper steps slow. File paths are
# relative to the repository root, where the job is started.

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
plugin -i slang
read_slang -G NUM_PIXELS=8 -G NUM_ECHOES=2 -G NUM_ERR_SRC=2 -G CHECKS=2 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv
prep -top mlh_out_fmt_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
