# OpenROAD flow settings for synthesis (server configuration) and layout (bring-up
# configuration) on ASAP7. Used by syn/run_synth.sh (make synth) and syn/pnr_run.sh (make pnr)
# through the flow's DESIGN_CONFIG. AMP_ROOT is the repository root. AMP_UNIT=<unit>
# synthesizes one unit instead of amp_top, through its flat-port top syn/amp_syn_<unit>.sv
# (unit-by-unit runs; a repeated unit once). AMP_CONFIG=bringup selects the bring-up
# configuration: amp_top gets the parameters of rtl/top/amp_bringup.f, the unit tops the
# AMP_BRINGUP define (their parameter defaults then are the package's BU_* values).
AMP_ROOT   ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
AMP_UNIT   ?=
AMP_CONFIG ?= server
ifeq ($(filter $(AMP_CONFIG),server bringup),)
$(error AMP_CONFIG must be server or bringup, not $(AMP_CONFIG))
endif

export PLATFORM        = asap7
AMP_CFG_TAG = $(if $(filter bringup,$(AMP_CONFIG)),_bu)
export VERILOG_FILES  := $(shell $(AMP_ROOT)/syn/flist.sh $(AMP_ROOT) $(AMP_ROOT)/rtl/top/amp_top.f)
ifeq ($(AMP_UNIT),)
export DESIGN_NAME     = amp_top
export DESIGN_NICKNAME = amp$(AMP_CFG_TAG)
else
export DESIGN_NAME     = amp_syn_$(AMP_UNIT)
export DESIGN_NICKNAME = amp_$(AMP_UNIT)$(AMP_CFG_TAG)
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
ifeq ($(AMP_CONFIG),bringup)
export VERILOG_DEFINES      += -D AMP_BRINGUP
# "NAME VALUE" pairs from the -GNAME=VALUE lines of the bring-up file list (amp_top only).
export VERILOG_TOP_PARAMS := $(if $(AMP_UNIT),,$(shell sed -n \
  's/^-G\([A-Z_0-9]*\)=\([0-9]*\)$$/\1 \2/p' $(AMP_ROOT)/rtl/top/amp_bringup.f))
endif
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

# Layout (make pnr, bring-up configuration, unit by unit): the flow's floorplan, placement,
# clock tree, global and detailed routing with its own timing repair, at both corners
# (CORNERS). Core utilisation 40 % leaves room for the buffers and hold cells the repair adds
# and for the macros' halos (2 um on each side, for the pin access of the macros' edges).
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 40
