# =============================================================================
# framing.sby : row framing, error records and trailer, by induction
# =============================================================================
# frame  : stream rules, header, pixel order, error beats and trailer
# errors : every error event leaves in a packet of its parity, unchanged
#          and in queue order
# cover  : two whole packets, each with an error record and a stalled beat
# Two and four pixels, two echoes and two error sources. Paths are relative
# to the repository root, where the job is started.

[tasks]
frame2 frame
errors2 errors
frame4 frame
errors4 errors
cover

[options]
frame: mode prove
frame: depth 2
errors: mode prove
errors: depth 2
cover: mode cover
cover: depth 24
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
frame2: read_slang -G NUM_PIXELS=2 -G CHECKS=1 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_rows_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv mlh_out_fmt_rows_fv.sv
errors2: read_slang -G NUM_PIXELS=2 -G CHECKS=4 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_rows_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv mlh_out_fmt_rows_fv.sv
frame4: read_slang -G NUM_PIXELS=4 -G CHECKS=1 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_rows_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv mlh_out_fmt_rows_fv.sv
errors4: read_slang -G NUM_PIXELS=4 -G CHECKS=4 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_rows_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv mlh_out_fmt_rows_fv.sv
cover: read_slang -G NUM_PIXELS=2 -G CHECKS=5 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_rows_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv mlh_out_fmt_rows_fv.sv
prep -top mlh_out_fmt_rows_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
dv/formal/framing/mlh_out_fmt_rows_fv.sv
