IVERILOG ?= iverilog
VVP ?= vvp
GLS_WORK = $(abspath $(BUILD)/gls)
GLS_NETLIST ?= $(SYNTH_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v
GLS_CASE ?= dv/gls/gls_merge.json
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
GLS_TIME = /usr/bin/time -v

# random to load the flops without a reset with random values before reset, x to leave them unknown
GLS_START ?= random
GLS_SEED ?= $(SEED)
# globs of flops without a reset that start at 0 in either mode, as if they had a reset
GLS_ZERO ?=
GLS_INIT_FLAGS = --seed $(GLS_SEED) $(foreach pattern,$(GLS_ZERO),--zero '$(pattern)')
ifeq ($(GLS_START),random)
GLS_INIT = $(GLS_WORK)/flop_init.sv
else ifneq ($(strip $(GLS_ZERO)),)
GLS_INIT = $(GLS_WORK)/flop_init.sv
GLS_INIT_FLAGS += --unknown
else
GLS_INIT =
endif
GLS_ROOTS = -s tb_gls $(if $(GLS_INIT),-s tcn_gls_flop_init)

.PHONY: gls gls-rtl

# wall time and peak memory of one step, from its /usr/bin/time -v report
gls_usage = awk -v step=$(1) '/Elapsed/ { wall = $$NF } /Maximum resident/ { kb = $$NF } END { printf "%s: %s wall, %.2f GB peak\n", step, wall, kb / 1048576 }' $(GLS_WORK)/$(1).time

gls:
	@test -f "$(GLS_NETLIST)" || { echo "gls: no netlist at $(GLS_NETLIST); run make synth or set GLS_NETLIST"; exit 1; }
	@test -n "$(wildcard $(GLS_CELL_DIR)/*RVT*.v)" || { echo "gls: no ASAP7 cell models in $(GLS_CELL_DIR)"; exit 1; }
	rm -rf $(GLS_WORK)/case && mkdir -p $(GLS_WORK)/case
	$(PYTHON) dv/model/gen_case.py $(GLS_CASE) $(GLS_WORK)/case
	$(if $(GLS_INIT),$(PYTHON) dv/gls/flop_init.py $(GLS_INIT_FLAGS) $(GLS_NETLIST) $(GLS_INIT))
	$(PYTHON) dv/gls/flop_delay.py $(GLS_NETLIST) $(GLS_WORK)/netlist.v
	$(GLS_TIME) -o $(GLS_WORK)/compile.time $(IVERILOG) -g2012 $(GLS_ROOTS) -o $(GLS_WORK)/tb_gls.vvp -f dv/gls/tb.f -f dv/gls/macros.f $(GLS_INIT) $(GLS_WORK)/netlist.v $(GLS_CELLS) > $(GLS_WORK)/compile.log 2>&1 || (tail -30 $(GLS_WORK)/compile.log; exit 1)
	@$(call gls_usage,compile)
	$(GLS_TIME) -o $(GLS_WORK)/sim.time $(VVP) -n $(GLS_WORK)/tb_gls.vvp +case=$(GLS_WORK)/case > $(GLS_WORK)/sim.log 2>&1 || (tail -30 $(GLS_WORK)/sim.log; exit 1)
	@$(call gls_usage,sim)
	@grep "^tb: PASS" $(GLS_WORK)/sim.log
	$(PYTHON) dv/model/check_case.py $(GLS_WORK)/case

# the same testbench and case on the RTL, as a check of the testbench
gls-rtl:
	@mkdir -p $(GLS_WORK)/rtl
	$(VERILATOR) $(VSIM_FLAGS) --top-module tb_gls -f $(SIM_F) -f dv/gls/tb.f --Mdir $(GLS_WORK)/rtl -o Vtb_gls > $(GLS_WORK)/rtl/build.log 2>&1 || (tail -40 $(GLS_WORK)/rtl/build.log; exit 1)
	rm -rf $(GLS_WORK)/rtl_case && mkdir -p $(GLS_WORK)/rtl_case
	$(PYTHON) dv/model/gen_case.py $(GLS_CASE) $(GLS_WORK)/rtl_case
	$(GLS_WORK)/rtl/Vtb_gls +case=$(GLS_WORK)/rtl_case +verilator+rand+reset+2 +verilator+seed+$(SEED)
	$(PYTHON) dv/model/check_case.py $(GLS_WORK)/rtl_case
