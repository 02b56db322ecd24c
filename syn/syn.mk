# Synthesis, timing and layout with the OpenROAD flow on ASAP7

BUILD ?= build
SYN_BUILD := $(abspath $(BUILD))/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_SDC := $(CURDIR)/syn/constraint.sdc
SYN_TOP_BLOCKS := 16
SYN_UNIT_BLOCKS ?= 4
SYN_SAMPLE_WIDTH ?= 14
SYN_MERGE_DEPTH ?= 128
NUM_CORES ?= $(shell nproc)
STA ?= sta

# Layout runs at the smallest legal build, smallest unit first
PNR_UNITS ?= kgl_merge kgl_admit kgl_egress kgl_blockbuild kgl_lane kgl_ctrl kgl_coinc
PNR_BLOCKS ?= 4
PNR_SAMPLE_WIDTH ?= 12
PNR_MERGE_DEPTH ?= 64

syn_need_flow = $(if $(FLOW_HOME),,$(error FLOW_HOME is not set))

# $(1) unit, $(2) blocks, $(3) sample width, $(4) merge depth, $(5) work
# folder. Layouts have a folder of their own, so that a synthesis run never
# cleans up under a running layout.
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  WORK_HOME=$(5) KGL_UNIT=$(1) KGL_NUM_BLOCKS=$(2) KGL_SAMPLE_WIDTH=$(3) \
  KGL_MERGE_DEPTH=$(4) NUM_CORES=$(NUM_CORES) TMPDIR=/tmp
syn_name = $(1)_b$(2)_w$(3)_d$(4)

# Arguments as for syn_flow, then $(6) flow variable; shell text that
# prints its value
syn_var = $$($(call syn_flow,$(1),$(2),$(3),$(4),$(5)) -s print-$(6) | sed -n 's/^$(6): //p')

# Arguments as for syn_flow, then $(6) corner, $(7) netlist stem, $(8) read
# its SPEF if set
define syn_sta
results=$(call syn_var,$(1),$(2),$(3),$(4),$(5),RESULTS_DIR) && \
reports=$(call syn_var,$(1),$(2),$(3),$(4),$(5),REPORTS_DIR) && \
KGL_TOP=$(1) KGL_NETLIST=$$results/$(7).v KGL_SDC=$(SYN_SDC) KGL_CORNER=$(6) \
  KGL_LIBS="$(call syn_var,$(1),$(2),$(3),$(4),$(5),$(6)_LIB_FILES)" \
  KGL_REPORT=$$reports/sta_$(7)_$(6).rpt $(if $(8),KGL_SPEF=$$results/$(7).spef) \
  $(STA) -no_splash -exit syn/sta.tcl
endef

# $(1) unit, $(2) blocks; fresh synthesis, then timing at the slow corner
syn_unit_flow = $(call syn_flow,$(1),$(2),$(SYN_SAMPLE_WIDTH),$(SYN_MERGE_DEPTH),$(SYN_BUILD))
syn_log = $(SYN_BUILD)/$(call syn_name,$(1),$(2),$(SYN_SAMPLE_WIDTH),$(SYN_MERGE_DEPTH)).log
define syn_unit
@mkdir -p $(SYN_BUILD)
@echo "synthesizing $(1) with $(2) blocks, $(SYN_SAMPLE_WIDTH)-bit samples and merge depth $(SYN_MERGE_DEPTH), log in $(call syn_log,$(1),$(2))"
@{ $(call syn_unit_flow,$(1),$(2)) clean_synth && \
  $(call syn_unit_flow,$(1),$(2)) synth; } > $(call syn_log,$(1),$(2)) 2>&1
@set -o pipefail; \
  $(call syn_sta,$(1),$(2),$(SYN_SAMPLE_WIDTH),$(SYN_MERGE_DEPTH),$(SYN_BUILD),WC,1_2_yosys) | \
  tee -a $(call syn_log,$(1),$(2))
endef

.PHONY: synth synth-unit pnr pnr-reset

synth:
	$(syn_need_flow)
	$(call syn_unit,kgl_top,$(SYN_TOP_BLOCKS))

synth-unit:
	$(syn_need_flow)
	$(if $(KGL_UNIT),,$(error synth-unit needs KGL_UNIT, for example KGL_UNIT=kgl_admit))
	$(call syn_unit,$(KGL_UNIT),$(SYN_UNIT_BLOCKS))

# Layout runs one unit at a time, because each takes hours and many GB
PNR_DIR := $(SYN_BUILD)/pnr
PNR_SUFFIX := b$(PNR_BLOCKS)_w$(PNR_SAMPLE_WIDTH)_d$(PNR_MERGE_DEPTH)
PNR_STAMPS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)_$(PNR_SUFFIX).ok)
PNR_ITEMS := $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)_$(PNR_SUFFIX).ok:$(unit)_$(PNR_SUFFIX))
pnr_flow = $(call syn_flow,$(1),$(PNR_BLOCKS),$(PNR_SAMPLE_WIDTH),$(PNR_MERGE_DEPTH),$(PNR_DIR))
pnr_var = $(call syn_var,$(1),$(PNR_BLOCKS),$(PNR_SAMPLE_WIDTH),$(PNR_MERGE_DEPTH),$(PNR_DIR),$(2))
pnr_sta = $(call syn_sta,$(1),$(PNR_BLOCKS),$(PNR_SAMPLE_WIDTH),$(PNR_MERGE_DEPTH),$(PNR_DIR),$(2),6_final,spef)

pnr:
	$(syn_need_flow)
	@mkdir -p $(PNR_DIR)
	@rm -f $(PNR_STAMPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j1 $(PNR_STAMPS) || true
	@$(call summarize,pnr,$(PNR_ITEMS),pnr: %d passed$(comma) %d failed)

# Full flow, then no router DRC violation and no negative slack at either
# corner. The flow itself stops on a net that is left unrouted.
$(PNR_DIR)/%_$(PNR_SUFFIX).ok: FORCE
	@rm -f $@
	@echo "layout of $* at $(PNR_SUFFIX), log in $(@D)/$*_$(PNR_SUFFIX).log"
	@{ start=$$(date +%s) && \
	  $(call pnr_flow,$*) clean_all && \
	  $(call pnr_flow,$*) finish && \
	  echo "flow finished after $$(( $$(date +%s) - start )) s" && \
	  drc=$(call pnr_var,$*,REPORTS_DIR)/5_route_drc.rpt && \
	  test -f $$drc && \
	  echo "router DRC violations: $$(grep -c 'violation type' $$drc)" && \
	  ! grep -q 'violation type' $$drc && \
	  $(call pnr_sta,$*,WC) && \
	  $(call pnr_sta,$*,BC); } > $(@D)/$*_$(PNR_SUFFIX).log 2>&1
	@touch $@

# Netlist simulation
IVERILOG ?= iverilog
VVP ?= vvp
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
MACRO_MODELS := $(filter rtl/macros/%,$(shell grep -v '^ *//' $(SIM_F)))
RTL_SOURCES := $(shell grep -v '^ *//' $(RTL_F))

# Gate-level simulation of kgl_top, synthesized at the layout size in a run
# folder of its own
GATE_DIR := $(SYN_BUILD)/gate
GATE_NETLIST := $(GATE_DIR)/kgl_top_gates.v
gate_flow = $(call syn_flow,kgl_top,$(PNR_BLOCKS),$(PNR_SAMPLE_WIDTH),$(PNR_MERGE_DEPTH),$(GATE_DIR))
gate_var = $(call syn_var,kgl_top,$(PNR_BLOCKS),$(PNR_SAMPLE_WIDTH),$(PNR_MERGE_DEPTH),$(GATE_DIR),$(1))

# The chain test at that build, from its top-level test build (SIM_<test>
# and the TB_, SRCS_, VFLAGS_ and PLUSARGS_ of dv/top/top.mk). The bench
# drives and observes the ports only, and the stream checker compares every
# packet with the model there. kgl_top_model_chk and the cover points are
# left out, because they bind into the units.
GATE_TEST ?= kgl_top_sweep_small
GATE_BUILD = $(SIM_$(GATE_TEST))
GATE_SEED ?= 1
GATE_PLUSARGS ?=
GATE_TIMEOUT ?= 14400
GATE_SOURCES = $(filter %_pkg.sv,$(RTL_SOURCES)) $(MACRO_MODELS) $(GATE_NETLIST) \
  syn/kgl_top_gate.sv dv/checkers/kgl_top_chk.sv syn/kgl_top_gate_bind.sv \
  $(filter-out dv/checkers/kgl_top_model_% $(COVERAGE_SOURCES),$(SRCS_$(GATE_BUILD))) \
  $(wildcard $(TEST_DIR_$(GATE_BUILD))/*.sv)

# The gate-level model is about 220 MB of C++, so we compile it without
# optimization to keep the build short (about two minutes with two jobs)
GATE_VFLAGS ?= -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
GATE_DEFINES := -DKGL_GATE_NUM_BLOCKS=$(PNR_BLOCKS) -DKGL_GATE_SAMPLE_WIDTH=$(PNR_SAMPLE_WIDTH) \
  -DKGL_GATE_MERGE_DEPTH=$(PNR_MERGE_DEPTH)

.PHONY: gate-test gate-reset

gate-test: $(GATE_DIR)/sim/simv
	@rm -f $(GATE_DIR)/sim/$(GATE_TEST).pass
	@echo "$(GATE_TEST) seed $(GATE_SEED) on the netlist, log in $(GATE_DIR)/sim/$(GATE_TEST).log"
	@cd $(GATE_DIR)/sim && start=$$(date +%s) && \
	  { timeout $(GATE_TIMEOUT) ./simv $(SIM_RUN_FLAGS) +verilator+seed+$(GATE_SEED) +seed=$(GATE_SEED) \
	    $(PLUSARGS_$(GATE_TEST)) $(GATE_PLUSARGS) > $(GATE_TEST).log 2>&1; \
	    status=$$?; echo "wall time $$(( $$(date +%s) - start )) s, exit status $$status" >> $(GATE_TEST).log; }
	@grep -E '^(PASS|FAIL|error|stream|wall)' $(GATE_DIR)/sim/$(GATE_TEST).log | head -40
	@grep -q '^PASS tb_$(GATE_TEST)$$' $(GATE_DIR)/sim/$(GATE_TEST).log
	@! grep -qE '^FAIL|%Error|%Fatal' $(GATE_DIR)/sim/$(GATE_TEST).log
	@touch $(GATE_DIR)/sim/$(GATE_TEST).pass

gate-reset: $(GATE_DIR)/synth.ok
	@mkdir -p $(GATE_DIR)/reset
	@netlist=$(call gate_var,RESULTS_DIR)/1_2_yosys.v && \
	  $(call reset_check,kgl_top,$$netlist,$(GATE_DIR)/reset/kgl_top)

# Fresh synthesis into a run folder of its own
$(GATE_DIR)/synth.ok: $(RTL_SOURCES) $(SYN_CONFIG) $(SYN_SDC) syn/synth.tcl
	$(syn_need_flow)
	@mkdir -p $(@D)
	@rm -f $@
	@echo "synthesizing kgl_top at $(PNR_SUFFIX), log in $(GATE_DIR)/synth.log"
	@{ $(gate_flow) clean_synth && $(gate_flow) synth; } > $(GATE_DIR)/synth.log 2>&1
	@touch $@

# Verilator cannot read the UDPs of the platform's cell models, so we flatten
# the cells into plain gates from their Liberty functions and drop the wires
# that only join ports. The RAM macros stay as instances. The clock gates have
# no function and are not read, so a netlist that used one would stop here.
# The top is renamed, so that a wrapper with the RTL parameters can stand in.
$(GATE_NETLIST): $(GATE_DIR)/synth.ok
	@echo "flattening the netlist into gates, log in $(GATE_DIR)/flatten.log"
	@TMPDIR=/tmp $(YOSYS) -q -l $(GATE_DIR)/flatten.log -p "\
	  read_liberty -ignore_miss_func $(call gate_var,WC_NLDM_LIB_FILES); \
	  read_liberty -lib $(call gate_var,ADDITIONAL_LIBS); \
	  read_verilog $(call gate_var,RESULTS_DIR)/1_2_yosys.v; \
	  hierarchy -check -top kgl_top; flatten -noscopeinfo; opt_clean -purge; \
	  rename kgl_top kgl_top_netlist; write_verilog -noattr $@.tmp"
	@mv $@.tmp $@

$(GATE_DIR)/sim/simv: $(GATE_SOURCES) $(wildcard $(TEST_DIR_$(GATE_BUILD))/tests/*.svh) $(VLT)
	@mkdir -p $(@D)
	@echo "building the gate-level bench, log in $(@D)/build.log"
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $(VFLAGS_$(GATE_BUILD)) $(GATE_VFLAGS) $(GATE_DEFINES) --Mdir $(@D) -o simv \
	  --top-module $(call test_top,$(GATE_BUILD)) $(VLT) $(GATE_SOURCES) > $(@D)/build.log 2>&1

# Reset from an unknown state in Icarus, with the platform cell models and our
# RAM macro models. The bench is written from the netlist's port list. Every
# input is held at zero except those of RESET_HIGH_<module>, and every output
# is checked except the payloads of RESET_PAYLOAD_<module>, whose flops are
# not reset and which count only while their valid, done or read strobe is set.
RESET_HIGH_kgl_merge := coinc_merge_single_ready
RESET_PAYLOAD_kgl_merge := merge_coinc_single merge_egress_single
RESET_PAYLOAD_kgl_admit := admit_merge_head admit_ctrl_event[7:0]
RESET_PAYLOAD_kgl_blockbuild := build_admit_single build_ctrl_event[7:0] build_ctrl_table_data
RESET_PAYLOAD_kgl_lane := lane_build_hit lane_ctrl_walk_data lane_egress_snap_desc[51:0] lane_egress_snap_data
RESET_PAYLOAD_kgl_ctrl := ctrl_lane_walk_data ctrl_lane_walk_index ctrl_build_table_req
RESET_HIGH_kgl_egress := m_axis_tready
RESET_HIGH_kgl_coinc := egress_coinc_prompt_ready egress_coinc_delayed_ready
RESET_PAYLOAD_kgl_coinc := coinc_egress_prompt coinc_egress_delayed
RESET_HIGH_kgl_top := m_axis_tready m_casc_tready
RESET_PAYLOAD_kgl_top := m_casc_tdata

# $(1) module, $(2) netlist, $(3) path and stem of the bench, build and log
define reset_check
{ $(PYTHON) syn/reset_tb.py --netlist $(2) --top $(1) --high "$(RESET_HIGH_$(1))" \
    --payload "$(RESET_PAYLOAD_$(1))" --output $(3)_tb.sv && \
  $(IVERILOG) -g2012 -o $(3).vvp -s kgl_reset_tb $(3)_tb.sv syn/kgl_reset_check.sv $(2) \
    $(ASAP7_CELL_MODELS) $(MACRO_MODELS) && \
  $(VVP) -n $(3).vvp; } > $(3).log 2>&1; \
  grep -E '^(PASS|FAIL|  unknown)' $(3).log | head -40; \
  grep -q '^PASS' $(3).log && ! grep -q '^FAIL' $(3).log
endef

# Every unit of PNR_UNITS, on its routed netlist. PNR_RESET_STEM=1_2_yosys
# with PNR_DIR=$(SYN_BUILD) runs the check on the netlists of synth-unit.
PNR_RESET_DIR = $(PNR_DIR)/reset
PNR_RESET_STEM ?= 6_final
PNR_RESET_STAMPS = $(foreach unit,$(PNR_UNITS),$(PNR_RESET_DIR)/$(unit)_$(PNR_SUFFIX).ok)
PNR_RESET_ITEMS = $(foreach unit,$(PNR_UNITS),$(PNR_RESET_DIR)/$(unit)_$(PNR_SUFFIX).ok:$(unit)_$(PNR_SUFFIX))

pnr-reset:
	$(syn_need_flow)
	@mkdir -p $(PNR_RESET_DIR)
	@rm -f $(PNR_RESET_STAMPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j1 $(PNR_RESET_STAMPS) || true
	@$(call summarize,pnr-reset,$(PNR_RESET_ITEMS),pnr-reset: %d passed$(comma) %d failed)

$(PNR_RESET_DIR)/%_$(PNR_SUFFIX).ok: FORCE
	@rm -f $@
	@netlist=$(call pnr_var,$*,RESULTS_DIR)/$(PNR_RESET_STEM).v && \
	  if [ ! -f $$netlist ]; then \
	    echo "$*: no netlist $(PNR_RESET_STEM).v" | tee $(@D)/$*_$(PNR_SUFFIX).log; exit 1; \
	  fi && \
	  echo "reset check of $* on $(PNR_RESET_STEM).v, log in $(@D)/$*_$(PNR_SUFFIX).log" && \
	  $(call reset_check,$*,$$netlist,$(@D)/$*_$(PNR_SUFFIX))
	@touch $@
