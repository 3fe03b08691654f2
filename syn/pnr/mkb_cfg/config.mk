# Markab-NTB layout of mkb_cfg

export DESIGN_NAME = mkb_cfg
include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk
export SDC_FILE    = $(SYN_DIR)/pnr/mkb_cfg/constraint.sdc
export MKB_SYN_DIR = $(SYN_DIR)

# Leave room on the die edge for the unit's 5,924 pins
export CORE_UTILIZATION = 24
export PLACE_DENSITY    = 0.60
