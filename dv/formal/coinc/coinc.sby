# =============================================================================
# coinc.sby : marker bookkeeping and tracked event
# =============================================================================
# line  : the marker's invariants and the tracked event, by induction, a line
#         of 4 copies and 4 pixels a port
# deep  : the same with a line of 8 copies
# cover : reach of every way out of the tracked event from reset
# Paths are relative to the repository root, where the job is started.

[tasks]
line
deep
cover

[options]
line: mode prove
line: depth 4
deep: mode prove
deep: depth 4
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
line: read_slang -DSYNTHESIS -DFORMAL --top mlh_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_coinc_fv.sv
deep: read_slang -DSYNTHESIS -DFORMAL -G DEPTH=8 --top mlh_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_coinc_fv.sv
cover: read_slang -DSYNTHESIS -DFORMAL --top mlh_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_coinc_fv.sv
prep -top mlh_coinc_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/router/mlh_coinc_pkg.sv
rtl/router/mlh_coinc_reject.sv
rtl/router/mlh_coinc.sv
dv/formal/coinc/mlh_coinc_fv.sv
