# =============================================================================
# tools.mk : commands of the simulator, synthesis and lint tools
# =============================================================================

# simulator, compile and run in one step; {seed} and {dut} are filled per test
SIM_CMD      ?= poppy sim -f {filelist} {tb} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {defines}

# elaboration check of the whole design by the synthesis tool's reader
ELAB_CMD     ?= gatesyn lint --rules chip --no-latches --ours rtl/models/fakeram7_2048x39.sv
