# Lane testbenches and the target 1 measurement, included from the top Makefile

# The other lane tests are small tops that run the kgl_lane bench with their
# own suite or sample width
LANE_TB_DIR := dv/lane/kgl_lane
LANE_SUITES := kgl_lane_random kgl_lane_w12 kgl_lane_w16 kgl_lane_commit_error \
  kgl_lane_drain_lock kgl_lane_sync_commit kgl_lane_edges kgl_lane_relock_start
LANE_TESTS += $(LANE_TB_DIR) $(addprefix dv/lane/,$(LANE_SUITES))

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
LANE_SIMS = $(foreach test,$(notdir $(LANE_TESTS)),$(BUILD)/sim/$(test)/simv)

.SECONDEXPANSION:
$(LANE_SIMS): %/simv: %/model.stamp
$(LANE_SIMS:simv=model.stamp): $$(MODEL_LIBRARY)
	@mkdir -p $(@D)
	@rm -f $(@D)/simv
	@touch $@

SRCS_kgl_lane = $(LANE_LINK)
VFLAGS_kgl_lane = $(LANE_VFLAGS)
PLUSARGS_kgl_lane = +suite=directed
SEEDS_kgl_lane_random = 1 2 3 4 5 6 7 8
$(foreach test,$(LANE_SUITES),$(eval SRCS_$(test) = $$(wildcard $$(LANE_TB_DIR)/*.sv) $$(LANE_LINK)))
$(foreach test,$(LANE_SUITES),$(eval VFLAGS_$(test) = $$(LANE_VFLAGS)))
$(foreach test,kgl_lane $(LANE_SUITES),$(eval SEEDS_$(test) ?= 1))

# Target 1: the isolated-pulse sweep through the lane, measured against the
# double-precision chain. The run itself checks every hit against the C model.
PYTHON ?= python3
TARGET1_DIR = $(BUILD)/target1
TARGET1_RECORD = $(TARGET1_DIR)/iso_sweep
TARGET1_ROUNDS ?= 6
TARGET1_SEED := 1

.PHONY: target1
target1: $(BUILD)/sim/kgl_lane/simv
	@mkdir -p $(TARGET1_DIR)
	@rm -f $(TARGET1_RECORD).*
	@$(BUILD)/sim/kgl_lane/simv $(SIM_RUN_FLAGS) +verilator+seed+$(TARGET1_SEED) +suite=sweep \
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
