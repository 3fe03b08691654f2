# Markab-NTB layout of mkb_edit

export DESIGN_NAME = mkb_edit
include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk
export SDC_FILE    = $(SYN_DIR)/pnr/mkb_edit/constraint.sdc
export MKB_SYN_DIR = $(SYN_DIR)

# Keep the core large enough for the unit's 2,448 pins
export CORE_UTILIZATION = 25
export PLACE_DENSITY    = 0.60
