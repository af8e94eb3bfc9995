# =============================================================================
# router.sby : bounded proof that the router loses or duplicates no event
# =============================================================================
# Two ports, 2-entry port FIFOs and 2-entry bank queues. A depth of 12 fills
# the port FIFOs and the bank queue of one bank from both ports and drains
# them again. Each task proves one group of properties.
# Paths are relative to the repository root, where the job is started.

[tasks]
order
watch
drain

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
plugin -i slang
order: read_slang -DSYNTHESIS -DFORMAL -DPROVE_ORDER --top mlh_router_fv mlh_pkg.sv mlh_fifo.sv mlh_rr_arb.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router_fv.sv
watch: read_slang -DSYNTHESIS -DFORMAL -DPROVE_WATCH --top mlh_router_fv mlh_pkg.sv mlh_fifo.sv mlh_rr_arb.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router_fv.sv
drain: read_slang -DSYNTHESIS -DFORMAL -DPROVE_DRAIN --top mlh_router_fv mlh_pkg.sv mlh_fifo.sv mlh_rr_arb.sv mlh_bank_queue.sv mlh_crossbar.sv mlh_router_fv.sv
prep -top mlh_router_fv

[files]
rtl/pkg/mlh_pkg.sv
rtl/common/mlh_fifo.sv
rtl/common/mlh_rr_arb.sv
rtl/router/mlh_bank_queue.sv
rtl/router/mlh_crossbar.sv
dv/formal/router/mlh_router_fv.sv
