# Top-level tests, included from the Makefile

TOP_TB_COMMON := dv/top/common
TOP_TB_C_BUILD := $(abspath $(BUILD)/top_c)
TOP_TB_LIBRARY := $(TOP_TB_C_BUILD)/libkgl_top_tb.a
TOP_TB_C_FLAGS := -O2 -std=c99 -Wall -Wextra -Werror -ffp-contract=off -fPIC \
  -Idv/model -Isw/include
TOP_TB_C_HEADERS := dv/model/kgl_model.h dv/model/kgl_wavegen.h sw/include/kgl_regs.h
TOP_TB_MODEL_UNITS := $(or $(MODEL_UNITS),lane build back packets dpi)
TOP_TB_C_SOURCES := \
  $(patsubst %,dv/model/kgl_model_%.c,$(TOP_TB_MODEL_UNITS)) \
  dv/model/kgl_wavegen.c \
  dv/model/kgl_wavegen_dpi.c \
  $(TOP_TB_COMMON)/kgl_top_seq.c

# The model, the generator and the register sequences are built as C and
# linked as one library, because Verilator would compile .c files as C++.
define top_tb_object
$(TOP_TB_C_BUILD)/$(basename $(notdir $(1))).o: $(1) $(TOP_TB_C_HEADERS)
	@mkdir -p $$(@D)
	$(CC) $(TOP_TB_C_FLAGS) -c -o $$@ $$<
endef
$(foreach source,$(TOP_TB_C_SOURCES),$(eval $(call top_tb_object,$(source))))

$(TOP_TB_LIBRARY): $(foreach source,$(TOP_TB_C_SOURCES),$(TOP_TB_C_BUILD)/$(basename $(notdir $(source))).o)
	@rm -f $@
	$(AR) rcs $@ $^

TOP_TB_SOURCES := $(TOP_TB_COMMON)/kgl_top_tb_pkg.sv $(TOP_TB_COMMON)/kgl_top_bench.sv \
  dv/checkers/kgl_top_model_chk.sv dv/checkers/kgl_top_model_bind.sv $(TOP_TB_LIBRARY)
TOP_TB_CHAIN := dv/top/kgl_top_chain/tb_kgl_top_chain.sv

TOP_TESTS_ALL := \
  dv/top/kgl_top_reset \
  dv/top/kgl_top_chain \
  dv/top/kgl_top_pairs \
  dv/top/kgl_top_time \
  dv/top/kgl_top_static \
  dv/top/kgl_top_target2 \
  dv/top/kgl_top_backlog \
  dv/top/kgl_top_holdoff32 \
  dv/top/kgl_top_sweep_small \
  dv/top/kgl_top_snapshot \
  dv/top/kgl_top_isolation \
  dv/top/kgl_top_reconfig \
  dv/top/kgl_top_counters

SRCS_kgl_top_reset := $(TOP_TB_SOURCES)
SRCS_kgl_top_chain := $(TOP_TB_SOURCES)
SRCS_kgl_top_pairs := $(TOP_TB_SOURCES)
SRCS_kgl_top_time := $(TOP_TB_SOURCES)
SRCS_kgl_top_static := $(TOP_TB_SOURCES)
SRCS_kgl_top_target2 := $(TOP_TB_SOURCES)
SRCS_kgl_top_backlog := $(TOP_TB_SOURCES)
SRCS_kgl_top_holdoff32 := $(TOP_TB_SOURCES)
SRCS_kgl_top_sweep_small := $(TOP_TB_SOURCES) $(TOP_TB_CHAIN)
SRCS_kgl_top_snapshot := $(TOP_TB_SOURCES) dv/top/kgl_top_isolation/kgl_top_stream_log.sv
SRCS_kgl_top_isolation := $(TOP_TB_SOURCES)
SRCS_kgl_top_reconfig := $(TOP_TB_SOURCES) dv/top/kgl_top_isolation/kgl_top_stream_log.sv
SRCS_kgl_top_counters := $(TOP_TB_SOURCES)

# Verilator keeps a simv whose own inputs did not change, even when the C
# library did, so a newer library removes the simv to force the link.
TOP_SIMS := $(foreach test,$(TOP_TESTS_ALL),$(BUILD)/sim/$(notdir $(test))/simv)
$(TOP_SIMS): %/simv: %/library.stamp
$(TOP_SIMS:simv=library.stamp): $(TOP_TB_LIBRARY)
	@mkdir -p $(@D)
	@rm -f $(@D)/simv
	@touch $@

SEEDS_kgl_top_reset := 1 2
SEEDS_kgl_top_chain := 1 2
SEEDS_kgl_top_pairs := 1 2
SEEDS_kgl_top_time := 1 2
SEEDS_kgl_top_static := 1 2
SEEDS_kgl_top_target2 := 1 2
SEEDS_kgl_top_backlog := 1 2
SEEDS_kgl_top_holdoff32 := 1 2
SEEDS_kgl_top_sweep_small := 1 2
SEEDS_kgl_top_snapshot := 1
SEEDS_kgl_top_isolation := 1
SEEDS_kgl_top_reconfig := 1
SEEDS_kgl_top_counters := 1 2

# The CI run of target 2 is short; make targets runs it at full length.
PLUSARGS_kgl_top_target2 := +singles=2000
PLUSARGS_kgl_top_snapshot := +snapshots=50
PLUSARGS_kgl_top_isolation := +instants=12000
TARGET2_SINGLES ?= 10000
TARGET2_SEEDS ?= 1 2

.PHONY: targets
targets: $(BUILD)/sim/kgl_top_target2/simv
	@cd $(BUILD)/sim/kgl_top_target2 && for seed in $(TARGET2_SEEDS); do \
	  ./simv $(SIM_RUN_FLAGS) +verilator+seed+$$seed +seed=$$seed +singles=$(TARGET2_SINGLES) \
	    > target2_seed$$seed.log 2>&1; \
	  grep -E '^(target|block|PASS|FAIL)' target2_seed$$seed.log; \
	  grep -q '^PASS tb_kgl_top_target2$$' target2_seed$$seed.log || exit 1; \
	done

# Targets 3 and 4 at full length. CI runs both tests short, with a floor of 50
# snapshots per block and 12,000 instants of flood.
TARGET3_SNAPSHOTS ?= 1000
TARGET4_INSTANTS ?= 200000

.PHONY: target3 target4
target3: $(BUILD)/sim/kgl_top_snapshot/simv
	@cd $(BUILD)/sim/kgl_top_snapshot && for set in 0 1; do \
	  ./simv $(SIM_RUN_FLAGS) +verilator+seed+1 +seed=1 +shares_only +weight_set=$$set \
	    +snapshots=$(TARGET3_SNAPSHOTS) > target3_set$$set.log 2>&1; \
	  grep -E '^(target|block|PASS|FAIL)' target3_set$$set.log; \
	  grep -q '^PASS tb_kgl_top_snapshot$$' target3_set$$set.log || exit 1; \
	done

target4: $(BUILD)/sim/kgl_top_isolation/simv
	@cd $(BUILD)/sim/kgl_top_isolation && \
	  ./simv $(SIM_RUN_FLAGS) +verilator+seed+1 +seed=1 +instants=$(TARGET4_INSTANTS) \
	    > target4.log 2>&1; \
	  grep -E '^(target|run|  admission|PASS|FAIL)' target4.log; \
	  grep -q '^PASS tb_kgl_top_isolation$$' target4.log
