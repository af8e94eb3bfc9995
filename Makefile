# =============================================================================
# Makefile : lint, elaboration and test targets of the block
# =============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

include tools/tools.mk

BUILD        ?= build
TOP          := mlh_top
LARGE_PARAMS := -GNUM_PIXELS=128 -GNUM_PORTS=8 -GNUM_ECHOES=4
SMALL_PARAMS := -GNUM_PIXELS=32 -GNUM_PORTS=2 -GNUM_ECHOES=2
RTL_LIST     := rtl/mlh.f
SIM_LIST     := rtl/mlh_sim.f

VERILATOR    ?= verilator
SLANG        ?= slang
SIM          ?=

export SIM_CMD SIM

.PHONY: all ci lint lint-verilator lint-slang elab test synth pnr pnr-unit equiv equiv-unit gls formal mutants coverage measure clean print-tools

all: lint elab test

# checks run on every landing, in order, each with its time; the first
# stage that fails ends the run
CI_STAGES := lint elab test coverage formal mutants

ci: | $(BUILD)
	@passed=0; \
	for stage in $(CI_STAGES); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$stage; then \
	    passed=$$((passed + 1)); \
	    echo "ci: $$stage passed in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "ci: $$stage failed after $$(( $$(date +%s) - start )) s"; \
	    echo "stages: $$passed passed, 1 failed"; \
	    exit 1; \
	  fi; \
	done; \
	echo "stages: $$passed passed, 0 failed"

print-tools:
	@echo $(TOOL_EXES) $(VERILATOR) verilator_coverage $(SLANG) sby eqy yosys python3 g++ make

# -----------------------------------------------------------------------------
# Lint, each shipped build
# -----------------------------------------------------------------------------
lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module $(TOP) $(LARGE_PARAMS) \
	  -f $(SIM_LIST) dv/lint/waivers.vlt 2>&1 | tee $(BUILD)/lint_large.log ; \
	  ! grep -q '%\(Warning\|Error\)' $(BUILD)/lint_large.log
	$(VERILATOR) --lint-only -Wall -Wno-fatal --top-module $(TOP) $(SMALL_PARAMS) \
	  -f $(SIM_LIST) dv/lint/waivers.vlt 2>&1 | tee $(BUILD)/lint_small.log ; \
	  ! grep -q '%\(Warning\|Error\)' $(BUILD)/lint_small.log

lint-slang:
	$(SLANG) -q --top $(TOP) $(LARGE_PARAMS) -f $(SIM_LIST)
	$(SLANG) -q --top $(TOP) $(SMALL_PARAMS) -f $(SIM_LIST)

$(BUILD):
	mkdir -p $(BUILD)

lint-verilator lint-slang elab test coverage measure: | $(BUILD)

# -----------------------------------------------------------------------------
# Elaboration by the synthesis reader, no latch, loop or undriven net
# -----------------------------------------------------------------------------
elab:
	$(ELAB_CMD) --top $(TOP) $(LARGE_PARAMS) -f $(RTL_LIST)
	$(ELAB_CMD) --top $(TOP) $(SMALL_PARAMS) -f $(RTL_LIST)

# -----------------------------------------------------------------------------
# Self-checking tests, fixed seeds, random initial state, assertions on
# -----------------------------------------------------------------------------
# SIM=verilator runs the same lists in Verilator
test:
	BUILD_DIR=$(BUILD)/tests$(if $(SIM),_$(SIM)) python3 dv/run_tests.py $(TESTS)

# -----------------------------------------------------------------------------
# Targets at both ends of the bin-width and shot-count ranges
# -----------------------------------------------------------------------------
MEASURE_LIST := dv/tests/measure/measure.list

measure:
	TEST_LIST=$(MEASURE_LIST) BUILD_DIR=$(BUILD)/measure$(if $(SIM),_$(SIM)) \
	  SUMMARY=$(BUILD)/measure$(if $(SIM),_$(SIM))/summary.txt TEST_TIMEOUT=7200 \
	  python3 dv/run_tests.py $(TESTS)

# -----------------------------------------------------------------------------
# Synthesis of each build at the slow corner, cells and flops per unit
# -----------------------------------------------------------------------------
SYNTH_DIR  := $(BUILD)/synth
SYNTH_KEEP := mlh_regs mlh_shot_seq mlh_event_rx mlh_time_corr mlh_router mlh_event_stats \
              mlh_bin_map mlh_hist_bank mlh_bank_stats mlh_readout_seq mlh_pileup mlh_peak \
              mlh_ghost mlh_zoom mlh_range mlh_out_fmt mlh_hist_dma mlh_lane_err
LARGE_BUILD := NUM_PIXELS=128 NUM_PORTS=8 NUM_ECHOES=4
SMALL_BUILD := NUM_PIXELS=32 NUM_PORTS=2 NUM_ECHOES=2

SYNTH_BUILDS ?= large small
SYNTH_PARAMS_large := $(LARGE_BUILD)
SYNTH_PARAMS_small := $(SMALL_BUILD)

# UNIT=name synthesizes one layout unit alone, flat, with its layout parameters
ifneq ($(UNIT),)
synth: | $(BUILD)
	mkdir -p $(SYNTH_DIR)
	$(call synth_block,$(call PNR_MODULE,$(UNIT)),$(PNR_PARAMS_$(UNIT)),,$(SYNTH_DIR)/$(UNIT))
	python3 syn/read_reports.py synth $(SYNTH_DIR)/$(UNIT)
else
synth: | $(BUILD)
	mkdir -p $(SYNTH_DIR)
	$(foreach build,$(SYNTH_BUILDS),$(call synth_block,$(TOP),$(SYNTH_PARAMS_$(build)),$(SYNTH_KEEP),$(SYNTH_DIR)/mlh_top_$(build)) && ) true
	python3 syn/read_reports.py synth $(addprefix $(SYNTH_DIR)/mlh_top_,$(SYNTH_BUILDS))
endif

# -----------------------------------------------------------------------------
# Layout of each unit, equivalence of the routed netlists, outside CI
# -----------------------------------------------------------------------------
# Each unit is laid out on its own from syn/config.mk and the SDC, with the
# parameters of the large build where it stays under 40,000 cells and of a
# reduced size otherwise. UNIT=name runs one.
PNR_DIR := $(abspath $(BUILD))/pnr

PNR_UNITS := mlh_peak mlh_pileup mlh_regs mlh_zoom mlh_hist_bank mlh_bank_queue mlh_crossbar \
             mlh_range mlh_hist_dma mlh_out_fmt mlh_admit mlh_readout_seq mlh_bin_map mlh_shot_seq \
             mlh_event_rx mlh_lane_err mlh_time_corr mlh_event_stats mlh_bank_stats mlh_router \
             mlh_peak_filter mlh_peak_collect mlh_peak_ambient mlh_peak_measure mlh_coinc \
             mlh_ghost

# module and parameters of each layout unit
PNR_PARAMS_mlh_time_corr   :=
PNR_PARAMS_mlh_event_rx    := PORT=0 PIX_PER_PORT=16
PNR_PARAMS_mlh_event_stats := NUM_PORTS=8
PNR_PARAMS_mlh_bank_stats  :=
PNR_PARAMS_mlh_bin_map     := BANK=0 NUM_PIXELS=128
PNR_PARAMS_mlh_shot_seq    := NUM_PORTS=8 NUM_DEC=32
PNR_PARAMS_mlh_readout_seq := NUM_PIXELS=32
PNR_PARAMS_mlh_hist_dma    := PIX_PER_BANK=16
PNR_PARAMS_mlh_range       := NUM_ECHOES=4
PNR_PARAMS_mlh_out_fmt     := NUM_PIXELS=128 NUM_ECHOES=4 NUM_ERR_SRC=12
PNR_PARAMS_mlh_zoom        := NUM_PIXELS=32 PIX_PER_BANK=4 NUM_ECHOES=2
PNR_PARAMS_mlh_ghost       := NUM_PIXELS=128 PIX_PER_BANK=16
PNR_PARAMS_mlh_pileup      := PIX_PER_BANK=16
PNR_PARAMS_mlh_pileup_dead :=
PNR_PARAMS_mlh_pileup_seed := PIX_PER_BANK=16
PNR_PARAMS_mlh_pileup_live :=
PNR_PARAMS_mlh_peak        := PIX_PER_BANK=16
PNR_PARAMS_mlh_peak_filter :=
PNR_PARAMS_mlh_peak_collect :=
PNR_PARAMS_mlh_peak_ambient := PIX_PER_BANK=16
PNR_PARAMS_mlh_peak_measure := PIX_PER_BANK=16
PNR_PARAMS_mlh_lane_err    :=
PNR_PARAMS_mlh_admit       := PORT=0 PIX_PER_PORT=16
# A marker of the full 240-copy line is over the 40,000-cell unit size, so it
# is laid out with a 32-copy line, at a middle port of the large build so that
# both neighbor sides are built. COINC_UNIT_DEPTH=240 gives the full line,
# which make pnr UNIT=mlh_coinc COINC_UNIT_DEPTH=240 synthesized to 132,769
# cells and placed as 174,925, met setup and hold at both corners and proved
# equal to its RTL, in under 7 minutes of wall time on 3 cores.
COINC_UNIT_DEPTH           ?= 32
PNR_PARAMS_mlh_coinc       := PORT=1 NUM_PORTS=8 PIX_PER_PORT=16 DEPTH=$(COINC_UNIT_DEPTH)
PNR_PARAMS_mlh_bank_queue  := BANK=0 NUM_PORTS=8 DEPTH=96
PNR_PARAMS_mlh_crossbar    := NUM_PORTS=2 QUEUE_DEPTH=16
PNR_PARAMS_mlh_regs        := NUM_PIXELS=128 NUM_PORTS=8 NUM_ECHOES=4
PNR_PARAMS_mlh_hist_bank   := PIX_PER_BANK=16
# The router of the large build is over 240,000 cells, so the whole router,
# with its admission stages, markers, crossbar and bank queues, is laid out
# at two ports, 16 pixels, 16-entry bank queues and 16-copy marker lines.
PNR_PARAMS_mlh_router      := NUM_PIXELS=16 NUM_PORTS=2 QUEUE_DEPTH=16 LINE_DEPTH=16

PNR_MODULE = $(or $(PNR_MODULE_$(1)),$(1))

ifneq ($(UNIT),)
  PNR_RUN := $(UNIT)
else
  PNR_RUN := $(PNR_UNITS)
endif

# A unit that fails does not stop the others; the report fails it.
# With make -j2 and NUM_CORES=2 two units run side by side.
pnr: $(addprefix pnr-run-,$(PNR_RUN))
	python3 syn/read_reports.py pnr $(addprefix $(PNR_DIR)/,$(PNR_RUN))

pnr-run-%: | $(BUILD)
	-$(MAKE) --no-print-directory pnr-unit UNIT=$*

# one unit: synthesis, layout, reference and equivalence
PNR_UNIT_DIR = $(PNR_DIR)/$(UNIT)
PNR_RESULTS  = $(PNR_UNIT_DIR)/results/asap7/$(UNIT)/base

pnr-unit:
	rm -rf $(PNR_UNIT_DIR) && mkdir -p $(PNR_UNIT_DIR)/synth $(PNR_UNIT_DIR)/ref $(PNR_UNIT_DIR)/equiv
	date +%s > $(PNR_UNIT_DIR)/start.txt
	$(call synth_unit,$(call PNR_MODULE,$(UNIT)),$(PNR_PARAMS_$(UNIT)),$(PNR_UNIT_DIR)/synth)
	cd $(PNR_UNIT_DIR) && read die_side core_end < <(awk -f $(abspath syn/die_size.awk) synth/synth_stat.txt) && \
	$(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile DIE_SIDE=$$die_side CORE_END=$$core_end \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_UNIT_DIR) $(PNR_FLOW_VARS) \
	  UNIT=$(call PNR_MODULE,$(UNIT)) UNIT_TAG=$(UNIT) UNIT_NETLIST=$(PNR_UNIT_DIR)/synth/$(call PNR_MODULE,$(UNIT)).v \
	  MACRO_NAMES="$(MACRO_NAMES)" > $(PNR_UNIT_DIR)/flow.log 2>&1
	date +%s > $(PNR_UNIT_DIR)/routed.txt
	$(MAKE) --no-print-directory equiv-unit UNIT=$(UNIT)

# equivalence of a unit's routed netlist alone, on a finished layout
equiv-unit:
	rm -rf $(PNR_UNIT_DIR)/ref $(PNR_UNIT_DIR)/equiv && mkdir -p $(PNR_UNIT_DIR)/ref $(PNR_UNIT_DIR)/equiv
	date +%s > $(PNR_UNIT_DIR)/equiv_start.txt
	$(call synth_ref,$(call PNR_MODULE,$(UNIT)),$(PNR_PARAMS_$(UNIT)),$(PNR_UNIT_DIR)/ref/ref.v)
	cp $(PNR_RESULTS)/6_final.v $(PNR_UNIT_DIR)/equiv/routed.v
	$(call equiv_unit,$(PNR_UNIT_DIR),$(call PNR_MODULE,$(UNIT)),$(or $(EQUIV_MODE_$(UNIT)),replace),$(EQUIV_UNDEFINED_$(UNIT)))
	date +%s > $(PNR_UNIT_DIR)/end.txt

equiv: $(addprefix equiv-run-,$(PNR_RUN))
	python3 syn/read_reports.py pnr $(addprefix $(PNR_DIR)/,$(PNR_RUN))

equiv-run-%: | $(BUILD)
	-$(MAKE) --no-print-directory equiv-unit UNIT=$*

# -----------------------------------------------------------------------------
# Gate-level simulation of the small build's synthesized netlist: a reset check
# of every control output from unknown state, and two top-level tests
# -----------------------------------------------------------------------------
# The row tests run from unknown state and from a random register start, as
# the RTL tests do. Each takes the plusargs of its line in the top-level list,
# prints its progress every 10,000 cycles and stops at the first unknown
# control output. A run past GLS_WALL_S seconds fails.
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/mlh_top_small.v
GLS_BUILD   := +define+MLH_GLS +define+MLH_GLS_PIXELS=32 +define+MLH_GLS_PORTS=2 +define+MLH_GLS_ECHOES=2 +define+MLH_SMALL
GLS_LIST    := dv/tests/top.list
GLS_WALL_S  ?= 2400

# plusargs of a test in the top-level list, empty when it is not listed
gls_plusargs = $(shell awk '$$1 == "$(1)" { for (i = 6; i <= NF; i++) if ($$i ~ /^\+/ && $$i !~ /^\+define\+/) printf "%s ", $$i }' $(GLS_LIST))

# $(1) test, $(2) run name, $(3) start options
gls_test = test -n "$(call gls_plusargs,$(1))" || { echo "$(2): no test $(1) in $(GLS_LIST)"; exit 1; }; \
           timeout $(GLS_WALL_S) $(call gls_run,$(GLS_DIR)/mlh_top_gates.v,dv/tb/tb_top.sv dv/gls/mlh_gls_watch.sv,tb_top mlh_gls_watch,$(GLS_BUILD) $(call gls_plusargs,$(1)) $(3),$(GLS_DIR)/$(2).log); \
           status=$$?; tail -3 $(GLS_DIR)/$(2).log; \
           if [ $$status = 124 ]; then echo "$(2): no end within $(GLS_WALL_S) s"; fi; \
           test $$status = 0 && grep -q 'TEST PASSED' $(GLS_DIR)/$(2).log

gls: | $(BUILD)
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST): run make synth first"; exit 1; }
	mkdir -p $(GLS_DIR)
	sed -e 's/^module mlh_top\b/module mlh_top_gates/' $(GLS_NETLIST) > $(GLS_DIR)/mlh_top_gates.v
	@grep -q '^module mlh_top_gates' $(GLS_DIR)/mlh_top_gates.v || { echo "no module mlh_top in $(GLS_NETLIST)"; exit 1; }
	$(call gls_run,$(GLS_DIR)/mlh_top_gates.v,dv/gls/tb_reset_x.sv,tb_reset_x,$(GLS_BUILD),$(GLS_DIR)/reset_x.log); \
	  status=$$?; tail -3 $(GLS_DIR)/reset_x.log; test $$status = 0 && grep -q 'TEST PASSED' $(GLS_DIR)/reset_x.log
	$(call gls_test,top_row_small,top_row_small_random,$(GLS_RANDOM_START))
	$(call gls_test,top_row_small,top_row_small,)
	$(call gls_test,tc_coinc_smoke_small,tc_coinc_smoke_small_random,$(GLS_RANDOM_START))
	$(call gls_test,tc_coinc_smoke_small,tc_coinc_smoke_small,)
	$(call gls_test,tg_ghost_gr1_small,tg_ghost_gr1_small,)

# -----------------------------------------------------------------------------
# Formal proofs at small sizes
# -----------------------------------------------------------------------------
FORMAL_JOBS  := $(wildcard dv/formal/*/*.sby)
FORMAL_DIR   := $(BUILD)/formal
FORMAL_CORES  = $(or $(JOBS),$(shell nproc))

# Every task of every job is a target of its own, named job.task (or job for
# a job without tasks), and the tasks and the solvers they start share one
# pool of job slots, one a core. The longest tasks are started first, so
# that none of them is left to run alone at the end. The other tasks follow
# in job order.
FORMAL_FIRST := ghost.bmc_cands ghost.bmc_fields ghost.bmc_flow coinc.deep router.coinc framing_prove.prove \
                ghost.reach_last ghost.reach_ghost router.coinc_cover accum.readback router.deliver

formal: | $(BUILD)
	@test -n "$(FORMAL_JOBS)" || { echo "no formal job found"; exit 1; }
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.rc $(FORMAL_DIR)/tasks.txt
	@for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  tasks=$$(sby --dumptasks $$job) || { echo "formal: no task list from $$job"; exit 1; }; \
	  if [ -z "$$tasks" ]; then echo $$name; else for task in $$tasks; do echo $$name.$$task; done; fi; \
	done > $(FORMAL_DIR)/tasks.txt
	@all=$$(cat $(FORMAL_DIR)/tasks.txt); \
	first=$$(for task in $(FORMAL_FIRST); do grep -qxF "$$task" <<< "$$all" && echo $$task; done); \
	rest=$$(grep -vxF "$$first" <<< "$$all"); \
	$(MAKE) --no-print-directory -j$(FORMAL_CORES) -k formal-tasks FORMAL_TASKS="$$(echo $$first $$rest)" || true
	@status=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  failed=""; \
	  for task in $$(grep -x "$$name\(\..*\)\?" $(FORMAL_DIR)/tasks.txt); do \
	    if [ "$$(cat $(FORMAL_DIR)/$$task.rc 2>/dev/null)" != 0 ]; then \
	      tail -20 $(FORMAL_DIR)/$$task.log 2>/dev/null; failed="$$failed $$task"; \
	    fi; \
	  done; \
	  if [ -z "$$failed" ]; then \
	    echo "formal: $$job passed"; \
	  else \
	    echo "formal: $$job FAILED ($${failed# })"; status=1; \
	  fi; \
	done; \
	exit $$status

formal-tasks: $(addprefix formal-task-,$(FORMAL_TASKS))

# $* is job or job.task, and the task's folder is job or job_task
formal-task-%:
	+@sby -f -d $(FORMAL_DIR)/$(subst .,_,$*) $(filter %/$(word 1,$(subst ., ,$*)).sby,$(FORMAL_JOBS)) \
	  $(word 2,$(subst ., ,$*)) > $(FORMAL_DIR)/$*.log 2>&1; \
	echo $$? > $(FORMAL_DIR)/$*.rc

# -----------------------------------------------------------------------------
# One-line RTL faults, each on a copy against its catching test, and the
# equivalence proofs of the survivors (MUTANTS="M17 M29" for some rows)
# -----------------------------------------------------------------------------
mutants: | $(BUILD)
	BUILD_DIR=$(abspath $(BUILD))/mutants python3 dv/mutants/run.py $(MUTANTS)

# -----------------------------------------------------------------------------
# Line, branch and cover-bin coverage in Verilator, one model a testbench and
# size; fails under 90% lines or branches or on a missed bin that the test
# plan does not list as unreachable
# -----------------------------------------------------------------------------
coverage:
	BUILD_DIR=$(BUILD)/coverage VERILATOR=$(VERILATOR) python3 dv/coverage/run_coverage.py $(TESTS)

clean:
	rm -rf $(BUILD)
