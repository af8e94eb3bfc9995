# =============================================================================
# tools.mk : commands of the simulation, synthesis, layout and proof tools
# =============================================================================

# simulator, compile and run in one step; {seed} and {dut} are filled per test
# and {status} names the file where the simulator records how the run ended.
# One simulation thread a run, since the runners start one run a core. The
# runners also hold each run to one core, because with --threads 1 a run that
# sees more cores still starts a helper thread for each of them. A cap of
# --build-threads 0 leaves one thread too, but it made top_dr13_intensity
# three times slower, so it is not given.
SIM_CMD      ?= poppy sim --threads 1 -f {filelist} {tb} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} --status {status} {defines} {plusargs}

# first word of the status file: the run reached its end, or the design was
# refused before it ran
SIM_ENDED     ?= ran
SIM_NOT_BUILT ?= refused

export SIM_ENDED SIM_NOT_BUILT

# elaboration check of the whole design by the synthesis tool's reader
ELAB_CMD     ?= gatesyn lint --rules chip --no-latches --ours rtl/models/fakeram7_2048x39.sv \
                --ours rtl/models/fakeram7_256x32.sv

# executables the checks call
TOOL_EXES   := poppy gatesyn verilator slang
FLOW_EXES   := gatesyn laypnr eqcheck poppy

# -----------------------------------------------------------------------------
# Libraries, slow corner for synthesis
# -----------------------------------------------------------------------------
ASAP7_LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELL_LIBS := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

# macros last, since the first library sets the time unit
SYNTH_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram7_2048x39.lib \
                    $(ASAP7_LIB_DIR)/fakeram7_256x32.lib
SYNTH_LIBS       := $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# macro names, for the layout's LEF and Liberty lists
MACRO_NAMES      := $(basename $(notdir $(SYNTH_MACRO_LIBS)))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
SYNTH_THREADS ?= 4
SYNTH_CMD      = gatesyn $(addprefix --lib ,$(SYNTH_LIBS)) --threads $(SYNTH_THREADS) \
                 --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
                 --same-polarity --reset i_rst_n

# whole block with each unit kept, for the per-unit counts and the timing
# estimate of each unit; the dont-use list and options of SYNTH_CMD are
# repeated in the script
# $(1) top, $(2) parameters NAME=VALUE, $(3) kept modules, $(4) output stem
synth_block = SYNTH_THREADS=$(SYNTH_THREADS) gatesyn tools/synth_block.tcl $(1) $(4) syn/constraints.sdc \
              $(RTL_LIST) "$(3)" "$(2)" $(SYNTH_LIBS) > $(4).log 2>&1

# one unit, flat, with the stages that guide the equivalence proof
# $(1) top, $(2) parameters NAME=VALUE, $(3) output folder
synth_unit  = $(SYNTH_CMD) --top $(1) $(addprefix -G,$(2)) \
              --sdc syn/constraints.sdc --stat $(3)/synth_stat.txt --stages $(3)/stages \
              -o $(3)/$(1).v -f $(RTL_LIST) > $(3)/synth.log 2>&1

# reference of the RTL for the equivalence proof
# $(1) top, $(2) parameters NAME=VALUE, $(3) output file
synth_ref   = gatesyn ref --top $(1) $(addprefix -G,$(2)) $(addprefix --lib ,$(SYNTH_LIBS)) \
              --findings $(3).found -o $(3) -f $(RTL_LIST) > $(3).log 2>&1

# -----------------------------------------------------------------------------
# Layout, stock flow with the layout tool in place of OpenROAD
# -----------------------------------------------------------------------------
PNR_EXE       := $(shell command -v laypnr)
PNR_FLOW_VARS  = OPENROAD_EXE=$(PNR_EXE)

# -----------------------------------------------------------------------------
# Equivalence of a routed netlist and its RTL
# -----------------------------------------------------------------------------
# The checker refuses inputs in its working folder and paths through links, so
# it runs in the unit's folder with every input one folder below.
EQUIV_WALL_S ?= 1500

# $(1) unit folder, $(2) top, $(3) mode (replace, or reset from two cycles of
# i_rst_n low), $(4) "any" where an x of the RTL may stand for any value;
# the job reads ref/, equiv/ and synth/ there
comma := ,
equiv_mode = $(if $(filter reset,$(1)),reset\nreset: {i_rst_n: 0}\nreset_cycles: 2,replace)
equiv_x    = $(if $(filter any,$(1)),dont_care,free)
equiv_unit = sed -e 's|@TOP@|$(2)|' -e 's|@MODE@|$(call equiv_mode,$(3))|' -e "s|@LIBS@|$(subst $(eval) ,$(comma) ,$(foreach lib,$(SYNTH_LIBS),'$(lib)'))|" \
               -e 's|@GOLDEN_X@|$(call equiv_x,$(4))|' \
               -e 's|@THREADS@|$(SYNTH_THREADS)|' -e 's|@WALL@|$(EQUIV_WALL_S)|' tools/equiv_job.yaml > $(1)/equiv.yaml && \
             cd $(1) && eqcheck --config equiv.yaml > equiv/run.log 2>&1; echo $$? > $(1)/equiv/exit.txt


# -----------------------------------------------------------------------------
# Gate-level simulation of a synthesized netlist with the kit's cell models
# -----------------------------------------------------------------------------
ASAP7_CELL_MODELS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                     $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

# register start of a gate-level run at random values of a fixed seed
GLS_RANDOM_START := -initreg random:1

# $(1) netlist, $(2) testbench files, $(3) tops, $(4) defines, $(5) log
gls_run = poppy sim -nospecify -f dv/gls/gls.f $(ASAP7_CELL_MODELS) $(1) $(2) $(addprefix --top ,$(3)) --seed 1 $(4) > $(5) 2>&1
