# Armadale-PBM on ASAP7

export PLATFORM = asap7
export DESIGN_NAME = pbm_top
export DESIGN_NICKNAME = pbm

SYN_HOME := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_HOME := $(patsubst %/,%,$(dir $(SYN_HOME)))

# Take sources and include folders from the ASAP7 file list
FILE_LIST := $(REPO_HOME)/rtl/pbm_asap7.f
FILE_LIST_WORDS := $(shell sed -e 's://.*$$::' $(FILE_LIST))

export VERILOG_FILES = $(addprefix $(REPO_HOME)/,$(filter-out +incdir+%,$(FILE_LIST_WORDS)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(REPO_HOME)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(FILE_LIST_WORDS))))
export SDC_FILE = $(SYN_HOME)/constraint.sdc

# Front end and hierarchy
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# Keep every unit as its own module so that area can be reported by unit.
# The slang front end names each module after its instance in pbm_top.
UNITS = ingress tail_writer page_alloc lookahead replenish mem_port \
  head_egress regs
export SYNTH_KEEP_MODULES = $(foreach unit,$(UNITS),pbm_$(unit)$$pbm_top.u_$(unit))

# Keep every submodule as well, so that abc maps each module on its own.
# Flattened into its unit, the head egress logic ran over an hour in abc.
export SYNTH_MINIMUM_KEEP_SIZE = 0

# Infer no memories. Every RAM is a pbm_ram_1r1w instance, and the other
# arrays are flops read at several indices at once. Inferred as memories
# with one write port per entry, they held the memory passes for over ten
# minutes in each run.
export SYNTH_SLANG_ARGS = --no-implicit-memories

# Register-file macros tiled by pbm_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macro placement and streaming
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Map adders without the platform full-adder cells
export ADDER_MAP_FILE :=

# Keep Yosys temporary files on a short path, where abc does not hang.
export TMPDIR = /tmp

# Floorplan
export CORE_UTILIZATION ?= 40

# Repair targets
# Timing is repaired before detailed routing, so a margin is kept for the
# extracted wires of the routed design.
export SETUP_SLACK_MARGIN = 10
export HOLD_SLACK_MARGIN = 5

# Repair timing after the clock tree in two passes
# Setup is repaired first with the platform's cells. Hold is then padded
# with the library's hold buffers, which the platform sets dont-use, so that
# each port path needs a few of them instead of a dozen BUFx2 cells.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SYN_HOME)/cts_repair.tcl
