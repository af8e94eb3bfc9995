# =============================================================================
# tools.mk : commands of the simulator, synthesis and lint tools
# =============================================================================

# simulator, compile and run in one step; {seed} and {dut} are filled per test
SIM_CMD      ?= poppy sim -f {filelist} {tb} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {defines}

# elaboration check of the whole design by the synthesis tool's reader
ELAB_CMD     ?= gatesyn lint --rules chip --no-latches --ours rtl/models/fakeram7_2048x39.sv \
                --ours rtl/models/fakeram7_256x32.sv

# executables the checks call
TOOL_EXES   := poppy gatesyn verilator slang

# -----------------------------------------------------------------------------
# Synthesis of the full-size block, slow corner
# -----------------------------------------------------------------------------
ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS    := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                 $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                 $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
                 $(ASAP7_LIB_DIR)/fakeram7_256x32.lib
SYNTH_CMD      = gatesyn $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(shell nproc) \
                 --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
                 --same-polarity
