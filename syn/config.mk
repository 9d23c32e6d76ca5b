export PLATFORM    = asap7

TCN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

include $(TCN_ROOT)/syn/parts.mk
-include $(TCN_ROOT)/syn/ltm_parts.mk

# block of the run, the merge engine unless the part is one of the tone-mapping engine
PART ?=
TCN_BLOCK_TOP ?= $(if $(filter $(PART),$(LTM_PNR_PARTS)),tcn_ltm_top,tcn_hdr_top)
TCN_BLOCK_PARTS = $(if $(filter tcn_ltm_top,$(TCN_BLOCK_TOP)),$(LTM_PNR_PARTS),$(PNR_PARTS))
TCN_BLOCK_FILES = $(if $(filter tcn_ltm_top,$(TCN_BLOCK_TOP)),rtl/tcn_ltm_syn.f,rtl/tcn_hdr_syn.f)

# top of the run, the whole block unless a layout part is named
GLUE_OF = $(patsubst %_glue,%,$(filter %_glue,$(PART)))
export DESIGN_NAME = $(or $(GLUE_OF),$(PART),$(TCN_BLOCK_TOP))

# A part named <module>_glue is the module's own logic. Every part and glue module below it is
# a black box, whose instances synthesis replaces by ports of the part.
ifneq ($(GLUE_OF),)
export SYNTH_BLACKBOXES       = $(filter-out $(GLUE_OF),$(patsubst %_glue,%,$(TCN_BLOCK_PARTS)))
export SYNTH_CANONICALIZE_TCL = $(TCN_ROOT)/syn/glue.tcl
endif

# file list, following nested -f entries
tcn_files = $(if $(1),$(foreach entry,$(shell sed 's/^-f  */@/' $(TCN_ROOT)/$(1)),$(if $(filter @%,$(entry)),$(call tcn_files,$(entry:@%=%)),$(TCN_ROOT)/$(entry))))

export VERILOG_FILES := $(call tcn_files,$(TCN_BLOCK_FILES))
export SDC_FILE      = $(TCN_ROOT)/syn/constraints.sdc

# 1 leaves rst_ni out of timing, for runs before placement only
export RESET_UNTIMED ?= 0

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# macros behind the RAM wrappers
TCN_MACROS = \
  fakeram7_2048x39 fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeram7_256x34 \
  fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram_256x128 \
  fakeram_256x64 fakeram_512x8 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(TCN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(TCN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# physical
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# layout
# Parts with many ports for their logic are sized by their pins, because the pin
# placer needs about 0.1 um of die edge per port. Parts whose macros take most of the
# area get room for the macro placer, which finds no tiling of them and their halos
# at 45% (MPL-0003).
CORE_UTILIZATION_tcn_job_queue       = 25
CORE_UTILIZATION_tcn_merge_glue      = 4
CORE_UTILIZATION_tcn_denoise_glue    = 11
CORE_UTILIZATION_tcn_ingress_glue    = 12
CORE_UTILIZATION_tcn_out_write_glue  = 40
CORE_UTILIZATION_tcn_ingress_defect  = 30
CORE_UTILIZATION_tcn_ingress_pyramid = 30
CORE_UTILIZATION_tcn_fetch_window    = 30
CORE_UTILIZATION_tcn_merge_window    = 30
CORE_UTILIZATION_tcn_dn_store        = 30

# The glue of a block top is a few gates, so its die is sized for its ports and the power grid.
ifneq ($(filter %_top_glue,$(PART)),)
export DIE_AREA  = 0 0 20 20
export CORE_AREA = 1 1 19 19
else
export CORE_UTILIZATION ?= $(or $(CORE_UTILIZATION_$(PART)),45)
endif

export PLACE_DENSITY    ?= 0.60
export TNS_END_PERCENT  ?= 100

# Hold is repaired on the WC netlist and came out 3 to 8 ps short at the BC corner on outputs
# that must hold for the neighbour's minimum input delay, so it is repaired with a margin.
# The job controller's glue drives about 2,000 staging bits to the queue and came out 0.5 ps
# short at BC after detailed routing with 20 ps, so it takes 40.
HOLD_SLACK_MARGIN_tcn_job_ctrl_glue = 40
export HOLD_SLACK_MARGIN ?= $(or $(HOLD_SLACK_MARGIN_$(PART)),20)

# hold repair after CTS and after global routing
export PRE_CTS_TCL          = $(TCN_ROOT)/syn/cts_pre.tcl
export PRE_GLOBAL_ROUTE_TCL = $(TCN_ROOT)/syn/hold_repair.tcl
export HOLD_BUFFER_PERCENT ?= 100
