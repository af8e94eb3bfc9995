# =============================================================================
# framing.sby : packet framing, stream rules and error beats
# =============================================================================
# Eight pixels, two echoes and two error sources, bounded to depth 21. This
# reaches every pixel record of the first packet but not its trailer. The
# progress group is left to the two-pixel job, which also carries these
# properties past the end of a packet, because it made the deeper steps here
# too slow. File paths are relative to the repository root, where the job is
# started, because the proof tool resolves them from its working folder.

[options]
mode bmc
depth 21

[engines]
abc bmc3

[script]
plugin -i slang
read_slang -G NUM_PIXELS=8 -G NUM_ECHOES=2 -G NUM_ERR_SRC=2 -G CHECKS=5 -DSYNTHESIS -DFORMAL --top mlh_out_fmt_fv mlh_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_err_queue.sv mlh_out_fmt.sv mlh_out_fmt_fv.sv
prep -top mlh_out_fmt_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/out/mlh_err_queue.sv
rtl/out/mlh_out_fmt.sv
dv/formal/framing/mlh_out_fmt_fv.sv
