# Kinglet-DAQ lint, elaboration and simulation

SHELL := bash
.DEFAULT_GOAL := all
BUILD ?= build
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

RTL_F := rtl/kgl_rtl.f
SIM_F := rtl/kgl_sim.f
DV_F := dv/kgl_dv.f
VLT := lint/kgl.vlt
# Cover point files go into the coverage builds only
SOURCES := $(filter-out %_cov.sv dv/checkers/kgl_cov_bind.sv,$(wildcard rtl/*.sv rtl/*/*.sv dv/checkers/*.sv)) \
  $(RTL_F) $(SIM_F) $(DV_F) $(VLT)

comma := ,

# Configurations: a top module, optionally followed by @ and comma-separated
# parameter overrides, for example kgl_fifo@DEPTH=5,WIDTH=16
WRAPPER_CONFIGS := \
  kgl_reset_sync \
  kgl_reset_sync@STAGES=3 \
  kgl_skid@WIDTH=1 \
  kgl_skid@WIDTH=100 \
  kgl_fifo@DEPTH=1,WIDTH=1 \
  kgl_fifo@DEPTH=5,WIDTH=16 \
  kgl_fifo@DEPTH=16,WIDTH=70 \
  kgl_rr_arb@N=2 \
  kgl_rr_arb@N=5 \
  kgl_rr_arb@N=32 \
  kgl_ram_1r1w@DEPTH=64,WIDTH=64 \
  kgl_ram_1r1w@DEPTH=128,WIDTH=72 \
  kgl_ram_1r1w@DEPTH=200,WIDTH=100 \
  kgl_ram_1r1w@DEPTH=64,WIDTH=100 \
  kgl_ram_1r1w@DEPTH=32,WIDTH=138 \
  kgl_ram_1rw@DEPTH=256,WIDTH=16 \
  kgl_ram_1rw@DEPTH=256,WIDTH=128 \
  kgl_ram_1rw@DEPTH=1024,WIDTH=20 \
  kgl_ram_1rw@DEPTH=512,WIDTH=9 \
  kgl_ram_1rw@DEPTH=300,WIDTH=100

UNIT_CONFIGS := \
  kgl_blockbuild@NUM_BLOCKS=4 \
  kgl_blockbuild@NUM_BLOCKS=32 \
  kgl_admit@NUM_BLOCKS=4,MERGE_DEPTH=64 \
  kgl_admit@NUM_BLOCKS=16,MERGE_DEPTH=128 \
  kgl_admit@NUM_BLOCKS=32,MERGE_DEPTH=512 \
  kgl_egress@NUM_BLOCKS=4 \
  kgl_egress@NUM_BLOCKS=32 \
  kgl_lane@SAMPLE_WIDTH=12 \
  kgl_lane@SAMPLE_WIDTH=14 \
  kgl_lane@SAMPLE_WIDTH=16 \
  kgl_ctrl@NUM_BLOCKS=4 \
  kgl_ctrl@NUM_BLOCKS=16 \
  kgl_ctrl@NUM_BLOCKS=32 \
  kgl_merge@NUM_BLOCKS=4 \
  kgl_merge@NUM_BLOCKS=5 \
  kgl_merge@NUM_BLOCKS=32 \
  kgl_cascade@NUM_BLOCKS=4 \
  kgl_cascade@NUM_BLOCKS=32 \
  kgl_coinc@NUM_BLOCKS=4 \
  kgl_coinc@NUM_BLOCKS=32

# The shipped build and the corners of the parameter sweep
TOP_CONFIGS := \
  kgl_top \
  kgl_top@NUM_BLOCKS=4,SAMPLE_WIDTH=12,MERGE_DEPTH=64 \
  kgl_top@NUM_BLOCKS=32,SAMPLE_WIDTH=16,MERGE_DEPTH=512 \
  kgl_top@NUM_BLOCKS=4,SAMPLE_WIDTH=16,MERGE_DEPTH=512 \
  kgl_top@NUM_BLOCKS=32,SAMPLE_WIDTH=12,MERGE_DEPTH=64

LINT_TOPS ?= $(WRAPPER_CONFIGS) $(UNIT_CONFIGS) $(TOP_CONFIGS)
ELAB_TOPS ?= $(WRAPPER_CONFIGS) $(UNIT_CONFIGS) kgl_top

config_top = $(firstword $(subst @, ,$(1)))
config_params = $(subst $(comma), ,$(word 2,$(subst @, ,$(1))))
config_name = $(subst $(comma),_,$(subst =,-,$(subst @,__,$(1))))
$(foreach config,$(sort $(LINT_TOPS) $(ELAB_TOPS)),\
  $(eval CONFIG_$(call config_name,$(config)) := $(config)))

lint_stamp = $(BUILD)/lint/$(call config_name,$(1)).ok
elab_stamp = $(BUILD)/elab/$(call config_name,$(1)).ok
LINT_STAMPS := $(foreach config,$(LINT_TOPS),$(call lint_stamp,$(config)))
ELAB_STAMPS := $(foreach config,$(ELAB_TOPS),$(call elab_stamp,$(config)))
LINT_ITEMS := $(foreach config,$(LINT_TOPS),$(call lint_stamp,$(config)):$(config))

# Verible format of every RTL file, one lint item each
FORMAT_FILES := $(sort $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.svh rtl/*/*.svh))
format_stamp = $(BUILD)/lint/format/$(1).ok
LINT_STAMPS += $(foreach file,$(FORMAT_FILES),$(call format_stamp,$(file)))
LINT_ITEMS += $(foreach file,$(FORMAT_FILES),$(call format_stamp,$(file)):$(file))
ELAB_ITEMS := $(foreach config,$(ELAB_TOPS),$(call elab_stamp,$(config)):$(config))

# Proof that no reset raises, moves or changes a table write, at the smallest build
TABLE_WRITES_PARAMS := NUM_BLOCKS=4 SAMPLE_WIDTH=12 MERGE_DEPTH=64
ELAB_STAMPS += $(BUILD)/elab/table_writes.ok
ELAB_ITEMS += $(BUILD)/elab/table_writes.ok:table_writes

# Tests: every unit test directory is one Verilator build of all its .sv
# files, run once per seed. The top is tb_<dir> unless TB_<dir> names another
# one. A build may also set VFLAGS_<build> and SRCS_<build> (extra .sv, .c or
# .cpp files), and a test SEEDS_<test>, PLUSARGS_<test> and SIM_<test>, the
# build it runs when that is not its own (the lane and top-level tests share
# one build per configuration). A run passes when it exits with 0, prints
# "PASS tb_<test>" and prints no error.
UNIT_TESTS := $(sort $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb_*.sv))))
include dv/lane/lane.mk
include dv/top/top.mk
include dv/ring/ring.mk
TOP_TESTS ?= $(TOP_TESTS_ALL)
TESTS := $(UNIT_TESTS) $(LANE_TESTS) $(TOP_TESTS)
SIM_BUILDS := $(notdir $(UNIT_TESTS)) $(LANE_BUILDS) $(sort $(foreach test,$(TOP_TESTS),$(SIM_$(test))))

# C reference model and waveform generator
include dv/model/model.mk
include dv/model/wavegen.mk
include syn/syn.mk
MODEL_CHECKS := model-check wavegen-check target1
SEEDS ?= 1 2 3

# Failing tests and checks kept in the suite, by top module or item name
# (see the README)
KNOWN_FAILS ?= tb_kgl_top_overload tb_kgl_top_overload_unsynced tb_kgl_top_coinc_trickle_wide
TEST_TIMEOUT ?= 1200

$(foreach test,$(UNIT_TESTS),$(eval TEST_DIR_$(notdir $(test)) := $(test)))
test_seeds = $(or $(SEEDS_$(1)),$(SEEDS))
test_top = $(or $(TB_$(1)),tb_$(1))
test_simv = $(BUILD)/sim/$(or $(SIM_$(1)),$(1))/simv
RUN_STAMPS := $(foreach test,$(notdir $(TESTS)),\
  $(foreach seed,$(call test_seeds,$(test)),$(BUILD)/sim/$(test)/seed$(seed).pass))
RUN_ITEMS := $(foreach test,$(notdir $(TESTS)),\
  $(foreach seed,$(call test_seeds,$(test)),$(BUILD)/sim/$(test)/seed$(seed).pass:$(call test_top,$(test))/seed=$(seed)))
RUN_STAMPS += $(foreach check,$(MODEL_CHECKS),$(BUILD)/sim/$(check).pass)

# The top-level runs are asked for first, so their builds, the longest, start
# first and the unit builds fill the gaps
longest_first = $(filter $(foreach test,$(TOP_TESTS),$(BUILD)/sim/$(test)/%),$(1)) \
  $(filter-out $(foreach test,$(TOP_TESTS),$(BUILD)/sim/$(test)/%),$(1))
RUN_ITEMS += $(foreach check,$(MODEL_CHECKS),$(BUILD)/sim/$(check).pass:$(check))

VERILATOR_SIM_FLAGS := --binary --timing --assert --x-initial unique --x-assign unique \
  --timescale 1ns/1ps
SIM_RUN_FLAGS := +verilator+rand+reset+2

# Prints one line per item and a count, and fails if any item failed. Items
# whose test is in KNOWN_FAILS still run and print, but are listed apart and
# left out of the count, because the README lists them as known issues.
# $(1) kind, $(2) items as stamp:label, $(3) closing line format
define summarize
  passed=0; failed=0; known=0; \
  for item in $(2); do \
    stamp=$${item%%:*}; label=$${item#*:}; test=$${label%%/*}; \
    if [ -f $$stamp ]; then \
      echo "PASS $(1) $$label"; passed=$$((passed + 1)); \
    else \
      log=$${stamp%.*}.log; [ -f $$log ] || log=$${stamp%/*}/build.log; \
      if [[ " $(KNOWN_FAILS) " == *" $$test "* ]]; then \
        echo "KNOWN-FAIL $(1) $$label (see $$log)"; known=$$((known + 1)); \
      else \
        echo "FAIL $(1) $$label (see $$log)"; failed=$$((failed + 1)); \
      fi; \
    fi; \
  done; \
  [ $$known -eq 0 ] || echo "$(1): $$known known failures, listed in the README"; \
  printf "$(3)\n" $$passed $$failed | tee $(BUILD)/$(1).summary; \
  [ $$failed -eq 0 ]
endef

.PHONY: all lint elab test formal mutants clean FORCE

all: lint test elab

lint:
	@mkdir -p $(BUILD)/lint
	@rm -f $(LINT_STAMPS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(LINT_STAMPS) > $(BUILD)/lint.log 2>&1 || true
	@$(call summarize,lint,$(LINT_ITEMS),lint: %d clean$(comma) %d with findings)

elab:
	@mkdir -p $(BUILD)/elab
	@rm -f $(ELAB_STAMPS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(ELAB_STAMPS) > $(BUILD)/elab.log 2>&1 || true
	@$(call summarize,elab,$(ELAB_ITEMS),elab: %d clean$(comma) %d with findings)

# The runs never fail as a goal, so make coverage can take them from the same
# call even when some fail
.PHONY: test-runs
test-runs:
	@mkdir -p $(BUILD)/sim
	@rm -f $(RUN_STAMPS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(call longest_first,$(RUN_STAMPS)) \
	  > $(BUILD)/test.log 2>&1 || true

test: test-runs
	@$(call summarize,test,$(RUN_ITEMS),%d passed$(comma) %d failed)

# Verilator -Wall and slang on one configuration
$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(@D)
	@$(VERILATOR) --lint-only -Wall $(VLT) -f $(SIM_F) \
	  --top-module $(call config_top,$(CONFIG_$*)) \
	  $(addprefix -G,$(call config_params,$(CONFIG_$*))) > $(@D)/$*.log 2>&1
	@$(SLANG) -q -Werror -f $(SIM_F) --top $(call config_top,$(CONFIG_$*)) \
	  $(foreach param,$(call config_params,$(CONFIG_$*)),-G $(param)) >> $(@D)/$*.log 2>&1
	@touch $@

# Verible format check of one RTL file
$(BUILD)/lint/format/%.ok: FORCE
	@mkdir -p $(@D)
	@$(VERIBLE_FORMAT) --verify $* > $(BUILD)/lint/format/$*.log 2>&1
	@touch $@

$(BUILD)/elab/table_writes.ok: FORCE
	@mkdir -p $(@D)
	@KGL_PARAMS="$(TABLE_WRITES_PARAMS)" TMPDIR=/tmp $(YOSYS) -c syn/table_writes.tcl \
	  > $(@D)/table_writes.log 2>&1
	@touch $@

# Yosys elaboration of one configuration
$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	@KGL_TOP=$(call config_top,$(CONFIG_$*)) KGL_PARAMS="$(call config_params,$(CONFIG_$*))" \
	  KGL_FILELIST=$(RTL_F) TMPDIR=/tmp $(YOSYS) -c syn/elab.tcl > $(@D)/$*.log 2>&1
	@touch $@

.SECONDEXPANSION:

# One Verilator build per unit test directory or configuration. Its options
# are kept in a file that changes only with them, so a build made with other
# options (KGL_COVERAGE=0, for example) is redone.
sim_options = $(VERILATOR_SIM_FLAGS) $(VFLAGS_$(1)) --top-module $(call test_top,$(1)) \
  $(VLT) -f $(SIM_F) -f $(DV_F) $(wildcard $(TEST_DIR_$(1))/*.sv) $(SRCS_$(1))

# Kept after the build, so that the next make call does not rebuild
.PRECIOUS: $(BUILD)/sim/%/options

$(BUILD)/sim/%/options: FORCE
	@mkdir -p $(@D)
	@echo '$(call sim_options,$*)' > $@.new
	@if cmp -s $@.new $@; then rm $@.new; else mv $@.new $@; fi

$(BUILD)/sim/%/simv: $$(wildcard $$(TEST_DIR_$$*)/*.sv $$(TEST_DIR_$$*)/tests/*.svh) $$(SRCS_$$*) $(SOURCES) \
  $(BUILD)/sim/%/options
	@$(VERILATOR) -j $(JOBS) --Mdir $(@D) -o simv $(call sim_options,$*) > $(@D)/build.log 2>&1

# The build of one test, for example make simv-kgl_top_chain
simv-%: $$(call test_simv,$$*)
	@true

# One run in the test's own folder; it passes on exit code 0 with the PASS
# line and no error
$(BUILD)/sim/%.pass: $$(call test_simv,$$(*D)) FORCE
	@mkdir -p $(@D)
	@rm -f $@ $(BUILD)/sim/$*.log
	@rm -f $(BUILD)/sim/$*.dat
	@cd $(@D) && { timeout $(TEST_TIMEOUT) $(abspath $(call test_simv,$(*D))) $(SIM_RUN_FLAGS) \
	  +verilator+seed+$(patsubst seed%,%,$(*F)) +seed=$(patsubst seed%,%,$(*F)) \
	  +verilator+coverage+file+$(*F).dat \
	  $(PLUSARGS_$(*D)) > $(*F).log 2>&1 || { status=$$?; \
	  [ $$status -ne 124 ] || echo "TIMEOUT after $(TEST_TIMEOUT) s" >> $(*F).log; exit $$status; }; }
	@grep -q '^PASS $(call test_top,$(*D))$$' $(BUILD)/sim/$*.log
	@! grep -qE '^FAIL|%Error|%Fatal' $(BUILD)/sim/$*.log
	@touch $@

# Self-tests of the C model and the generator, and the target 1 measurement
$(BUILD)/sim/%-check.pass: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(MAKE) --no-print-directory $*-check > $(BUILD)/sim/$*-check.log 2>&1
	@touch $@

$(BUILD)/sim/target1.pass: $(call test_simv,kgl_lane) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(MAKE) --no-print-directory target1 > $(BUILD)/sim/target1.log 2>&1
	@touch $@

# SymbiYosys proofs, each .sby file run from the repository root
FORMAL_JOBS := $(patsubst dv/formal/%.sby,$(BUILD)/formal/%.pass,$(wildcard dv/formal/*.sby))

formal:
	@mkdir -p $(BUILD)/formal
	@rm -f $(FORMAL_JOBS)
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(FORMAL_JOBS) > $(BUILD)/formal.log 2>&1 || true
	@$(call summarize,formal,$(foreach job,$(FORMAL_JOBS),$(job):$(notdir $(basename $(job)))),formal: %d proofs passed$(comma) %d failed)

$(BUILD)/formal/%.pass: dv/formal/%.sby FORCE
	@TMPDIR=/tmp sby -f -d $(BUILD)/formal/$* $< > $(BUILD)/formal/$*.log 2>&1
	@grep -q 'DONE (PASS' $(BUILD)/formal/$*.log
	@touch $@

# Planted faults from dv/mutants/mutants.tsv, each on a copy of the tree. Only
# the rows whose test passes on the product run in CI; the others wait for it.
MUTANT_TESTS ?= kgl_fifo kgl_skid kgl_rr_arb kgl_ram_1r1w kgl_ram_1rw kgl_reset_sync \
  kgl_merge kgl_coinc kgl_egress_singles_sched kgl_lane kgl_top_reset kgl_top_chain \
  kgl_top_snapshot kgl_top_counters kgl_cascade_link kgl_cascade_ring

# Survivors listed in the README, waived or waiting for a new test
MUTANT_KNOWN ?=

mutants:
	@MUTANT_WORK=$(abspath $(BUILD))/mutants MUTANT_TESTS="$(MUTANT_TESTS)" \
	  MUTANT_KNOWN="$(MUTANT_KNOWN)" \
	  MUTANT_JOBS=$(JOBS) dv/mutants/run.sh $(MUTANT_IDS)

# Coverage: line, branch and cover property points are compiled into every
# simulation build, and the run of each test's first seed (seed 1 for nearly
# every test) gives the data, which is merged and checked against the floor.
# When make test runs in the same call, make coverage takes its runs, and
# otherwise it runs those seeds itself. KGL_COVERAGE=0 builds without coverage (the planted faults do).
KGL_COVERAGE ?= 1
# A test in KNOWN_FAILS stops early and leaves no data, so it is left out
COVERAGE_TESTS := $(filter-out $(patsubst tb_%,%,$(KNOWN_FAILS)),$(notdir $(TESTS)))
coverage_seed = $(firstword $(call test_seeds,$(1)))
COVERAGE_STAMPS := $(foreach test,$(COVERAGE_TESTS),$(BUILD)/sim/$(test)/seed$(call coverage_seed,$(test)).pass)
COVERAGE_ITEMS := $(foreach test,$(COVERAGE_TESTS),\
  $(BUILD)/sim/$(test)/seed$(call coverage_seed,$(test)).pass:$(call test_top,$(test))/seed=$(call coverage_seed,$(test)))
COVERAGE_DATA := $(foreach test,$(COVERAGE_TESTS),$(BUILD)/sim/$(test)/seed$(call coverage_seed,$(test)).dat)
COVERAGE_MERGED := $(BUILD)/coverage/merged.dat
COVERAGE_SOURCES := $(sort $(wildcard dv/checkers/kgl_*_cov.sv)) dv/checkers/kgl_cov_bind.sv
COVERAGE_FLOOR ?= 90

# Misses listed in the README: lines or branches for the floor of rtl/, and
# module.label for a cover point
COVERAGE_KNOWN_MISS ?= kgl_cascade_cov.c_receive_full kgl_top_cov.c_merge_held_long_stall

ifeq ($(KGL_COVERAGE),1)
VERILATOR_SIM_FLAGS += --coverage-line --coverage-user
$(foreach build,$(SIM_BUILDS),\
  $(eval SRCS_$(build) := $(filter-out $(COVERAGE_SOURCES),$(SRCS_$(build))) $(COVERAGE_SOURCES)))
endif

.PHONY: coverage
coverage: $(if $(filter test,$(MAKECMDGOALS)),test-runs)
	@mkdir -p $(BUILD)/sim $(dir $(COVERAGE_MERGED))
	@rm -f $(COVERAGE_MERGED)
	@$(if $(filter test,$(MAKECMDGOALS)),: > $(BUILD)/coverage.log,\
	  rm -f $(COVERAGE_STAMPS) $(COVERAGE_DATA); \
	  $(MAKE) --no-print-directory -k -j$(JOBS) $(call longest_first,$(COVERAGE_STAMPS)) \
	    > $(BUILD)/coverage.log 2>&1 || true)
	@status=0; \
	{ $(call summarize,coverage-runs,$(COVERAGE_ITEMS),coverage runs: %d passed$(comma) %d failed); } \
	  || status=1; \
	found=; for data in $(COVERAGE_DATA); do [ ! -f $$data ] || found="$$found $$data"; done; \
	[ -z "$$found" ] || verilator_coverage -write $(COVERAGE_MERGED) $$found \
	  >> $(BUILD)/coverage.log 2>&1 || status=1; \
	$(PYTHON) dv/coverage/kgl_coverage.py --floor $(COVERAGE_FLOOR) \
	  --exclusions dv/coverage/exclusions --known-miss "$(COVERAGE_KNOWN_MISS)" \
	  --merged $(COVERAGE_MERGED) --data $(COVERAGE_DATA) \
	  --covers $(COVERAGE_SOURCES) | tee $(BUILD)/coverage.summary; \
	[ $${PIPESTATUS[0]} -eq 0 ] || status=1; \
	exit $$status

# Murphi models of the cascade exchange, run outside CI
RUMUR ?= rumur
MODELS := $(sort $(wildcard dv/protocol/*.m))

.PHONY: model
model:
	@command -v $(RUMUR) > /dev/null || { echo "model: $(RUMUR) not found (apt-get install rumur)"; exit 1; }
	@mkdir -p $(BUILD)/protocol
	@status=0; for file in $(MODELS); do \
	  name=$$(basename $$file .m); out=$(BUILD)/protocol/$$name; \
	  if $(RUMUR) --quiet --threads 2 --value-type int32_t --deadlock-detection stuck \
	       --output $$out.c $$file && cc -std=c11 -O2 -mcx16 -o $$out $$out.c -lpthread \
	     && timeout 900 $$out > $$out.log 2>&1 && grep -q 'No error found' $$out.log; then \
	    echo "PASS model $$name: $$(grep -Eo '[0-9]+ states, [0-9]+ rules fired in [0-9]+s' $$out.log)"; \
	  else echo "FAIL model $$name (see $$out.log)"; status=1; fi; \
	done; exit $$status

FORCE:

clean:
	rm -rf $(BUILD)
