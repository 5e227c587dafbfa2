# =============================================================================
# config.mk : layout settings of the block on ASAP7
# =============================================================================
# The caller gives SYNTH_NETLIST_FILES, the netlist of one build.
LAYOUT_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))

export PLATFORM    = asap7
export DESIGN_NAME = ppr_hstap
export SDC_FILE    = $(LAYOUT_DIR)/ppr_hstap.sdc

# -----------------------------------------------------------------------------
# RAM macros
# -----------------------------------------------------------------------------
# RX buffer, prefetch FIFO and response buffer on the SRAM macro, deskew lane
# FIFOs, scan sample FIFO and forward FIFO on the register file macros. The
# macros have one Liberty model, read at both corners.
MACROS = fakeram7_256x256 fakeregfile_64x64 fakeregfile_128x64

# The M4 supply rails of fakeregfile_128x64 end 48 nm from the pin edge, and
# 1,700 of the 1,713 routing faults of a run on the platform's abstracts sat at
# those pin edges. A copy of the abstract ends them 96 nm in, as the abstract
# of fakeregfile_64x64 does, whose pins had none.
# The copy is rewritten only when it changes, so that it does not restart the flow.
MACRO_LEF_DIR := $(abspath $(or $(WORK_HOME),.))/macro_lef
MACRO_LEF_COPY := $(shell mkdir -p $(MACRO_LEF_DIR) && \
  sed 's/RECT 0\.048 \([0-9.]*\) 8\.312 /RECT 0.096 \1 8.264 /' \
  $(FLOW_HOME)/platforms/asap7/lef/fakeregfile_128x64.lef > $(MACRO_LEF_DIR)/rf128.tmp && \
  { cmp -s $(MACRO_LEF_DIR)/rf128.tmp $(MACRO_LEF_DIR)/fakeregfile_128x64.lef || \
    mv $(MACRO_LEF_DIR)/rf128.tmp $(MACRO_LEF_DIR)/fakeregfile_128x64.lef; } && \
  rm -f $(MACRO_LEF_DIR)/rf128.tmp)

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(MACRO_LEF_DIR)/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.55
export MACRO_PLACE_HALO   = 10 10

# One site of padding on each side of every cell in detailed placement. A
# layout without it ended with three end-of-line faults on M2 among eight
# small abutting cells, away from every macro, and a second call of the router
# left them.
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# Timing-driven global placement re-times the whole block at each weighting
# step, and its first step ran over four minutes at this size on a shared
# machine. Placement follows wire length and routability only, and the repair
# steps after it close timing.
export GPL_TIMING_DRIVEN  = 0

# -----------------------------------------------------------------------------
# Timing repair and hooks
# -----------------------------------------------------------------------------
export HOLD_SLACK_MARGIN     ?= 20
export SKIP_LAST_GASP         = 1
export PRE_CTS_TCL            = $(LAYOUT_DIR)/layout_cts.tcl
export POST_FINAL_REPORT_TCL  = $(LAYOUT_DIR)/layout_report.tcl
