# =============================================================================
# coinc.sby : marker line and output stage bookkeeping
# =============================================================================
# line : the marker's own invariants for any traffic, by induction, a line of
#        4 copies and 4 pixels a port
# Paths are relative to the repository root, where the job is started.

[tasks]
line

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
plugin -i slang
read_slang -DSYNTHESIS -DFORMAL --top mlh_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_coinc_fv.sv
prep -top mlh_coinc_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/router/mlh_coinc_pkg.sv
rtl/router/mlh_coinc_reject.sv
rtl/router/mlh_coinc.sv
dv/formal/coinc/mlh_coinc_fv.sv
