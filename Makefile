# =============================================================================
# Makefile : lint, test, elaboration and synthesis of Panacade-PMU
# =============================================================================

SHELL      := /bin/bash
BUILD      := build
RTL_F      := rtl/pnc.f
RTL_SRC    := $(shell cat $(RTL_F))
TOP        := pnc_top
UNIT_DIRS  := $(sort $(dir $(wildcard dv/unit/*/files.f)))
TOP_TESTS  := $(shell grep -v '^\s*\#' dv/top/tests.list 2>/dev/null)
SIMS       := icarus verilator
export TMPDIR := /tmp

.PHONY: all lint test elab synth unit top mutants clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -Irtl --top-module $(TOP) -f $(RTL_F)
	slang -Irtl --top $(TOP) -f $(RTL_F)
	verible-verilog-format --verify $(RTL_SRC) \
	  || { echo "verible-verilog-format: files above need formatting"; exit 1; }

# -----------------------------------------------------------------------------
# Tests: unit testbenches and top-level tests, each in both simulators
# -----------------------------------------------------------------------------
test:
	@scripts/run_tests.sh $(BUILD)/test

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Synthesis for area (ASAP7)
# -----------------------------------------------------------------------------
synth:
	mkdir -p $(BUILD)/synth
	yosys -l $(BUILD)/synth/yosys.log -c syn/synth.tcl

clean:
	rm -rf $(BUILD)
