# Markab-NTB unit flow configuration

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
RTL_DIR  := $(abspath $(SYN_DIR)/../rtl)
MACROS   := fakeram7_256x256 fakeram_256x64 fakeregfile_128x64 fakeregfile_64x64
WRAPPERS := mkb_ram_1rw.v mkb_ram_1r1w.v mkb_secded_enc.v mkb_secded_dec.v

ifeq ($(strip $(DESIGN_NAME)),)
  $(error DESIGN_NAME must name one unit, for example mkb_cfg)
endif

export PLATFORM    = asap7
export DESIGN_NAME

# Unit sources
# Take the unit's files from the shipped file list once it exists, else from the tree.
ifneq ($(wildcard $(RTL_DIR)/mkb.f),)
  LISTED_FILES := $(notdir $(shell grep -v -E '^[[:space:]]*(\#|//|$$)' $(RTL_DIR)/mkb.f))
  ifeq ($(DESIGN_NAME),mkb_top)
    UNIT_FILES := $(LISTED_FILES)
  else
    UNIT_FILES := $(filter $(DESIGN_NAME).v $(DESIGN_NAME)_%.v $(WRAPPERS),$(LISTED_FILES))
  endif
else
  UNIT_FILES   := $(notdir $(wildcard $(RTL_DIR)/$(DESIGN_NAME).v $(RTL_DIR)/$(DESIGN_NAME)_*.v)) $(WRAPPERS)
endif
export VERILOG_FILES        = $(addprefix $(RTL_DIR)/,$(UNIT_FILES))

# Completion buffer parts
# A part synthesized or laid out on its own gets the parameters that rtl/mkb_cplbuf.v gives
# its instance, because its defaults differ. Keep these in step with that file.
PART_PARAMS_mkb_cplbuf_column = DEPTH 10 HOLD_AT 5
PART_PARAMS_mkb_cplbuf_emit   = PL_DEPTH 12 CP_DEPTH 8
PART_PARAMS_mkb_cplbuf_out    = PL_DEPTH 12 CP_DEPTH 8
ifneq ($(PART_PARAMS_$(DESIGN_NAME)),)
  export VERILOG_TOP_PARAMS = $(PART_PARAMS_$(DESIGN_NAME))
endif
export VERILOG_INCLUDE_DIRS = $(RTL_DIR)
export VERILOG_DEFINES      = -DSYNTHESIS
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Keep the units apart in the whole design so that cells can be counted per unit
ifeq ($(DESIGN_NAME),mkb_top)
  export SYNTH_HIERARCHICAL = 1
endif
export ADDER_MAP_FILE     =

# RAM macros behind the wrappers
export ADDITIONAL_LEFS  = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
