# =============================================================================
# router.sby : router loses, repeats and splits no event
# =============================================================================
# deliver : watched event and drain bound, by induction, banks 0 and 1
# whole   : whole pixel-shot discards and discard counts, by induction, every
#           pixel and tag
# cover   : reach of the properties from reset, banks 0 and 1, tags 0 and 1
# coinc   : every row filtered, each admitted event leaves, is counted as a
#           reject or is lost once, bounded from reset, pixels 6 to 9, tags 0
#           and 1
# coinc_cover : reach of a drain with events left and rejects counted, inside
#           the depth of task coinc
# Paths are relative to the repository root, where the job is started.

[tasks]
deliver
whole
cover
coinc
coinc_cover

[options]
deliver: mode prove
deliver: depth 2
whole: mode prove
whole: depth 2
cover: mode cover
cover: depth 20
cover: vcd off
coinc: mode bmc
coinc: depth 19
coinc_cover: mode cover
coinc_cover: depth 19
coinc_cover: vcd off

[engines]
~coinc: smtbmc bitwuzla
coinc: abc bmc3

[script]
plugin -i slang
deliver: read_slang -DSYNTHESIS -DFORMAL -DPROVE_DELIVER -G SHOT_TAGS=8 --top mlh_router_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_admit.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router.sv mlh_router_fv.sv
whole: read_slang -DSYNTHESIS -DFORMAL -DPROVE_WHOLE -G USED_BANKS=8 -G SHOT_TAGS=8 --top mlh_router_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_admit.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router.sv mlh_router_fv.sv
coinc: read_slang -DSYNTHESIS -DFORMAL --top mlh_router_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_admit.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router.sv mlh_router_coinc_fv.sv
coinc_cover: read_slang -DSYNTHESIS -DFORMAL --top mlh_router_coinc_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_admit.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router.sv mlh_router_coinc_fv.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DPROVE_COVER --top mlh_router_fv mlh_pkg.sv mlh_coinc_pkg.sv mlh_fifo.sv mlh_sat_counter.sv mlh_admit.sv mlh_coinc_reject.sv mlh_coinc.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router.sv mlh_router_fv.sv
deliver: prep -top mlh_router_fv
whole: prep -top mlh_router_fv
cover: prep -top mlh_router_fv
coinc: prep -top mlh_router_coinc_fv
coinc_cover: prep -top mlh_router_coinc_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/router/mlh_coinc_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_sat_counter.sv
rtl/router/mlh_admit.sv
rtl/router/mlh_coinc_reject.sv
rtl/router/mlh_coinc.sv
rtl/router/mlh_bank_queue.sv
rtl/router/mlh_crossbar.sv
rtl/router/mlh_router.sv
dv/formal/router/mlh_router_fv.sv
dv/formal/router/mlh_router_coinc_fv.sv
