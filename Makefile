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

.PHONY: all lint test long soak elab synth place pnr mutants formal quality clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------
lint:
	verilator --lint-only -Wall -Irtl --top-module $(TOP) -f $(RTL_F)
	slang -Irtl --top $(TOP) -f $(RTL_F)
	@for f in $(RTL_SRC); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 \
	    || { echo "verible-verilog-format: $$f needs formatting"; exit 1; }; \
	done

# -----------------------------------------------------------------------------
# Tests: unit testbenches and top-level tests, each in both simulators
# -----------------------------------------------------------------------------
# The Verilator builds carry coverage, which make coverage then merges.
test:
	@scripts/run_tests.sh $(BUILD)/test

# Top-level tests too long for CI, each in the simulators its line names
long:
	@SIM_COVERAGE=0 scripts/run_tests.sh $(BUILD)/long dv/top/tests_long.list

# Random top-level test on many more seeds, in Verilator, outside CI
SOAK_SEEDS ?= 200
SOAK_FROM  ?= 100

soak:
	SIM_BUILD_ONLY=1 scripts/sim.sh verilator dv/top/files.f tb_top $(BUILD)/soak
	seq $(SOAK_FROM) $$(($(SOAK_FROM) + $(SOAK_SEEDS) - 1)) | xargs -P $$(nproc) -I{} \
	  env SIM_REUSE=1 SIM_LOG=rand_{}.log scripts/sim.sh verilator dv/top/files.f tb_top \
	  $(BUILD)/soak +TEST=rand +SEED={} | tee $(BUILD)/soak/results.txt | grep -v '^PASS' || true
	@echo "soak: $$(grep -c '^PASS' $(BUILD)/soak/results.txt) of $(SOAK_SEEDS) seeds passed"
	@! grep -q '^FAIL' $(BUILD)/soak/results.txt

# -----------------------------------------------------------------------------
# Elaboration: no latch, loop, undriven or multiply driven net
# -----------------------------------------------------------------------------
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# -----------------------------------------------------------------------------
# Synthesis for area (ASAP7)
# -----------------------------------------------------------------------------
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
             WORK_HOME=$(CURDIR)/$(BUILD)/orfs NUM_CORES=4
ORFS_OUT   = $(BUILD)/orfs/results/asap7/pnc_top/base

synth:
	$(ORFS) synth
	$(ORFS) print-WC_NLDM_LIB_FILES print-BC_NLDM_LIB_FILES print-ADDITIONAL_LIBS >$(BUILD)/orfs/libs.txt
	for corner in WC BC; do \
	  STA_CORNER=$$corner \
	  STA_LIBS="$$(sed -n "s/^$${corner}_NLDM_LIB_FILES: //p" $(BUILD)/orfs/libs.txt) $$(sed -n 's/^ADDITIONAL_LIBS: //p' $(BUILD)/orfs/libs.txt)" \
	  RESULTS_DIR=$(ORFS_OUT) SDC_FILE=syn/constraint.sdc \
	    sta -no_init -exit syn/sta.tcl >$(BUILD)/orfs/sta_$$corner.txt || exit 1; \
	  grep -E "^corner|^worst slack|^tns" $(BUILD)/orfs/sta_$$corner.txt; \
	done
	grep -A40 "Chip area" $(BUILD)/orfs/reports/asap7/pnc_top/base/synth_stat.txt | head -5

# Placement with the flow's repair steps, then timing at the slow corner with
# placement parasitics and ideal clocks
place: synth
	$(ORFS) place
	STA_LIBS="$$(sed -n 's/^WC_NLDM_LIB_FILES: //p' $(BUILD)/orfs/libs.txt) $$(sed -n 's/^ADDITIONAL_LIBS: //p' $(BUILD)/orfs/libs.txt)" \
	RESULTS_DIR=$(ORFS_OUT) openroad -exit syn/place_sta.tcl | tee $(BUILD)/orfs/place_sta.txt | grep -E "^worst|^tns"

# The whole flow to a routed block, then timing of each corner with the
# extracted parasitics
ORFS_LOGS  = $(BUILD)/orfs/logs/asap7/pnc_top/base
ORFS_RPT   = $(BUILD)/orfs/reports/asap7/pnc_top/base

pnr:
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/route_sta.tcl RUN_LOG_NAME_STEM=route_sta >/dev/null
	test -f $(ORFS_RPT)/5_route_drc.rpt
	echo "router DRC violations $$(grep -c 'violation type' $(ORFS_RPT)/5_route_drc.rpt)"
	grep -E "^(unrouted|corner|setup|hold|Design area)" $(ORFS_LOGS)/route_sta.log
	grep -q "^Design area" $(ORFS_LOGS)/route_sta.log

# -----------------------------------------------------------------------------
# Mutants: one-line faults of dv/mutants/table.tsv against their tests
# -----------------------------------------------------------------------------
mutants:
	python3 scripts/mutants.py run

# -----------------------------------------------------------------------------
# Formal: every SymbiYosys proof of formal/, in parallel
# -----------------------------------------------------------------------------
formal:
	scripts/formal.sh $(BUILD)/formal

# -----------------------------------------------------------------------------
# Coverage: RTL lines and branches and the test plan's cover points, from the
# Verilator runs of make test (run first when missing or older than the tree)
# -----------------------------------------------------------------------------
.PHONY: coverage

coverage:
	scripts/coverage.sh $(BUILD)/coverage $(BUILD)/test

# -----------------------------------------------------------------------------
# Decision quality: idle-trace replay in Verilator against the energy oracle
# -----------------------------------------------------------------------------
quality:
	dv/quality/run_quality.sh $(BUILD)/qual

clean:
	rm -rf $(BUILD)
