# =============================================================================
# out_fmt_frame.sby : bounded framing proof of the formatter, eight pixels
# =============================================================================
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 32
cover: mode cover
cover: depth 32

[engines]
smtbmc

[script]
read_slang -DFORMAL -GNUM_PIXELS=8 -GNUM_ECHOES=2 -GNUM_ERR_SRC=2 --top mlh_out_fmt mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv
prep -top mlh_out_fmt

[files]
../../../rtl/pkg/mlh_pkg.sv
../../../rtl/common/mlh_fifo.sv
../../../rtl/common/mlh_sat_counter.sv
../../../rtl/out/mlh_err_queue.sv
../../../rtl/out/mlh_out_fmt.sv
