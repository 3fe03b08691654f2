# Markab-NTB layout of mkb_order

export DESIGN_NAME = mkb_order
include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk
export SDC_FILE    = $(SYN_DIR)/pnr/mkb_order/constraint.sdc
export MKB_SYN_DIR = $(SYN_DIR)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60

# Repair hold at the slow corner with room for the fast one
# The flow repairs hold at the slow corner only, and a queue macro whose clock pin
# sits later on the tree than its address register missed hold at the fast corner
# by 4.5 ps with a slow-corner hold slack of 23 ps.
export HOLD_SLACK_MARGIN = 40
