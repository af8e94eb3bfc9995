// =============================================================================
// waivers.vlt : lint waivers, each with its reason
// =============================================================================
`verilator_config

// macro model: port names are the PDK's
lint_off -rule DECLFILENAME -file "*/rtl/models/fakeram7_*.sv"

// router: only the half of the pass context records is used
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/mlh_router.sv" -match "*i_retire_ctx*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/mlh_router.sv" -match "*i_pass_start_info*"

// router: a lost event is recorded by pixel and context, not by its time
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/mlh_admit.sv" -match "*lost_event*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/mlh_admit.sv" -match "*i_coinc_overrun_event*"
// coincidence marker: the first flag only matters to admission
lint_off -rule UNUSEDSIGNAL -file "*rtl/router/mlh_coinc.sv" -match "*i_event*"

// shot sequencer: the zoom queue reads the pass type and parity of the
// ending pass, not its half
lint_off -rule UNUSEDSIGNAL -file "*rtl/event/mlh_shot_seq.sv" -match "*end_ctx*"

// router: the port FIFO behind the head register is called full from its
// level, one entry short of its depth, so its own full flag is left open
lint_off -rule PINCONNECTEMPTY -file "*rtl/router/mlh_crossbar.sv" -match "*o_full*"

// range estimator: pass-through tags of the dividers are left open where the
// caller keeps its own delay line
lint_off -rule PINCONNECTEMPTY -file "*rtl/range/mlh_range.sv" -match "*o_tag*"
// range estimator: the low product bits only feed the rounding carry
lint_off -rule UNUSEDSIGNAL -file "*rtl/range/mlh_range.sv" -match "*prod_sum_r*"
// zoom controller: the placement record keeps fields that the last stage no
// longer reads, and synthesis removes their flops
lint_off -rule UNUSEDSIGNAL -file "*rtl/zoom/mlh_zoom.sv" -match "*done_pixel*"

// package: constants that only the testbenches read
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mlh_pkg.sv" -match "*BIN_MAX*"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mlh_pkg.sv" -match "*FINE_WORDS*"
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mlh_pkg.sv" -match "*ECHO_REC_W*"

// package: stream field positions of the filter, for the register header and
// the testbenches
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/mlh_pkg.sv" -match "*STREAM_*"

// RAM wrapper: the macro's spare bits are kept for ECC and not read
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/mlh_sp_ram.sv" -match "*tile_rdata*"

// top: status outputs that no register reads yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/mlh_top.sv" -match "*readout_busy*"

// accumulator: the word-pair swap reads the two low bits of the local pixel
lint_off -rule UNUSEDSIGNAL -file "*rtl/accum/mlh_accum_pkg.sv" -match "*lpix*"

