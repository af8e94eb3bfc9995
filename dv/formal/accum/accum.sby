# =============================================================================
# accum.sby : bank updates neither lost nor doubled
# =============================================================================
# count    : stored count of every word equals its accepted updates, by induction
# readback : read-back count, drain bound and item order, bounded
[tasks]
count
readback

[options]
count: mode prove
count: depth 4
readback: mode bmc
readback: depth 12

[engines]
count: smtbmc yices
readback: smtbmc boolector

[script]
plugin -i slang
count: read_slang -DSYNTHESIS -DFORMAL -DFV_INDUCTION --top mlh_accum_fv mlh_pkg.sv mlh_accum_pkg.sv mlh_fifo.sv mlh_sp_ram.sv mlh_hist_bank.sv mlh_accum_fv.sv
readback: read_slang -DSYNTHESIS -DFORMAL --top mlh_accum_fv mlh_pkg.sv mlh_accum_pkg.sv mlh_fifo.sv mlh_sp_ram.sv mlh_hist_bank.sv mlh_accum_fv.sv
prep -top mlh_accum_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/accum/mlh_accum_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sp_ram.sv
rtl/accum/mlh_hist_bank.sv
dv/formal/accum/mlh_accum_fv.sv
