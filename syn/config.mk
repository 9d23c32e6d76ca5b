export PLATFORM    = asap7
export DESIGN_NAME = tcn_hdr_top

TCN_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# file list, following nested -f entries
tcn_files = $(if $(1),$(foreach entry,$(shell sed 's/^-f  */@/' $(TCN_ROOT)/$(1)),$(if $(filter @%,$(entry)),$(call tcn_files,$(entry:@%=%)),$(TCN_ROOT)/$(entry))))

export VERILOG_FILES := $(call tcn_files,rtl/tcn_hdr_syn.f)
export SDC_FILE      = $(TCN_ROOT)/syn/constraints.sdc

# front end
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# The job queue descriptors (4 x 2002) and two ingress FIFOs (32 x 145, 32 x 143) are flop
# arrays above the flow default of 4096 bits. They are kept as flops, and the limit is
# raised to cover the largest of them.
export SYNTH_MEMORY_MAX_BITS = 8192

# macros behind the RAM wrappers
TCN_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64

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
