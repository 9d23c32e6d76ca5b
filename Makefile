SHELL := /bin/bash
BUILD ?= build
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
SEED ?= 1
JOBS ?= 4
export TMPDIR := /tmp

# Verilator's makefiles compile through ccache where it is installed.
CCACHE := $(shell command -v ccache)
export OBJCACHE ?= $(if $(CCACHE),ccache)

TOP := tcn_hdr_top
SIM_F := rtl/tcn_hdr_sim.f
SYN_F := rtl/tcn_hdr_syn.f
LTM_TOP := tcn_ltm_top
LTM_SIM_F := rtl/tcn_ltm_sim.f
LTM_SYN_F := rtl/tcn_ltm_syn.f
SYN_LIBS := syn/asap7_blackboxes.v

# hdr, ltm or both
BLOCK ?= hdr ltm

VSIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O2 -j $(JOBS)

UNIT_TESTS :=

# $(1) test name, $(2) testbench top, $(3) file list
define UNIT_TB
.PHONY: test-$(1) build-$(1)
build-$(1):
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VSIM_FLAGS) --top-module $(2) -f $(3) --Mdir $(BUILD)/$(1) -o V$(2) > $(BUILD)/$(1)/build.log 2>&1 || (tail -40 $(BUILD)/$(1)/build.log; exit 1)
test-$(1): build-$(1)
	$(BUILD)/$(1)/V$(2) +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)
UNIT_TESTS += $(1)
endef

include $(wildcard dv/unit/*/unit.mk)
include $(wildcard dv/ltm/unit/*/unit.mk)

.PHONY: all lint lint-hdr lint-ltm lint-sim lint-syn elab elab-hdr elab-ltm test build-top \
  build-ltm-top test-top mutants mutants-check mutants-draw model-test

all: lint test elab

# lint
lint: $(addprefix lint-,$(BLOCK))

lint-hdr: lint-sim lint-syn

lint-sim:
	$(VERILATOR) --lint-only -Wall rtl/tcn_lint.vlt -f $(SIM_F) --top-module $(TOP)
	$(SLANG) -q -f $(SIM_F) --top $(TOP)

lint-syn:
	$(VERILATOR) --lint-only -Wall rtl/tcn_lint.vlt -f $(SYN_F) $(addprefix -v ,$(SYN_LIBS)) --top-module $(TOP)
	$(SLANG) -q -f $(SYN_F) $(addprefix -v ,$(SYN_LIBS)) --top $(TOP)

lint-ltm:
	$(VERILATOR) --lint-only -Wall rtl/tcn_lint.vlt rtl/ltm/tcn_ltm_lint.vlt -f $(LTM_SIM_F) --top-module $(LTM_TOP)
	$(SLANG) -q -f $(LTM_SIM_F) --top $(LTM_TOP)
	$(VERILATOR) --lint-only -Wall rtl/tcn_lint.vlt rtl/ltm/tcn_ltm_lint.vlt -f $(LTM_SYN_F) $(addprefix -v ,$(SYN_LIBS)) --top-module $(LTM_TOP)
	$(SLANG) -q -f $(LTM_SYN_F) $(addprefix -v ,$(SYN_LIBS)) --top $(LTM_TOP)

# elaboration checks
elab: $(addprefix elab-,$(BLOCK))

elab-hdr:
	@mkdir -p $(BUILD)/elab
	ELAB_F=$(SYN_F) ELAB_TOP=$(TOP) $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

elab-ltm:
	@mkdir -p $(BUILD)/elab
	ELAB_F=$(LTM_SYN_F) ELAB_TOP=$(LTM_TOP) $(YOSYS) -q -l $(BUILD)/elab/yosys_ltm.log -c syn/elab.tcl

# tests
build-top:
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_top -f $(SIM_F) -f dv/tb/tb.f --Mdir $(BUILD)/top -o Vtb_top > $(BUILD)/top/build.log 2>&1 || (tail -40 $(BUILD)/top/build.log; exit 1)

build-ltm-top:
	@mkdir -p $(BUILD)/ltm_top
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_ltm_top -f $(LTM_SIM_F) -f dv/ltm/tb/tb.f --Mdir $(BUILD)/ltm_top -o Vtb_ltm_top > $(BUILD)/ltm_top/build.log 2>&1 || (tail -40 $(BUILD)/ltm_top/build.log; exit 1)

model-test:
	$(PYTHON) dv/model/test_model.py
	$(PYTHON) scripts/test_run_tests.py

# With coverage among the goals, the suite runs once from the coverage builds
# and serves both, so make test only reports its results.
ifneq ($(filter coverage,$(MAKECMDGOALS)),)
test: suite
	$(PYTHON) scripts/run_tests.py --report $(SUITE_RESULTS)
else
test:
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --seed $(SEED)
endif

test-top:
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --only top --jobs $(JOBS) --seed $(SEED)

# mutants
mutants-draw:
	$(PYTHON) scripts/mutants.py draw

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS) --work $(BUILD)/mutants --suite $(SUITE_RESULTS)

# the proof from reset must refute killed mutants, outside CI
mutants-check:
	$(PYTHON) scripts/mutants.py prove --check --jobs $(JOBS) --work $(BUILD)/mutants

# proofs of the bus, queue and tile-order properties
include dv/formal/formal.mk

# line and branch coverage of the RTL over the whole suite
include dv/coverage.mk

# synthesis and timing of the full design, outside the per-landing CI
include syn/synth.mk

# activity-based power of the synthesized netlist, outside CI
include syn/power.mk

# layout of the block in parts, outside CI
include syn/pnr.mk

# gate-level simulation of the synthesized netlist, outside CI
include dv/gls/gls.mk
