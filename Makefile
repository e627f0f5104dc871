# Unau-BF build, lint and test targets.

SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

RTL_FILES := $(shell grep -v '^\s*$$' rtl/ubf.f)
SHIPPED_BUILDS := large small
ALL_BUILDS := large small proof

SIM_JOBS ?= 2
COVERAGE ?= 1
COVERAGE_DIR := $(BUILD)/coverage

# The C++ of a model is compiled at -O1 in twice as many pieces as there are jobs.
# Verilator inlines every module task into its caller, so the top-level testbench
# calls each test in a fork, whose branch is compiled as a function of its own. The
# largest test function is then about 10,000 lines, where one coroutine of 88,000
# lines took gcc many minutes. The test functions still share one piece, which is
# the longest. Never add -march=native: gcc 12 miscompiles the models under it on
# some hosts.
SIM_CXX_OPT ?= -O1
# An elaboration-time $error of a design check is only a warning in Verilator, and
# -Wno-fatal would let the build go on with the check unmet, so it is made an error.
VERILATOR_BASE_FLAGS := --binary --timing --assert -Wno-fatal -Werror-USERERROR -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --output-split 20000 --output-groups $$(($(SIM_JOBS) * 2)) \
	-j $(SIM_JOBS) -MAKEFLAGS OPT_FAST=$(SIM_CXX_OPT) -MAKEFLAGS OPT_GLOBAL=$(SIM_CXX_OPT)
SIM_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+1

# Verilator's objects go through ccache where it is installed, so a mutant's build
# recompiles only the files that its one-line change touches
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# The cache holds about 1 GB after a full make check, so the cap never evicts in CI
CCACHE_MAXSIZE ?= 2G
export OBJCACHE CCACHE_DIR CCACHE_MAXSIZE

# A built model keeps only its binary and logs. Its precompiled headers alone are about
# 180 MB a build, and a full make check builds some 85 models, mutants included.
prune_objs = find $(1) -maxdepth 1 -type f \( -name '*.gch' -o -name '*.o' -o -name '*.a' -o -name '*.cpp' \
	-o -name '*.h' -o -name '*.d' \) -delete

# Line, branch and cover-point coverage of rtl/. Testbench code is left out of the
# instrumentation, but its cover properties are kept.
VERILATOR_SIM_FLAGS := $(VERILATOR_BASE_FLAGS)
ifeq ($(COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user $(BUILD)/coverage_off.vlt
coverage_file = +verilator+coverage+file+$(abspath $(COVERAGE_DIR))/$(1).dat
endif

# A simulation passes only when it exits 0, prints TEST PASSED and reports no error
run_verdict = [ $$status -eq 0 ] && grep -q "TEST PASSED" $(1) && ! grep -qE "%Error|%Fatal|TEST FAILED" $(1)

.PHONY: all check lint elab test unit top top-build top-run coverage formal formal-sim mutants synth timing ports-unit clean

all: check

# The checks that CI runs, in three parallel streams. Coverage reads the data that the tests leave.
check:
	BUILD=$(BUILD) scripts/run_check.sh

# ---------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each shipped build
# ---------------------------------------------------------------------------

# Casts that are no-ops in one build carry widths that differ in another, and a
# unique case keeps its default arm as the safe state for synthesis.
SLANG_WAIVERS := -Wno-useless-cast -Wno-case-redundant-default

lint:
	@set -e; for build in $(SHIPPED_BUILDS); do \
		echo "verilator lint: $$build"; \
		$(VERILATOR) --lint-only -Wall rtl/lint/verilator.vlt -f rtl/ubf.f \
			rtl/top/ubf_top_$$build.sv --top-module ubf_top_$$build; \
		echo "slang: $$build"; \
		$(SLANG) -q -f rtl/ubf.f rtl/top/ubf_top_$$build.sv --top ubf_top_$$build \
			-Wextra -Werror $(SLANG_WAIVERS); \
	done
	@echo "lint: passed"

# ---------------------------------------------------------------------------
# Elaboration: Yosys reads every build and rejects latches, loops, undriven and
# multiply driven nets
# ---------------------------------------------------------------------------

# The builds are read side by side, each with its own log.
elab:
	@mkdir -p $(BUILD)/elab; rm -f $(BUILD)/elab/*.failed
	@for build in $(ALL_BUILDS); do \
		( $(YOSYS) -q -l $(BUILD)/elab/$$build.log -c syn/elab.tcl -- $$build $(RTL_FILES) > /dev/null 2>&1 \
			&& echo "yosys elab: $$build passed" \
			|| { echo "yosys elab: $$build failed"; tail -30 $(BUILD)/elab/$$build.log; \
				touch $(BUILD)/elab/$$build.failed; } ) & \
	done; wait
	@if ls $(BUILD)/elab/*.failed > /dev/null 2>&1; then exit 1; fi
	@echo "elab: passed"

# ---------------------------------------------------------------------------
# Tests
# ---------------------------------------------------------------------------

test:
	scripts/run_tests.sh all

$(BUILD)/coverage_off.vlt:
	@mkdir -p $(@D)
	@printf '`verilator_config\ncoverage_off -file "dv/*"\n' > $@

SIM_CONFIG := $(if $(filter 1,$(COVERAGE)),$(BUILD)/coverage_off.vlt)

$(BUILD)/unit/%/Vtb: dv/unit/%/files.f $(wildcard $(RTL_FILES)) $(wildcard dv/unit/*/*.sv) $(wildcard dv/common/*.sv) $(wildcard dv/formal/*.sv) | $(SIM_CONFIG)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) -f dv/unit/$*/files.f --top-module tb_$* \
		-Mdir $(@D) -o Vtb > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	@$(call prune_objs,$(@D))

# One unit test: make unit UNIT=name
unit: $(BUILD)/unit/$(UNIT)/Vtb
	@if [ -f dv/unit/$(UNIT)/gen.py ]; then $(PYTHON) dv/unit/$(UNIT)/gen.py $(BUILD)/unit/$(UNIT); fi
	@mkdir -p $(COVERAGE_DIR); rm -f $(COVERAGE_DIR)/unit-$(UNIT).dat
	cd $(BUILD)/unit/$(UNIT) && ./Vtb $(SIM_RUN_FLAGS) $(call coverage_file,unit-$(UNIT)) $(ARGS) > run.log 2>&1; \
		status=$$?; cat run.log; \
		$(call run_verdict,run.log)

# Top-level testbench, compiled once per build: make top-build CONFIG=large
CONFIG ?= large
TOP_DEFINES_large :=
TOP_DEFINES_small := +define+UBF_BUILD_SMALL

TOP_BINARY := $(BUILD)/top_$(CONFIG)/Vtb_top

top-build: $(TOP_BINARY)

$(TOP_BINARY): $(wildcard $(RTL_FILES)) $(wildcard dv/top/*.sv) $(wildcard dv/top/*.svh) dv/top/files.f | $(SIM_CONFIG)
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(TOP_DEFINES_$(CONFIG)) -f dv/top/files.f --top-module tb_top \
		-Mdir $(@D) -o Vtb_top > $(@D)/build.log 2>&1 || (tail -40 $(@D)/build.log; exit 1)
	@$(call prune_objs,$(@D))

# One top-level test: make top TEST=name CONFIG=large CASE=case-or-dash.
# make top-run runs it on the binary as it stands and never rebuilds, so parallel
# runs of one build cannot start builds of their own.
CASE ?= -
top: top-build
	@$(MAKE) --no-print-directory top-run

top-run:
	@test -x $(TOP_BINARY) || { echo "top-run: $(TOP_BINARY) missing, run make top-build CONFIG=$(CONFIG)"; exit 1; }
	@mkdir -p $(BUILD)/top_runs/$(TEST) $(COVERAGE_DIR); rm -f $(COVERAGE_DIR)/top-$(TEST).dat
	@if [ "$(CASE)" != "-" ]; then \
		$(PYTHON) dv/model/make_case.py --case $(CASE) --build $(CONFIG) --out $(BUILD)/top_runs/$(TEST) \
			|| exit 1; fi
	cd $(BUILD)/top_runs/$(TEST) && $(abspath $(TOP_BINARY)) $(SIM_RUN_FLAGS) $(call coverage_file,top-$(TEST)) \
		+case=. $(PLUSARGS) > run.log 2>&1; \
		status=$$?; tail -30 run.log; \
		$(call run_verdict,run.log)

# ---------------------------------------------------------------------------
# Coverage of rtl/ over every unit and top-level test of the last make test.
# Each test leaves its own data file, and a missing one fails the report.
# ---------------------------------------------------------------------------

coverage:
	@$(PYTHON) scripts/coverage_report.py --exclusions dv/coverage_exclusions.txt --out $(COVERAGE_DIR) \
		$(foreach unit,$(notdir $(wildcard dv/unit/*)),$(COVERAGE_DIR)/unit-$(unit).dat) \
		$$(awk '!/^#/ && NF {print "$(COVERAGE_DIR)/top-" $$1 ".dat"}' dv/top/tests.txt)

clean:
	rm -rf $(BUILD)

# ---------------------------------------------------------------------------
# Formal proofs: every dv/formal/*.sby on the proof build
# ---------------------------------------------------------------------------

FORMAL_JOBS ?= $(shell nproc)

# The long proofs carry a time limit of their own, and they start first. One or
# a few proofs: make formal FORMAL_PROOFS="compound_order compound_cover"
FORMAL_PROOFS ?=
FORMAL_FILES := $(if $(strip $(FORMAL_PROOFS)),$(patsubst %,dv/formal/%.sby,$(FORMAL_PROOFS)),dv/formal/*.sby)

formal:
	@mkdir -p $(BUILD)/formal; rm -f $(BUILD)/formal/failed
	@proofs=$$(grep -l '^timeout' $(FORMAL_FILES); grep -L '^timeout' $(FORMAL_FILES)); \
	if [ -z "$$proofs" ]; then echo "formal: no proof files found"; exit 1; fi; \
	printf '%s\n' $$proofs | xargs -P $(FORMAL_JOBS) -I{} sh -c \
		'name=$$(basename {} .sby); \
		if sby -f -d $(BUILD)/formal/$$name {} > $(BUILD)/formal/$$name.log 2>&1 \
			&& grep -q "DONE (PASS" $(BUILD)/formal/$$name.log; then \
			echo "PASS  $$name"; \
		else \
			echo "FAIL  $$name (log: $(BUILD)/formal/$$name.log)"; echo $$name >> $(BUILD)/formal/failed; \
		fi'; \
	if [ -s $(BUILD)/formal/failed ]; then rm -f $(BUILD)/formal/failed; exit 1; fi

# Concurrent SVA twins of the proofs, in Verilator
formal-sim:
	@mkdir -p $(BUILD)/formal_sim
	$(VERILATOR) $(VERILATOR_BASE_FLAGS) -f dv/formal/twins.f --top-module tb_formal_twins \
		-Mdir $(BUILD)/formal_sim -o Vtb > $(BUILD)/formal_sim/build.log 2>&1 \
		|| (tail -40 $(BUILD)/formal_sim/build.log; exit 1)
	@$(call prune_objs,$(BUILD)/formal_sim)
	$(BUILD)/formal_sim/Vtb $(SIM_RUN_FLAGS) > $(BUILD)/formal_sim/run.log 2>&1; status=$$?; \
		tail -5 $(BUILD)/formal_sim/run.log; \
		$(call run_verdict,$(BUILD)/formal_sim/run.log)

# ---------------------------------------------------------------------------
# Mutants: every row of dv/mutants/mutants.tsv, applied to a copy of the tree and
# run against its unit test. make mutants-draw appends new rows and is run by hand.
# ---------------------------------------------------------------------------

mutants:
	BUILD=$(BUILD) $(PYTHON) scripts/run_mutants.py

mutants-draw:
	$(PYTHON) scripts/draw_mutants.py --count 30 --seed $(or $(SEED),1) $(DRAW_ARGS)

# ---------------------------------------------------------------------------
# Synthesis with the stock OpenROAD flow: make synth SYNTH_BUILD=large
# ---------------------------------------------------------------------------

SYNTH_BUILD ?= large
SYNTH_JOBS ?= 2
FLOW_HOME ?= /opt/orfs/flow
SYNTH_WORK := $(abspath $(BUILD))/synth_$(SYNTH_BUILD)
SYNTH_FLOW := nice $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) SYNTH_BUILD=$(SYNTH_BUILD) \
	WORK_HOME=$(SYNTH_WORK) NUM_CORES=$(SYNTH_JOBS)

synth:
	@mkdir -p $(SYNTH_WORK)
	TMPDIR=/tmp $(SYNTH_FLOW) synth > $(SYNTH_WORK)/flow.log 2>&1 || { tail -30 $(SYNTH_WORK)/flow.log; exit 1; }
	@report=$(SYNTH_WORK)/reports/asap7/ubf_$(SYNTH_BUILD)/base/synth_stat.txt; \
	test -f $$report || { echo "synth: no statistics report"; exit 1; }; \
	$(PYTHON) scripts/synth_cells.py $$report

# Setup at WC on the netlist of make synth, data pins only: make timing SYNTH_BUILD=large
timing:
	@netlist=$(SYNTH_WORK)/results/asap7/ubf_$(SYNTH_BUILD)/base/1_2_yosys.v; \
	test -f $$netlist || { echo "timing: no netlist in $(SYNTH_WORK), run make synth first"; exit 1; }; \
	libs=$$($(SYNTH_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES://'); \
	LIB_FILES="$$libs" NETLIST=$$netlist DESIGN_NAME=ubf_top_$(SYNTH_BUILD) SDC_FILE=$(abspath syn/constraint.sdc) \
		UBF_APB_CROSSING_TCL=$(abspath syn/apb_crossing.tcl) \
		nice sta -no_splash -exit syn/timing.tcl > $(SYNTH_WORK)/timing.log 2>&1; \
	grep -E "^(tns|worst slack|Error)" $(SYNTH_WORK)/timing.log; \
	grep -q "^worst slack" $(SYNTH_WORK)/timing.log && ! grep -q "^Error" $(SYNTH_WORK)/timing.log && \
	$(PYTHON) scripts/timing_units.py $(SYNTH_WORK)/timing.log

# One unit of the large build, synthesized and timed on its own before placement:
# make synth-unit UNIT=ubf_lane (results in $(BUILD)/synth_units)
UNIT_WORK := $(abspath $(BUILD))/synth_units
UNIT_FLOW := $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/unit_config.mk) UNIT=$(UNIT) WORK_HOME=$(UNIT_WORK)

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT"; exit 1; }
	@mkdir -p $(UNIT_WORK)
	TMPDIR=/tmp $(UNIT_FLOW) synth > $(UNIT_WORK)/$(UNIT)_flow.log 2>&1 || { tail -30 $(UNIT_WORK)/$(UNIT)_flow.log; exit 1; }
	@$(PYTHON) scripts/synth_cells.py $(UNIT_WORK)/reports/asap7/$(UNIT)/base/synth_stat.txt
	@libs=$$($(UNIT_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES://'); \
	{ for lib in $$libs; do echo "read_liberty $$lib"; done; \
		echo "read_verilog $(UNIT_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v"; \
		echo "link_design $(UNIT)"; \
		echo "read_sdc $(abspath syn/unit_constraint.sdc)"; \
		echo "report_checks -path_delay max -group_path_count 5"; \
		echo "report_worst_slack -max"; \
	} | DESIGN_NAME=$(UNIT) UBF_APB_CROSSING_TCL=$(abspath syn/apb_crossing.tcl) sta -no_splash \
		> $(UNIT_WORK)/$(UNIT)_sta.log 2>&1; \
	grep -E "^(worst slack|Error)" $(UNIT_WORK)/$(UNIT)_sta.log; \
	grep -q "^worst slack" $(UNIT_WORK)/$(UNIT)_sta.log && ! grep -q "^Error" $(UNIT_WORK)/$(UNIT)_sta.log
# What drives each output of a unit and the delay of each port inside it, on the
# netlist of make synth-unit: make ports-unit UNIT=ubf_compound
ports-unit:
	@test -n "$(UNIT)" || { echo "ports-unit: set UNIT"; exit 1; }
	@netlist=$(UNIT_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v; \
	test -f $$netlist || { echo "ports-unit: no netlist, run make synth-unit UNIT=$(UNIT) first"; exit 1; }; \
	libs=$$($(UNIT_FLOW) -s print-LIB_FILES | sed 's/^LIB_FILES://'); \
	LIB_FILES="$$libs" NETLIST=$$netlist DESIGN_NAME=$(UNIT) SDC_FILE=$(abspath syn/unit_constraint.sdc) \
		UBF_APB_CROSSING_TCL=$(abspath syn/apb_crossing.tcl) \
		nice sta -no_splash -exit scripts/unit_ports.tcl > $(UNIT_WORK)/$(UNIT)_ports.log 2>&1; \
	sed -n '/^Outputs: /,/^Ports: end/p' $(UNIT_WORK)/$(UNIT)_ports.log; \
	grep "^Error" $(UNIT_WORK)/$(UNIT)_ports.log; \
	grep -q "^Ports: end" $(UNIT_WORK)/$(UNIT)_ports.log && ! grep -q "^Error" $(UNIT_WORK)/$(UNIT)_ports.log
include syn/pnr.mk
