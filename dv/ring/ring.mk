# Two-chip tests of the cascade port, included from the Makefile after dv/top/top.mk

RING_TB_SOURCES := $(TOP_TB_COMMON)/kgl_top_tb_pkg.sv $(TOP_TB_COMMON)/kgl_top_bench.sv \
  $(TOP_TB_LIBRARY)

# Every test is a task in dv/ring/tests/, included by dv/ring/tb_kgl_ring.sv,
# which runs the one that +test names. Each configuration of NUM_BLOCKS,
# SAMPLE_WIDTH and MERGE_DEPTH is one build, named ring_<blocks>_<width>_<depth>.
# $(1) test, $(2) the three parameters, $(3) seeds, $(4) plusargs
define ring_test
TOP_TESTS_ALL += $(1)
SIM_$(1) := ring_$(subst $(space),_,$(strip $(2)))
SEEDS_$(1) := $(3)
PLUSARGS_$(1) := +test=$(1) $(4)
RING_CONFIGS_BUILT += $(subst $(space),_,$(strip $(2)))
endef
RING_CONFIGS_BUILT :=

# Test, NUM_BLOCKS SAMPLE_WIDTH MERGE_DEPTH, seeds and plusargs
$(eval $(call ring_test,kgl_top_cascade_union,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_alternate,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_disabled,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_small,4 12 64,1 2))
$(eval $(call ring_test,kgl_top_cascade_large,32 16 512,1 2))
$(eval $(call ring_test,kgl_top_cascade_stall,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_errors,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_late_multiple,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_slack_edge,16 14 128,1 2))
$(eval $(call ring_test,kgl_top_cascade_split,16 14 128,1 2))

# One build per configuration. The block builder checker is left out,
# because it follows a single model.
RING_BUILDS := $(addprefix ring_,$(sort $(RING_CONFIGS_BUILT)))
ring_parameter = $(word $(2),$(subst _, ,$(patsubst ring_%,%,$(1))))
$(foreach build,$(RING_BUILDS),\
  $(eval TEST_DIR_$(build) := dv/ring)\
  $(eval TB_$(build) := tb_kgl_ring)\
  $(eval SRCS_$(build) := $(RING_TB_SOURCES))\
  $(eval VFLAGS_$(build) := -Idv/ring/tests -GNUM_BLOCKS=$(call ring_parameter,$(build),1) \
    -GSAMPLE_WIDTH=$(call ring_parameter,$(build),2) -GMERGE_DEPTH=$(call ring_parameter,$(build),3)))

# As for the single-chip builds, a newer C library forces the link
RING_SIMS := $(foreach build,$(RING_BUILDS),$(BUILD)/sim/$(build)/simv)
$(RING_SIMS): %/simv: %/library.stamp
$(RING_SIMS:simv=library.stamp): $(TOP_TB_LIBRARY)
	@mkdir -p $(@D)
	@rm -f $(@D)/simv
	@touch $@
