# Placement and routing of the units, and the gate-level check of the proof build.
# Both run outside CI.

FLOW_HOME ?= /opt/orfs/flow
BUILD ?= build
PYTHON ?= python3

.PHONY: pnr pnr-unit gls

# ---------------------------------------------------------------------------
# Placement and routing, one unit at a time: make pnr, or make pnr-unit UNIT=name
# ---------------------------------------------------------------------------

PNR_UNITS ?= ubf_capture ubf_lane ubf_channel_sum ubf_axi_master ubf_compound ubf_wall_filter \
	ubf_output_writer ubf_beam_geometry ubf_register_block ubf_delay_init ubf_sequencer ubf_ingress ubf_iq_demod ubf_timebase \
	ubf_lane_fanout_group
PNR_JOBS ?= 2
PNR_WORK := $(abspath $(BUILD))/pnr
PNR_FLOW = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/pnr/config.mk) \
	UNIT=$(UNIT) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_JOBS)

pnr:
	@status=0; for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-unit UNIT=$$unit || status=1; \
	done; \
	$(PYTHON) scripts/pnr_report.py $(PNR_WORK) $(PNR_UNITS) && [ $$status -eq 0 ]

pnr-unit:
	@test -n "$(UNIT)" || { echo "pnr-unit: set UNIT"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $(UNIT)"
	@$(PNR_FLOW) finish > $(PNR_WORK)/$(UNIT)_flow.log 2>&1 \
		|| { tail -30 $(PNR_WORK)/$(UNIT)_flow.log; exit 1; }
	@$(PNR_FLOW) RUN_SCRIPT=$(abspath syn/pnr/corners.tcl) RUN_LOG_NAME_STEM=7_corners run \
		> $(PNR_WORK)/$(UNIT)_corners.log 2>&1 \
		|| { tail -30 $(PNR_WORK)/$(UNIT)_corners.log; exit 1; }

# ---------------------------------------------------------------------------
# Gate-level check: the proof build's testbench on the RTL in Verilator, then on
# the synthesized netlist from X in Icarus with the platform's cell models. The two
# runs' AXI writes are compared beat by beat, and the data lines of each are checked
# against the reference model's fixed-point twin: make gls
# ---------------------------------------------------------------------------

IVERILOG ?= iverilog
VVP ?= vvp
GLS_WORK := $(abspath $(BUILD))/gls
GLS_RTL_WORK := $(abspath $(BUILD))/gls_rtl
GLS_SYNTH_WORK := $(abspath $(BUILD))/synth_proof
GLS_NETLIST := $(GLS_SYNTH_WORK)/results/asap7/ubf_proof/base/1_2_yosys.v
GLS_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v)

# Tests of the testbench, each run in its own folder with +test=<name>, and
# the AXI write beats each must give: lines (two data beats and a header, then twice
# eight and a header) and afe (twice four and a header)
GLS_TESTS := lines afe
GLS_BEATS_lines := 21
GLS_BEATS_afe := 10

# The gate-level testbench reports its unknown-value checks as ERROR lines
gls_verdict = $(call run_verdict,$(1)) && ! grep -q "ERROR" $(1)

.PHONY: gls-rtl gls-synth gls-netlist gls-compile

gls: gls-rtl gls-synth gls-netlist
	@test -n "$(strip $(GLS_TESTS))" || { echo "gls: GLS_TESTS names no test"; exit 1; }
	$(foreach test,$(GLS_TESTS),$(PYTHON) dv/gls/compare_beats.py --beats $(GLS_BEATS_$(test)) \
		$(GLS_RTL_WORK)/$(test)/beats.txt $(GLS_WORK)/$(test)/beats.txt && \
		$(PYTHON) dv/gls/model_lines.py --test $(test) $(GLS_WORK)/$(test)/run.log \
		$(GLS_WORK)/$(test)/beats.txt && ) true

$(GLS_RTL_WORK)/Vtb_gls: $(wildcard $(RTL_FILES)) rtl/top/ubf_top_proof.sv dv/gls/tb_gls.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VERILATOR_BASE_FLAGS) -f rtl/ubf.f rtl/top/ubf_top_proof.sv dv/gls/tb_gls.sv \
		--top-module tb_gls -Mdir $(@D) -o Vtb_gls > $(@D)/build.log 2>&1 \
		|| { tail -30 $(@D)/build.log; exit 1; }
	@$(call prune_objs,$(@D))

gls-rtl: $(addprefix gls-rtl-,$(GLS_TESTS))

gls-rtl-%: $(GLS_RTL_WORK)/Vtb_gls
	@mkdir -p $(GLS_RTL_WORK)/$*; rm -f $(GLS_RTL_WORK)/$*/beats.txt
	cd $(GLS_RTL_WORK)/$* && ../Vtb_gls $(SIM_RUN_FLAGS) +test=$* > run.log 2>&1; status=$$?; \
		tail -8 run.log; $(call gls_verdict,run.log)
	$(PYTHON) dv/gls/model_lines.py --test $* $(GLS_RTL_WORK)/$*/run.log $(GLS_RTL_WORK)/$*/beats.txt

gls-synth:
	@mkdir -p $(GLS_SYNTH_WORK)
	TMPDIR=/tmp nice $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) SYNTH_BUILD=proof \
		WORK_HOME=$(GLS_SYNTH_WORK) NUM_CORES=2 synth > $(GLS_SYNTH_WORK)/flow.log 2>&1 \
		|| { tail -30 $(GLS_SYNTH_WORK)/flow.log; exit 1; }
	@$(PYTHON) scripts/synth_cells.py $(GLS_SYNTH_WORK)/reports/asap7/ubf_proof/base/synth_stat.txt

gls-compile:
	@mkdir -p $(GLS_WORK)
	@test -n "$(GLS_CELLS)" || { echo "gls: no cell models in $(FLOW_HOME)"; exit 1; }
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist, run make gls-synth"; exit 1; }
	$(IVERILOG) -g2012 -s tb_gls -o $(GLS_WORK)/sim dv/gls/tb_gls.sv $(GLS_NETLIST) \
		$(wildcard dv/macros/*.sv) $(GLS_CELLS) > $(GLS_WORK)/build.log 2>&1 \
		|| { grep -v "sorry: ifnone" $(GLS_WORK)/build.log | tail -30; exit 1; }

gls-netlist: $(addprefix gls-netlist-,$(GLS_TESTS))

gls-netlist-%: gls-compile
	@mkdir -p $(GLS_WORK)/$*; rm -f $(GLS_WORK)/$*/beats.txt
	cd $(GLS_WORK)/$* && $(VVP) -n ../sim +test=$* > run.log 2>&1; status=$$?; tail -12 run.log; \
		$(call gls_verdict,run.log)
