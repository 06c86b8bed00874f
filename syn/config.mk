# OpenROAD flow configuration for kh_nic on ASAP7

SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

# BUILD AND TOP
# KH_BUILD selects rtl/kh_nic_large.f, rtl/kh_nic_small.f or the reduced
# layout set rtl/kh_nic_layout.f. KH_UNIT names one unit (kh_<unit>) as the
# top for layout unit by unit, with the build's parameters wherever the unit
# has them.
KH_BUILD ?= large
KH_UNIT  ?=

export PLATFORM = asap7
ifeq ($(KH_UNIT),)
export DESIGN_NAME = kh_nic
else
export DESIGN_NAME = kh_$(KH_UNIT)
endif
export DESIGN_NICKNAME = $(DESIGN_NAME)_$(KH_BUILD)

# SOURCES
# The flow makes every entry of VERILOG_FILES a prerequisite, so it holds the
# package alone and the file list goes to slang, which reads the repeated
# package file once.
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(RTL_DIR)/pkg/kh_pkg.sv
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)/pkg
export SYNTH_SLANG_ARGS     = -F $(RTL_DIR)/kh_nic_$(KH_BUILD).f

# kh_mbx_pend keeps its 32 pending messages and their order matrices in
# flops, about 66,000 cells after placement at the layout set, and kh_fmt
# holds about 74,000. Detailed routing needs over 21 GB at 56,000 cells and
# grows faster than the cell count, so kh_mbx_pend is laid out with 16
# pending messages and kh_fmt as its two halves (kh_fmt_tx and kh_fmt_rx).
ifeq ($(KH_UNIT),mbx_pend)
export SYNTH_SLANG_ARGS += -GNUM_PEND=16
endif
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# SYNTHESIS
export SYNTH_ARGS     = -noabc
export ADDER_MAP_FILE =
export NUM_CORES     ?= $(shell nproc)

# Flat synthesis of the whole block does not finish, because ABC takes the
# full netlist at once. Modules above the keep size are mapped one at a time.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 2000

# Some flop arrays are inferred as memories over the flow's 4,096-bit limit:
# the per-VI ring pointers of kh_cq and kh_mbx (up to 256 x 43 in the large
# build) and three FIFOs (u_host_if.u_r_fifo 8 x 523,
# u_pkt.u_engine.u_send.u_data 4 x 1,025, u_mbx.u_wr.u_beats 16 x 512).
# Every RAM of the wrappers already sits on macros, so the limit is raised to
# let these map to flops as written.
export SYNTH_MEMORY_MAX_BITS = 16384

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM MACROS
# The sizes that the RAM wrappers pick in either build. Both builds use only
# fakeregfile tiles, counted in the synthesis notes.
KH_MACROS = \
  fakeregfile_128x64 \
  fakeregfile_32x46 \
  fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(KH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# FLOORPLAN AND PLACEMENT
# kh_fmt_tx's pins overflow M4 and M6 along the die edge in global routing
# at 40%, so its die is drawn larger.
ifeq ($(KH_UNIT),fmt_tx)
export CORE_UTILIZATION = 30
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY    = 0.55
export MACRO_PLACE_HALO = 2 2

# A unit laid out alone has thousands of ports (several 512-bit buses), more
# than one layer pair holds along the edge of a die sized by its cells, so
# pins go on two layers in each direction.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# REPORTS
# Setup and hold per corner after the final report, read by check_pnr.py
# Hold is repaired with margin at CTS and global routing, because detailed
# routing's parasitics can take a few picoseconds off the fast corner. The
# macro write-data endpoints of kh_cq and kh_rx_wr lose up to 23 ps of hold
# slack in detailed routing, more than 20 ps covers, so those two get 35.
ifneq ($(filter $(KH_UNIT),cq rx_wr),)
export HOLD_SLACK_MARGIN ?= 35
endif
export HOLD_SLACK_MARGIN ?= 20
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/scripts/pnr_corners.tcl
