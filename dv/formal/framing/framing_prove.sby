# =============================================================================
# framing_prove.sby : unbounded framing proof at two pixels, with its reach
# =============================================================================
# Two pixels, two echoes, two error sources and error queues of two places.
# The prove task proves the stream and framing group (p_stable, p_header,
# p_pixel, p_tail, p_trailer, p_closed) for every reachable state by property
# directed reachability, so it holds for any number of rows, any stall
# pattern and a reset at any cycle. The cover task shows, to depth 40, that
# two whole packets with error records and a stall each are reached. File
# paths are relative to the repository root, where the job is started.

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc

[script]
plugin -i slang
read_slang -G NUM_PIXELS=2 -G NUM_ECHOES=2 -G NUM_ERR_SRC=2 -G ERR_DEPTH=2 -G CHECKS=1 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv
prep -top mlh_out_fmt_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
