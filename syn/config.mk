# OpenROAD flow configuration for kgl_top and its units on ASAP7

KGL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

# Build selection
KGL_UNIT ?= kgl_top
KGL_NUM_BLOCKS ?= 16
KGL_SAMPLE_WIDTH ?= 14
KGL_MERGE_DEPTH ?= 128

export PLATFORM = asap7
export DESIGN_NAME = $(KGL_UNIT)
export DESIGN_NICKNAME = $(KGL_UNIT)_b$(KGL_NUM_BLOCKS)_w$(KGL_SAMPLE_WIDTH)_d$(KGL_MERGE_DEPTH)
export WORK_HOME ?= $(KGL_ROOT)/build/syn

# A unit ignores the parameters it does not have
export VERILOG_TOP_PARAMS = NUM_BLOCKS $(KGL_NUM_BLOCKS) \
  SAMPLE_WIDTH $(KGL_SAMPLE_WIDTH) MERGE_DEPTH $(KGL_MERGE_DEPTH)

export VERILOG_FILES = $(addprefix $(KGL_ROOT)/,\
  $(filter %.sv %.v,$(shell grep -v '^ *//' $(KGL_ROOT)/rtl/kgl_rtl.f)))
export SDC_FILE = $(KGL_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export TMPDIR = /tmp
export SYNTH_CANONICALIZE_TCL = $(KGL_ROOT)/syn/synth.tcl

# Every RAM macro the wrappers can pick, whether or not this build uses it
KGL_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 \
  fakeram_256x128 fakeram7_256x32 fakeram_256x64 fakeram_512x8
export ADDITIONAL_LEFS = $(foreach macro,$(KGL_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KGL_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Rows are cut 3 um around each macro, one more than the placement halo. The
# macro placer leaves some macros a fraction of a micron more than two halos
# apart, and with rows cut at the halo that sliver kept a few sites that the
# resizer filled with buffers the detailed placer could not legalize.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# Hold repair aims 20 ps past zero. The parasitics of the final route make
# some short paths faster than the estimates that CTS and global route repair
# against, and a port wired straight into a macro pin then missed hold at the
# fast corner by a few picoseconds.
export HOLD_SLACK_MARGIN = 20
