# Top-level tests, included from the Makefile

TOP_TB_COMMON := dv/top/common
TOP_TB_C_BUILD := $(abspath $(BUILD)/top_c)
TOP_TB_LIBRARY := $(TOP_TB_C_BUILD)/libkgl_top_tb.a
TOP_TB_C_FLAGS := -O2 -std=c99 -Wall -Wextra -Werror -ffp-contract=off -fPIC \
  -Idv/model -Isw/include
TOP_TB_C_HEADERS := dv/model/kgl_model.h dv/model/kgl_wavegen.h sw/include/kgl_regs.h
TOP_TB_MODEL_UNITS := $(or $(MODEL_UNITS),lane build back packets ring dpi)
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
  $(TOP_TB_COMMON)/kgl_top_stream_log.sv \
  dv/checkers/kgl_top_model_chk.sv dv/checkers/kgl_top_model_bind.sv $(TOP_TB_LIBRARY)

# Every test is a task in dv/top/tests/, included by dv/top/tb_kgl_top.sv,
# which runs the one that +test names. Each configuration of NUM_BLOCKS,
# SAMPLE_WIDTH and MERGE_DEPTH is one build, named top_<blocks>_<width>_<depth>.
# A test may run the task of another one, named by $(5), with other plusargs.
# $(1) test, $(2) the three parameters, $(3) seeds, $(4) plusargs, $(5) task
define top_test
TOP_TESTS_ALL += $(1)
SIM_$(1) := top_$(subst $(space),_,$(strip $(2)))
SEEDS_$(1) := $(3)
PLUSARGS_$(1) := +test=$(or $(5),$(1)) $(4)
TOP_CONFIGS_BUILT += $(subst $(space),_,$(strip $(2)))
endef
empty :=
space := $(empty) $(empty)
TOP_TESTS_ALL :=
TOP_CONFIGS_BUILT :=

# Test, NUM_BLOCKS SAMPLE_WIDTH MERGE_DEPTH, seeds and plusargs
$(eval $(call top_test,kgl_top_reset,16 14 128,1 2))
$(eval $(call top_test,kgl_top_chain,16 14 128,1 2))
$(eval $(call top_test,kgl_top_pairs,16 14 128,1 2))
$(eval $(call top_test,kgl_top_time,16 14 128,1 2))
$(eval $(call top_test,kgl_top_static,16 14 128,1 2))
$(eval $(call top_test,kgl_top_target2,16 14 128,1 2,+singles=2000))
$(eval $(call top_test,kgl_top_backlog,16 14 128,1 2))
$(eval $(call top_test,kgl_top_holdoff32,32 16 512,1 2))
$(eval $(call top_test,kgl_top_sweep_small,4 12 64,1 2))
$(eval $(call top_test,kgl_top_sweep_mid,16 13 256,1 2))
$(eval $(call top_test,kgl_top_snapshot,16 14 128,1,+snapshots=50))
$(eval $(call top_test,kgl_top_isolation,16 14 128,1,+instants=12000))
$(eval $(call top_test,kgl_top_reconfig,32 12 64,1 2))
$(eval $(call top_test,kgl_top_counters,16 14 128,1 2))
$(eval $(call top_test,kgl_top_coinc_loss,16 14 128,1 2))
$(eval $(call top_test,kgl_top_long_stall,16 14 128,1 2))
$(eval $(call top_test,kgl_top_overload,16 14 128,1 2))
$(eval $(call top_test,kgl_top_overload_unsynced,16 14 128,1 2,+unsynced,kgl_top_overload))
$(eval $(call top_test,kgl_top_late,32 16 512,1 2))
$(eval $(call top_test,kgl_top_reset_stall,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock_drain,16 14 128,1 2))
$(eval $(call top_test,kgl_top_window_overflow,16 14 128,1 2))
$(eval $(call top_test,kgl_top_commit_phase,16 14 128,1 2))
$(eval $(call top_test,kgl_top_commit_frame,16 14 128,1 2))
$(eval $(call top_test,kgl_top_delay_backpressure,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock_apply_cycle,16 14 128,1 2))
$(eval $(call top_test,kgl_top_channels,16 14 128,1 2))
$(eval $(call top_test,kgl_top_reject,16 14 128,1 2))
$(eval $(call top_test,kgl_top_frame_counts,16 14 128,1 2))
$(eval $(call top_test,kgl_top_list_shares,16 14 128,1 2))
$(eval $(call top_test,kgl_top_snapshot_weights,16 14 128,1 2,+snapshot_weights,kgl_top_list_shares))
$(eval $(call top_test,kgl_top_accuracy,16 14 128,1 2,+accuracy_script=$(abspath dv/pymodel/kgl_accuracy.py)))
$(eval $(call top_test,kgl_top_random,16 14 128,1 2))
$(eval $(call top_test,kgl_top_drain_relock_early,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock_bucket,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock_twice,16 14 128,1 2))
$(eval $(call top_test,kgl_top_relock_twice32,32 16 512,1 2,,kgl_top_relock_twice))
$(eval $(call top_test,kgl_top_coinc_trickle,16 14 128,1 2 3 4))
$(eval $(call top_test,kgl_top_coinc_trickle32,32 16 512,3 4,,kgl_top_coinc_trickle))
$(eval $(call top_test,kgl_top_coinc_trickle_wide,16 14 128,1 2 3 4,+window=32,kgl_top_coinc_trickle))
$(eval $(call top_test,kgl_top_coinc_quiet_stall,16 14 128,1 2))
$(eval $(call top_test,kgl_top_coinc_quiet_stall4,4 12 64,1 2,,kgl_top_coinc_quiet_stall))

# One build per configuration
TOP_BUILDS := $(addprefix top_,$(sort $(TOP_CONFIGS_BUILT)))
top_parameter = $(word $(2),$(subst _, ,$(patsubst top_%,%,$(1))))
$(foreach build,$(TOP_BUILDS),\
  $(eval TEST_DIR_$(build) := dv/top)\
  $(eval TB_$(build) := tb_kgl_top)\
  $(eval SRCS_$(build) := $(TOP_TB_SOURCES))\
  $(eval VFLAGS_$(build) := -Idv/top/tests -GNUM_BLOCKS=$(call top_parameter,$(build),1) \
    -GSAMPLE_WIDTH=$(call top_parameter,$(build),2) -GMERGE_DEPTH=$(call top_parameter,$(build),3)))

# Verilator keeps a simv whose own inputs did not change, even when the C
# library did, so a newer library removes the simv to force the link.
TOP_SIMS := $(foreach build,$(TOP_BUILDS),$(BUILD)/sim/$(build)/simv)
$(TOP_SIMS): %/simv: %/library.stamp
$(TOP_SIMS:simv=library.stamp): $(TOP_TB_LIBRARY)
	@mkdir -p $(@D)
	@rm -f $(@D)/simv
	@touch $@

# Full-length targets, each run from its test's folder with the test's build.
# CI runs them short: 2,000 singles for target 2, a floor of 50 snapshots per
# block for target 3 and 12,000 instants of flood for target 4.
TARGET2_SINGLES ?= 10000
TARGET2_SEEDS ?= 1 2
TARGET3_SNAPSHOTS ?= 1000
TARGET4_INSTANTS ?= 200000
top_simv = $(BUILD)/sim/$(SIM_$(1))/simv

# One run in the test's folder that prints its figures and must pass: $(1)
# test, $(2) log, $(3) plusargs, $(4) first words of the lines to print
top_target = mkdir -p $(BUILD)/sim/$(1) && \
  ( cd $(BUILD)/sim/$(1) && $(abspath $(call top_simv,$(1))) $(SIM_RUN_FLAGS) +test=$(1) $(3) \
    > $(2) 2>&1 ); \
  grep -E '^($(4)|PASS|FAIL)' $(BUILD)/sim/$(1)/$(2); \
  grep -q '^PASS tb_$(1)$$' $(BUILD)/sim/$(1)/$(2)

.PHONY: targets target3 target4
targets: $(call top_simv,kgl_top_target2)
	@for seed in $(TARGET2_SEEDS); do \
	  $(call top_target,kgl_top_target2,target2_seed$$seed.log,+verilator+seed+$$seed +seed=$$seed \
	    +singles=$(TARGET2_SINGLES),target|block) || exit 1; \
	done

target3: $(call top_simv,kgl_top_snapshot)
	@for set in 0 1; do \
	  $(call top_target,kgl_top_snapshot,target3_set$$set.log,+verilator+seed+1 +seed=1 +shares_only \
	    +weight_set=$$set +snapshots=$(TARGET3_SNAPSHOTS),target|block) || exit 1; \
	done

target4: $(call top_simv,kgl_top_isolation)
	@$(call top_target,kgl_top_isolation,target4.log,+verilator+seed+1 +seed=1 \
	  +instants=$(TARGET4_INSTANTS),target|run|  admission)
