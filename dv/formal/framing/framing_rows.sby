# =============================================================================
# framing_rows.sby : progress over whole packets at two pixels
# =============================================================================
# Two pixels, two echoes and two error sources, bounded to depth 13. A row
# without error records is six beats, or eight with totals beats, so the depth
# covers a whole packet and the start of the next. The whole-packet bound of
# p_progress (28 cycles) is out of reach, so p_gap is the property checked.
# Framing and error records are proved by induction in framing.sby. File
# paths are relative to the repository root, where the job is started.

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
plugin -i slang
read_slang -G NUM_PIXELS=2 -G NUM_ECHOES=2 -G NUM_ERR_SRC=2 -G CHECKS=8 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv
prep -top mlh_out_fmt_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
