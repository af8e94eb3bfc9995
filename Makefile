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

.PHONY: all ci lint lint-verilator lint-slang elab test synth formal mutants coverage measure clean print-tools

all: lint elab test

# checks run on every landing
ci: lint elab test coverage formal mutants

print-tools:
	@echo $(TOOL_EXES) $(VERILATOR) verilator_coverage $(SLANG) sby yosys python3 g++ make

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
# Synthesis of each build at the slow corner
# -----------------------------------------------------------------------------
synth: | $(BUILD)
	mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) --top $(TOP) $(LARGE_PARAMS) --sdc syn/constraints.sdc \
	  -o $(BUILD)/synth/mlh_top_large.v -f $(RTL_LIST) 2>&1 | tee $(BUILD)/synth/large.log
	$(SYNTH_CMD) --top $(TOP) $(SMALL_PARAMS) --sdc syn/constraints.sdc \
	  -o $(BUILD)/synth/mlh_top_small.v -f $(RTL_LIST) 2>&1 | tee $(BUILD)/synth/small.log

# -----------------------------------------------------------------------------
# Formal proofs at small sizes
# -----------------------------------------------------------------------------
FORMAL_JOBS := $(wildcard dv/formal/*/*.sby)

formal: | $(BUILD)
	@test -n "$(FORMAL_JOBS)" || { echo "no formal job found"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@for job in $(FORMAL_JOBS); do \
	  name=$$(basename $$job .sby); \
	  if sby -f --prefix $(BUILD)/formal/$$name $$job > $(BUILD)/formal/$$name.log 2>&1; then \
	    echo "formal: $$job passed"; \
	  else \
	    tail -20 $(BUILD)/formal/$$name.log; echo "formal: $$job FAILED"; exit 1; \
	  fi; \
	done

# -----------------------------------------------------------------------------
# One-line RTL faults, each on a copy against its catching test
# -----------------------------------------------------------------------------
mutants: | $(BUILD)
	BUILD_DIR=$(BUILD)/mutants python3 dv/mutants/run.py

# -----------------------------------------------------------------------------
# Line and branch coverage of the RTL in Verilator
# -----------------------------------------------------------------------------
coverage:
	BUILD_DIR=$(BUILD)/coverage VERILATOR=$(VERILATOR) python3 dv/coverage/run_coverage.py $(TESTS)

clean:
	rm -rf $(BUILD)
