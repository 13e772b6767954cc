export PLATFORM = asap7
export DESIGN_NAME ?= gxa_top
export DESIGN_NICKNAME = $(DESIGN_NAME)

# The flow takes the synthesized netlist as it is and reads no RTL.
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(dir $(DESIGN_CONFIG))gxa.sdc

# RAM MACROS
MACRO_NAMES = fakeram7_64x256 fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Blocks with RAM macros get a larger core. At 40% the router left several
# hundred spacing faults at the macro pins, which sit in line with the
# macros' own M4 supply stripes and leave little room to reach them. The
# sequencer gets one too, because its 1,770 pins do not fit around a 40% core.
LOW_UTILIZATION_BLOCKS = gxa_write_master gxa_read_port gxa_query_buf gxa_dequant \
  gxa_tile_buf gxa_top gxa_sequencer
# The interrupt block has nine cells, so a core sized by utilization would be
# too small for the supply ring and stripes. It gets a fixed 16 um core. The
# beat router has 2,745 pins around 2,201 cells, and the pin placer needs a
# die perimeter of 264 um for them, so its die is set by the pins.
ifeq ($(DESIGN_NAME),gxa_irq)
export DIE_AREA = 0 0 20 20
export CORE_AREA = 2 2 18 18
else ifeq ($(DESIGN_NAME),gxa_beat_demux)
export DIE_AREA = 0 0 80 80
export CORE_AREA = 2 2 78 78
else ifneq ($(filter $(DESIGN_NAME),$(LOW_UTILIZATION_BLOCKS)),)
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.60

# The read port holds 32 register files, each with 208 pins along one edge
# on M4. With a 2 um halo the macro placer left some pin edges of the
# 128-row files used before 2 um from the back of the next macro. A 10 um
# halo keeps a wide channel in front of every pin edge.
ifeq ($(DESIGN_NAME),gxa_read_port)
export MACRO_PLACE_HALO = 10 10
endif
export TNS_END_PERCENT = 100

# TIMING REPAIR
export HOLD_SLACK_MARGIN = 20
# In the value accumulator, short and long paths from the tile data input
# meet at the first-stage product registers, so hold repair pads paths that
# are close to the setup limit. With no margin the block kept 16.7 ps after
# global routing and missed WC setup by 39.7 ps once routed, so every repair
# there keeps 80 ps of setup slack in hand.
ifeq ($(DESIGN_NAME),gxa_value_acc)
export SETUP_SLACK_MARGIN = 80
else
export SETUP_SLACK_MARGIN = 0
endif
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))cts_hold.tcl
