export PLATFORM          = asap7
export LRC_MACROS        = fakeram7_64x256 fakeram7_64x25 fakeram7_128x64 \
                           fakeram7_256x256 fakeram7_256x32 fakeram7_2048x39 \
                           fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64

# Whole block or one of its units, with the default configuration
LRC_UNIT                ?= lrc_top
export DESIGN_NAME       = $(LRC_UNIT)
export DESIGN_NICKNAME   = $(LRC_UNIT)

# Top-level glue alone, linked to the unit netlists in timing
ifneq ($(LRC_BLACKBOXES),)
export LRC_BLACKBOXES
export SYNTH_CANONICALIZE_TCL = $(LRC_ROOT)/syn/blackbox_units.tcl
endif

# ABC did not finish the tag tracker flat, so its submodules are mapped one by one
ifeq ($(LRC_UNIT),lrc_tag_tracker)
export SYNTH_HIERARCHICAL = 1
endif

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES      = $(LRC_SOURCES)
export SDC_FILE           = $(LRC_ROOT)/syn/constraint.sdc
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export ADDITIONAL_LEFS    = $(foreach m,$(LRC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS    = $(foreach m,$(LRC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

include $(LRC_ROOT)/syn/layout.mk
