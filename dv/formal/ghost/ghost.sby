# =============================================================================
# ghost.sby : ghost stage transport, order and leave bound
# =============================================================================
# bmc_flow     : results taken and left, order and leave bound, from reset
# bmc_fields   : fields of every result left, from reset
# bmc_cands    : candidates and ghost count of every result left, statistic
# bmc_reset    : results taken and left with a reset in any cycle
# reach_*      : one way out reached from reset, each a task that expects its
#                goal, asserted as never reached, to fail
# Paths are relative to the repository root, where the job is started.

[tasks]
bmc_flow bmc
bmc_fields bmc
bmc_cands bmc
bmc_reset bmc
reach_bypass reach
reach_ghost reach
reach_last reach
reach_lost reach

[options]
bmc: mode bmc
bmc_flow: depth 48
bmc_fields: depth 48
bmc_cands: depth 40
bmc_reset: depth 36
reach: mode bmc
reach: depth 56
reach: expect fail

[engines]
abc bmc3

[script]
plugin -i slang
bmc_flow: read_slang -DSYNTHESIS -DFORMAL -G CHECKS=1 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
bmc_fields: read_slang -DSYNTHESIS -DFORMAL -G CHECKS=2 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
bmc_cands: read_slang -DSYNTHESIS -DFORMAL -G CHECKS=4 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
bmc_reset: read_slang -DSYNTHESIS -DFORMAL -G CHECKS=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
reach_bypass: read_slang -DSYNTHESIS -DFORMAL -G REACH=1 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
reach_ghost: read_slang -DSYNTHESIS -DFORMAL -G REACH=3 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
reach_last: read_slang -DSYNTHESIS -DFORMAL -G REACH=4 -G STEADY=1 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
reach_lost: read_slang -DSYNTHESIS -DFORMAL -G REACH=5 --top mlh_ghost_fv mlh_pkg.sv mlh_ghost_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_ghost_log.sv mlh_ghost_entry.sv mlh_ghost_decide.sv mlh_ghost.sv mlh_ghost_check.sv mlh_ghost_fv.sv
prep -top mlh_ghost_fv
flatten
memory_map -formal
opt -fast
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl/pkg/mlh_pkg.sv
rtl/zoom/mlh_ghost_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/zoom/mlh_ghost_log.sv
rtl/zoom/mlh_ghost_entry.sv
rtl/zoom/mlh_ghost_decide.sv
rtl/zoom/mlh_ghost.sv
dv/formal/ghost/mlh_ghost_check.sv
dv/formal/ghost/mlh_ghost_fv.sv
