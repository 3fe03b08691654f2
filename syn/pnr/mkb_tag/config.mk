# Markab-NTB layout of mkb_tag

export DESIGN_NAME = mkb_tag
include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk
export SDC_FILE    = $(SYN_DIR)/pnr/mkb_tag/constraint.sdc
export MKB_SYN_DIR = $(SYN_DIR)

# Lay out the tracker at 64 tags. At 256 tags it is past the cell budget for
# a unit layout, and the RAM wrapper has no 128-row tiling for its word widths.
export VERILOG_TOP_PARAMS = TAGS 64

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
