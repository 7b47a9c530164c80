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

.PHONY: all lint test long soak elab synth synth-hier place pnr pnr-unit gls mutants formal quality clean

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

# Random top-level test (SOAK_TEST: rand, rand_pred or rand_mix) on many more
# seeds, in Verilator, outside CI
SOAK_SEEDS ?= 200
SOAK_FROM  ?= 100
SOAK_TEST  ?= rand

soak:
	SIM_BUILD_ONLY=1 scripts/sim.sh verilator dv/top/files.f tb_top $(BUILD)/soak
	seq $(SOAK_FROM) $$(($(SOAK_FROM) + $(SOAK_SEEDS) - 1)) | xargs -P $$(nproc) -I{} \
	  env SIM_REUSE=1 SIM_LOG=$(SOAK_TEST)_{}.log scripts/sim.sh verilator dv/top/files.f tb_top \
	  $(BUILD)/soak +TEST=$(SOAK_TEST) +SEED={} | tee $(BUILD)/soak/results.txt | grep -v '^PASS' || true
	@echo "soak: $$(grep -c '^PASS' $(BUILD)/soak/results.txt) of $(SOAK_SEEDS) seeds of $(SOAK_TEST) passed"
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
ORFS_CALL  = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk NUM_CORES=4
ORFS       = $(ORFS_CALL) UNIT= WORK_HOME=$(CURDIR)/$(BUILD)/orfs
ORFS_OUT   = $(BUILD)/orfs/results/asap7/pnc_top/base
ORFS_RPT   = $(BUILD)/orfs/reports/asap7/pnc_top/base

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
	grep -A40 "Chip area" $(ORFS_RPT)/synth_stat.txt | head -5

# Cell count and area of every unit, from a synthesis that keeps the module
# hierarchy. Keeping the boundaries stops some optimization, so the sum is a
# little above the flat figure of make synth.
HIER_HOME  = $(CURDIR)/$(BUILD)/synth_hier
HIER_ORFS  = $(ORFS_CALL) UNIT= WORK_HOME=$(HIER_HOME) SYNTH_HIERARCHICAL=1

synth-hier:
	$(HIER_ORFS) synth
	LIB_FILES="$$($(HIER_ORFS) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	HIER_NETLIST=$(HIER_HOME)/results/asap7/pnc_top/base/1_2_yosys.v \
	HIER_REPORT=$(HIER_HOME)/units.txt \
	  yosys -q -l $(HIER_HOME)/stat.log -c syn/synth_hier.tcl
	grep -B2 -A6 "=== design hierarchy ===" $(HIER_HOME)/units.txt | head -20

# Placement with the flow's repair steps, then timing at the slow corner with
# placement parasitics and ideal clocks. PLACE_STEP=cts goes on to clock-tree
# synthesis and times both corners with propagated clocks.
PLACE_STEP ?= place

place: synth
	$(ORFS) $(PLACE_STEP)
	STA_LIBS="$$(sed -n 's/^WC_NLDM_LIB_FILES: //p' $(BUILD)/orfs/libs.txt) $$(sed -n 's/^ADDITIONAL_LIBS: //p' $(BUILD)/orfs/libs.txt)" \
	RESULTS_DIR=$(ORFS_OUT) openroad -exit syn/place_sta.tcl | tee $(BUILD)/orfs/place_sta.txt | grep -E "^worst|^tns"
	if [ "$(PLACE_STEP)" = cts ]; then \
	  $(ORFS) run RUN_SCRIPT=$(CURDIR)/syn/route_sta.tcl RUN_LOG_NAME_STEM=cts_sta STA_STAGE=4_cts >/dev/null; \
	  grep -E "^(corner|setup|hold|Design area)" $(BUILD)/orfs/logs/asap7/pnc_top/base/cts_sta.log; \
	fi

# -----------------------------------------------------------------------------
# Layout: every unit of pnc_top routed alone from the same config and SDC
# -----------------------------------------------------------------------------
# The whole block is too large to route in memory, so make pnr takes the units
# in turn (or only UNIT) and fails unless each one is fully routed, free of
# router DRC violations and free of negative slack at both corners.
PNR_UNITS  = pnc_domain_seq pnc_dep pnc_flush_if pnc_rst_clk pnc_pkg_seq \
             pnc_dvfs pnc_idle_mon pnc_breakeven pnc_power_est pnc_regs \
             pnc_predict pnc_sensor pnc_cap
UNIT      ?=

pnr:
	@failed=""; \
	for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	cat $(foreach u,$(or $(UNIT),$(PNR_UNITS)),$(BUILD)/pnr/$(u)/summary.txt) 2>/dev/null; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

PNR_HOME   = $(CURDIR)/$(BUILD)/pnr/$(PNR_UNIT)
PNR_LOGS   = $(PNR_HOME)/logs/asap7/$(PNR_UNIT)/base
PNR_ORFS   = $(ORFS_CALL) UNIT=$(PNR_UNIT) WORK_HOME=$(PNR_HOME)

pnr-unit:
	mkdir -p $(PNR_HOME)
	rm -f $(PNR_HOME)/summary.txt
	$(PNR_ORFS) finish >$(PNR_HOME)/flow.log 2>&1 || { tail -20 $(PNR_HOME)/flow.log; exit 1; }
	$(PNR_ORFS) run RUN_SCRIPT=$(CURDIR)/syn/route_sta.tcl RUN_LOG_NAME_STEM=route_sta >/dev/null
	PNR_UNIT=$(PNR_UNIT) PNR_LOGS=$(PNR_LOGS) \
	  PNR_REPORTS=$(PNR_HOME)/reports/asap7/$(PNR_UNIT)/base \
	  syn/pnr_summary.sh >$(PNR_HOME)/summary.txt
	cat $(PNR_HOME)/summary.txt
	grep -q "^result pass" $(PNR_HOME)/summary.txt

# -----------------------------------------------------------------------------
# Gate-level simulation of the synthesized block in Icarus, outside CI
# -----------------------------------------------------------------------------
# The flow's synthesis netlist with the platform's cell models and the RAM
# macro models. It must pass core_e2e and leave reset with known outputs.
GLS_DIR    = $(BUILD)/gls
GLS_CELLS  = $(addprefix $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_, \
             AO_RVT_TT_201020.v INVBUF_RVT_TT_201020.v OA_RVT_TT_201020.v \
             SIMPLE_RVT_TT_201020.v SEQ_RVT_TT_220101.v)
GLS_TESTS ?= core_e2e

gls:
	test -f $(ORFS_OUT)/1_2_yosys.v || { echo "gls: no netlist, run make synth first"; exit 1; }
	mkdir -p $(GLS_DIR)
	{ echo "+define+GLS"; grep '_pkg\.sv$$' $(RTL_F); grep -v '^rtl/' dv/top/files.f; \
	  echo dv/gls/tb_gls_reset.sv; } >$(GLS_DIR)/bench.f
	printf '%s\n' $(GLS_CELLS) $(wildcard dv/models/*.sv) $(ORFS_OUT)/1_2_yosys.v >$(GLS_DIR)/netlist.f
	scripts/sim.sh icarus "$(GLS_DIR)/bench.f $(GLS_DIR)/netlist.f" tb_gls_reset $(GLS_DIR)/reset
	for test in $(GLS_TESTS); do \
	  scripts/sim.sh icarus "$(GLS_DIR)/bench.f $(GLS_DIR)/netlist.f" tb_top $(GLS_DIR)/top +TEST=$$test || exit 1; \
	done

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
