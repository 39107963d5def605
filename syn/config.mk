export PLATFORM = asap7

# Top and file list are chosen by the caller (scripts/synth sets one module per run).
export DESIGN_NAME     ?= rsf_fabric_layout
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
RSF_FILE_LIST          ?= rtl/rsf_fabric_layout.f

RSF_HOME := $(abspath $(dir $(DESIGN_CONFIG))/..)

# SOURCES
# A line "-f LIST" of a file list is replaced by the lines of LIST.
RSF_LIST_FILES = $(shell cd $(RSF_HOME) && awk '$$1 == "-f" { while ((getline line < $$2) > 0) if (line ~ /[^[:space:]]/) print line; next } NF' $(RSF_FILE_LIST))
export VERILOG_FILES = $(addprefix $(RSF_HOME)/,$(RSF_LIST_FILES)) \
                       $(RSF_HOME)/rtl/common/rsf_ram_sp_asap7.sv \
                       $(RSF_HOME)/rtl/common/rsf_ram_1r1w_asap7.sv
export VERILOG_DEFINES    = -DRSF_ASAP7_MACROS
export SDC_FILE           = $(RSF_HOME)/syn/constraint.sdc

# PACKET BUILD
# The packet units and the packet output buffer are only in the packet file list. The caller's
# file list is overridden for them, and the buffer gets the kept hierarchy and area script of
# the cell build's output buffer.
RSF_PACKET_TOPS = rsf_output_buffer_pkt rsf_output_buffer_desc rsf_output_buffer_desc_plan_block \
                  rsf_pkt_segmenter rsf_pkt_reassembly \
                  rsf_pkt_reg_area
ifneq ($(filter $(DESIGN_NAME),$(RSF_PACKET_TOPS)),)
  override RSF_FILE_LIST := rtl/rsf_fabric_pkt.f
  export VERILOG_FILES += $(RSF_HOME)/syn/rsf_output_buffer_pkt.sv
endif
ifeq ($(DESIGN_NAME),rsf_output_buffer_pkt)
  export SYNTH_HIERARCHICAL = 1
  export ABC_AREA           = 1
endif

# SUBMODULE WRAPPERS
# A submodule whose parent sets a parameter away from its default is run through a wrapper in
# syn/ that sets it the same way, so it elaborates alone exactly as inside its parent.
RSF_WRAPPERS = rsf_transfer_buffer_direct rsf_transfer_buffer_cm rsf_output_buffer_free_list_rows \
               rsf_output_buffer_read_plan_block rsf_output_buffer_desc_plan_block \
               rsf_input_buffer_queue_n rsf_output_buffer_tx_n
ifneq ($(filter $(DESIGN_NAME),$(filter-out %_n,$(RSF_WRAPPERS))),)
  export VERILOG_FILES += $(RSF_HOME)/syn/$(DESIGN_NAME).sv
endif

# A wrapper BASE_n stands for instances that differ only in a number (queue, port), and each is
# laid out as BASE_NUMBER (rsf_input_buffer_queue_3). The module takes its name and number from
# the defines RSF_DESIGN_NAME and RSF_INDEX.
RSF_INDEX    = $(lastword $(subst _, ,$(DESIGN_NAME)))
RSF_NUMBERED = $(filter-out $(DESIGN_NAME),$(filter $(DESIGN_NAME:%_$(RSF_INDEX)=%_n),$(RSF_WRAPPERS)))
ifneq ($(RSF_NUMBERED),)
  export VERILOG_FILES   += $(RSF_HOME)/syn/$(RSF_NUMBERED).sv
  export VERILOG_DEFINES += -DRSF_DESIGN_NAME=$(DESIGN_NAME) -DRSF_INDEX=$(RSF_INDEX)
endif

# LAYOUT TOP
ifeq ($(DESIGN_NAME),rsf_fabric_layout)
  override RSF_FILE_LIST := rtl/rsf_fabric_layout.f
endif

# SYNTHESIS
# Arrays outside the RAM wrappers are register files, so slang leaves them as flops instead of
# inferring memories. Resource sharing is skipped because it only trades timing for area. The
# extra map keeps a remainder by a constant at the width of its result.
export SYNTH_HDL_FRONTEND    = slang
export SYNTH_ARGS            = -noabc -noshare
export SYNTH_SLANG_ARGS      = --no-implicit-memories
export SYNTH_OPERATIONS_ARGS = -extra-map $(FLOW_HOME)/platforms/common/lcu_kogge_stone.v \
                               -extra-map $(RSF_HOME)/syn/narrow_mod_map.v
export ADDER_MAP_FILE        =

# UNIT SIZE
# A unit laid out on its own takes the CFG named by RSF_CFG (RSF_CFG_LAYOUT for the layout
# build). Without it a unit elaborates at its default, the full size.
ifneq ($(RSF_CFG),)
  export SYNTH_SLANG_ARGS += -G CFG=rsf_pkg::$(RSF_CFG)
endif

# MACROS
RSF_MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram7_64x256 \
             fakeram7_128x64 fakeram7_2048x39 fakeregfile_128x64

export ADDITIONAL_LEFS = $(foreach macro,$(RSF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(RSF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# The egress port and the central module are sized for their pins. The minimum pin spacing
# leaves too few slots on any one side for their buses, so the pins spread over all four sides.
# Sized by utilization, the central module overflowed in global routing along the one edge where
# the pin placer had put its link buses. The egress port's 764 pins take about 70% of the slots
# at nine tracks (0.43 um) around a 120 um die, and the central module's 2,775 pins about 70% at
# three tracks around a 150 um die. The central module is placed looser for its hold buffers.
ifeq ($(DESIGN_NAME),rsf_egress_port)
  export CORE_UTILIZATION =
  export DIE_AREA         = 0 0 120 120
  export CORE_AREA        = 1 1 119 119
  export PLACE_PINS_ARGS  = -min_distance 9 -min_distance_in_tracks
endif
ifeq ($(DESIGN_NAME),rsf_central_module)
  export CORE_UTILIZATION =
  export DIE_AREA         = 0 0 150 150
  export CORE_AREA        = 1 1 149 149
  export PLACE_PINS_ARGS  = -min_distance 3 -min_distance_in_tracks
  export PLACE_DENSITY    = 0.45
endif
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# TIMING REPAIR AND REPORTS
# Hold is repaired to 20 ps of slack, not 0. Repair sees the parasitics of the global route, and
# an output held to the 100 ps of the unit rule came out 4.3 ps short after detailed routing
# (slot timer at BC) where repair had found no violation.
export HOLD_SLACK_MARGIN     = 20
export PRE_CTS_TCL           = $(RSF_HOME)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL  = $(RSF_HOME)/syn/hold_buffers.tcl
export POST_FINAL_REPORT_TCL = $(RSF_HOME)/syn/final_corners.tcl

# The central module repairs hold with the PDK's slowest hold buffer, about 2.7 times the delay of
# BUFx2 at WC for 1.4 times its area, so its chains take fewer cells.
ifeq ($(DESIGN_NAME),rsf_central_module)
  export RSF_HOLD_BUFFER = HB4xp67_ASAP7_75t_R
endif
