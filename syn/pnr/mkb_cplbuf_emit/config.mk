# Markab-NTB layout of the completion buffer part mkb_cplbuf_emit

export DESIGN_NAME = mkb_cplbuf_emit
include $(dir $(lastword $(MAKEFILE_LIST)))../../config.mk
export SDC_FILE    = $(SYN_DIR)/pnr/mkb_cplbuf_emit/constraint.sdc
export MKB_SYN_DIR = $(SYN_DIR)

export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
