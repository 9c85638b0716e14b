# OpenROAD flow settings for synthesis of the server configuration on ASAP7.
# Used by syn/run_synth.sh (make synth) through the flow's DESIGN_CONFIG. AMP_ROOT is the
# repository root. AMP_UNIT=<unit> synthesizes one unit instead of amp_top, through its
# flat-port top syn/amp_syn_<unit>.sv (unit-by-unit runs; a repeated unit once).
AMP_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AMP_UNIT ?=

export PLATFORM        = asap7
export VERILOG_FILES  := $(shell $(AMP_ROOT)/syn/flist.sh $(AMP_ROOT) $(AMP_ROOT)/rtl/top/amp_top.f)
ifeq ($(AMP_UNIT),)
export DESIGN_NAME     = amp_top
export DESIGN_NICKNAME = amp
else
export DESIGN_NAME     = amp_syn_$(AMP_UNIT)
export DESIGN_NICKNAME = amp_$(AMP_UNIT)
export VERILOG_FILES  += $(AMP_ROOT)/syn/amp_syn_$(AMP_UNIT).sv
endif
export SDC_FILE        = $(AMP_ROOT)/syn/amp_top.sdc
# The SDC sets its periods through variables; ABC gets the core clock period directly.
export ABC_CLOCK_PERIOD_IN_PS = 2000

# Front end and mapping, as the tool notes give them.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# Keep the units as separate modules so that cells are counted per unit.
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 1000

# RAM wrappers build arrays over 4,096 bits from the fake SRAM and register-file macros;
# the flow refuses any flop array larger than that.
export VERILOG_DEFINES       = -D AMP_ASAP7_MACROS
export SYNTH_MEMORY_MAX_BITS = 4096
AMP_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x34 fakeram7_128x64 fakeram_512x8 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(AMP_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(AMP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Timing at the slow corner.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Layout settings, for a later place-and-route run of the same configuration.
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
