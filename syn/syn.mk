# Synthesis, timing and layout with the OpenROAD flow on ASAP7

BUILD ?= build
SYN_BUILD := $(abspath $(BUILD))/syn
SYN_CONFIG := $(CURDIR)/syn/config.mk
SYN_SDC := $(CURDIR)/syn/constraint.sdc
SYN_TOP_BLOCKS := 16
SYN_UNIT_BLOCKS ?= 4
SYN_SAMPLE_WIDTH ?= 14
SYN_MERGE_DEPTH ?= 128
PNR_UNITS ?= kgl_lane kgl_blockbuild kgl_admit kgl_merge kgl_coinc kgl_egress kgl_ctrl
NUM_CORES ?= $(shell nproc)
STA ?= sta

syn_need_flow = $(if $(FLOW_HOME),,$(error FLOW_HOME is not set))

# $(1) unit, $(2) block count, $(3) work folder. Layouts have a folder of
# their own, so that a synthesis run never cleans up under a running layout.
syn_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_CONFIG) \
  WORK_HOME=$(3) KGL_UNIT=$(1) KGL_NUM_BLOCKS=$(2) KGL_SAMPLE_WIDTH=$(SYN_SAMPLE_WIDTH) \
  KGL_MERGE_DEPTH=$(SYN_MERGE_DEPTH) NUM_CORES=$(NUM_CORES) TMPDIR=/tmp
syn_log = $(SYN_BUILD)/$(1)_b$(2)_w$(SYN_SAMPLE_WIDTH)_d$(SYN_MERGE_DEPTH).log

# $(1) unit, $(2) block count, $(3) work folder, $(4) flow variable; shell
# text that prints its value
syn_var = $$($(call syn_flow,$(1),$(2),$(3)) -s print-$(4) | sed -n 's/^$(4): //p')

# $(1) unit, $(2) block count, $(3) work folder, $(4) corner, $(5) netlist
# stem, $(6) read its SPEF if set
define syn_sta
results=$(call syn_var,$(1),$(2),$(3),RESULTS_DIR) && \
reports=$(call syn_var,$(1),$(2),$(3),REPORTS_DIR) && \
KGL_TOP=$(1) KGL_NETLIST=$$results/$(5).v KGL_SDC=$(SYN_SDC) KGL_CORNER=$(4) \
  KGL_LIBS="$(call syn_var,$(1),$(2),$(3),$(4)_LIB_FILES)" \
  KGL_REPORT=$$reports/sta_$(5)_$(4).rpt $(if $(6),KGL_SPEF=$$results/$(5).spef) \
  $(STA) -no_splash -exit syn/sta.tcl
endef

# $(1) unit, $(2) block count; fresh synthesis, then timing at the slow corner
define syn_unit
@mkdir -p $(SYN_BUILD)
@echo "synthesizing $(1) with $(2) blocks, $(SYN_SAMPLE_WIDTH)-bit samples and merge depth $(SYN_MERGE_DEPTH), log in $(call syn_log,$(1),$(2))"
@{ $(call syn_flow,$(1),$(2),$(SYN_BUILD)) clean_synth && \
  $(call syn_flow,$(1),$(2),$(SYN_BUILD)) synth; } > $(call syn_log,$(1),$(2)) 2>&1
@set -o pipefail; $(call syn_sta,$(1),$(2),$(SYN_BUILD),WC,1_2_yosys) | \
  tee -a $(call syn_log,$(1),$(2))
endef

.PHONY: synth synth-unit pnr

synth:
	$(syn_need_flow)
	$(call syn_unit,kgl_top,$(SYN_TOP_BLOCKS))

synth-unit:
	$(syn_need_flow)
	$(if $(KGL_UNIT),,$(error synth-unit needs KGL_UNIT, for example KGL_UNIT=kgl_admit))
	$(call syn_unit,$(KGL_UNIT),$(SYN_UNIT_BLOCKS))

# Layout runs one unit at a time, because each takes hours and many GB
PNR_STAMPS := $(foreach unit,$(PNR_UNITS),$(SYN_BUILD)/pnr/$(unit).ok)
PNR_ITEMS := $(foreach unit,$(PNR_UNITS),$(SYN_BUILD)/pnr/$(unit).ok:$(unit))

pnr:
	$(syn_need_flow)
	@mkdir -p $(SYN_BUILD)/pnr
	@rm -f $(PNR_STAMPS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j1 $(PNR_STAMPS) || true
	@$(call summarize,pnr,$(PNR_ITEMS),pnr: %d passed$(comma) %d failed)

# Full flow, then no router DRC violation and no negative slack at either corner
$(SYN_BUILD)/pnr/%.ok: FORCE
	@rm -f $@
	@echo "layout of $* with $(SYN_UNIT_BLOCKS) blocks, log in $(@D)/$*.log"
	@{ $(call syn_flow,$*,$(SYN_UNIT_BLOCKS),$(@D)) clean_all && \
	  $(call syn_flow,$*,$(SYN_UNIT_BLOCKS),$(@D)) finish && \
	  drc=$(call syn_var,$*,$(SYN_UNIT_BLOCKS),$(@D),REPORTS_DIR)/5_route_drc.rpt && \
	  test -f $$drc && ! grep -q 'violation type' $$drc && \
	  $(call syn_sta,$*,$(SYN_UNIT_BLOCKS),$(@D),WC,6_final,spef) && \
	  $(call syn_sta,$*,$(SYN_UNIT_BLOCKS),$(@D),BC,6_final,spef); } > $(@D)/$*.log 2>&1
	@touch $@
