# Lane testbenches and the target 1 measurement, included from the top Makefile

# Every lane test runs tb_kgl_lane with its own suite, from one build per
# sample width. The suite and the name on the PASS line come as plusargs.
LANE_TB_DIR := dv/lane/kgl_lane
LANE_WIDTHS := 12 14 16
LANE_BUILDS := $(addprefix lane_w,$(LANE_WIDTHS))

# $(1) test, $(2) sample width, $(3) suite
define lane_test
LANE_TESTS += $(1)
SIM_$(1) := lane_w$(2)
PLUSARGS_$(1) := +suite=$(3) +name=tb_$(1)
endef
$(eval $(call lane_test,kgl_lane,14,directed))
$(eval $(call lane_test,kgl_lane_random,14,random))
$(eval $(call lane_test,kgl_lane_w12,12,random))
$(eval $(call lane_test,kgl_lane_w16,16,random))
$(eval $(call lane_test,kgl_lane_commit_error,14,commit_error))
$(eval $(call lane_test,kgl_lane_drain_lock,14,drain_lock_loss))
$(eval $(call lane_test,kgl_lane_early_relock,14,early_relock))
$(eval $(call lane_test,kgl_lane_sync_commit,14,sync_commit))
$(eval $(call lane_test,kgl_lane_edges,14,edges))
$(eval $(call lane_test,kgl_lane_relock_start,14,relock_at_start))
$(eval $(call lane_test,kgl_lane_relock_run,14,relock_run))
$(eval $(call lane_test,kgl_lane_relock_apply,14,relock_apply))
$(eval $(call lane_test,kgl_lane_relock_clear,14,relock_clear))
$(eval $(call lane_test,kgl_lane_second_commit,14,second_commit))
$(eval $(call lane_test,kgl_lane_sync_drain,14,sync_drain))
$(eval $(call lane_test,kgl_lane_clear_tag_error,14,clear_tag_error))
$(eval $(call lane_test,kgl_lane_relock_lost,14,relock_lost))
$(eval $(call lane_test,kgl_lane_clear_sample,14,clear_sample))
$(eval $(call lane_test,kgl_lane_overrange,14,overrange))
$(eval $(call lane_test,kgl_lane_abandoned_display,14,abandoned_display))
$(eval $(call lane_test,kgl_lane_clear_stuck,14,clear_stuck))
$(eval $(call lane_test,kgl_lane_stuck_abandoned,14,stuck_abandoned))

LANE_RTL := $(addprefix rtl/lane/,kgl_lane_pkg.sv kgl_ingress.sv kgl_mwd.sv kgl_arrival.sv kgl_shaper.sv \
  kgl_cft.sv kgl_hitdet.sv kgl_hit_record.sv kgl_snapshot.sv kgl_lane.sv)
LANE_CHECKERS := $(addprefix dv/checkers/,kgl_lane_chk.sv kgl_hitdet_chk.sv kgl_mwd_chk.sv \
  kgl_lane_bind.sv)

# Files that the shared lists already name are left out here, so they can take
# the lane over without a duplicate module.
LANE_SOURCES = $(filter-out $(file < $(RTL_F)) $(file < $(DV_F)),$(LANE_RTL) $(LANE_CHECKERS))

# Verilator compiles the .c files itself. The model is strict C99, so it comes
# in as the library that model.mk builds, named by its absolute path because
# Verilator links from its own build folder.
LANE_C_SOURCES = $(WAVEGEN_DPI_SOURCES) $(LANE_TB_DIR)/kgl_lane_pulses.c
LANE_LINK = $(LANE_SOURCES) $(LANE_C_SOURCES)
LANE_VFLAGS = -CFLAGS $(WAVEGEN_DPI_CFLAGS) -CFLAGS -I$(abspath $(WAVEGEN_SOURCE_DIR)) \
  $(abspath $(MODEL_LIBRARY))

# Verilator relinks only when one of its own inputs changed, so a newer model
# library removes the old binary before the build runs
LANE_SIMS = $(foreach build,$(LANE_BUILDS),$(BUILD)/sim/$(build)/simv)

.SECONDEXPANSION:
$(LANE_SIMS): %/simv: %/model.stamp
$(LANE_SIMS:simv=model.stamp): $$(MODEL_LIBRARY)
	@mkdir -p $(@D)
	@rm -f $(@D)/simv
	@touch $@

$(foreach width,$(LANE_WIDTHS),\
  $(eval TEST_DIR_lane_w$(width) := $(LANE_TB_DIR))\
  $(eval TB_lane_w$(width) := tb_kgl_lane)\
  $(eval SRCS_lane_w$(width) = $$(LANE_LINK))\
  $(eval VFLAGS_lane_w$(width) = $$(LANE_VFLAGS) -GSAMPLE_WIDTH=$(width)))
SEEDS_kgl_lane_random = 1 2 3 4 5 6 7 8
$(foreach test,$(LANE_TESTS),$(eval SEEDS_$(test) ?= 1))

# Target 1: the isolated-pulse sweep through the lane, measured against the
# double-precision chain. The run itself checks every hit against the C model.
PYTHON ?= python3
TARGET1_DIR = $(BUILD)/target1
TARGET1_RECORD = $(TARGET1_DIR)/iso_sweep
TARGET1_ROUNDS ?= 6
TARGET1_SEED := 1

.PHONY: target1
target1: $(BUILD)/sim/$(SIM_kgl_lane)/simv
	@mkdir -p $(TARGET1_DIR)
	@rm -f $(TARGET1_RECORD).*
	@$< $(SIM_RUN_FLAGS) +verilator+seed+$(TARGET1_SEED) +suite=sweep \
	  +rounds=$(TARGET1_ROUNDS) +record=$(TARGET1_RECORD) > $(TARGET1_DIR)/sim.log 2>&1; \
	grep -E '^(case|MISMATCH)' $(TARGET1_DIR)/sim.log; echo; \
	$(PYTHON) dv/pymodel/kgl_accuracy.py $(TARGET1_RECORD).codes $(TARGET1_RECORD).hits \
	  --config $(TARGET1_RECORD).config $$(cat $(TARGET1_RECORD).args 2>/dev/null); \
	accuracy=$$?; \
	exact=$$(grep '^hits not bit-exact to the C model' $(TARGET1_DIR)/sim.log); \
	if [ -n "$$exact" ]; then echo "$$exact"; \
	else printf "%-36s %14s %14s  FAIL\n" "hits not bit-exact to the C model" none 0; fi; \
	if [ $$accuracy -eq 0 ] && echo "$$exact" | grep -q ' pass$$'; then echo "PASS target1"; \
	else echo "FAIL target1 (see $(TARGET1_DIR))"; exit 1; fi
