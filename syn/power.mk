STA ?= sta
POWER_WORK = $(abspath $(BUILD)/power)
POWER_CASE = dv/tests/cases/power_video.json
POWER_SCOPE = tb_top.u_dut
POWER_NETLIST = $(SYNTH_WORK)/results/asap7/$(TOP)/base/1_2_yosys.v

# limit on idle gap over active dynamic power, and the frame the energy is scaled to
POWER_GAP_LIMIT = 0.10
POWER_TARGET_PIXELS = 8294400

.PHONY: power build-power-sim

# The traced build dumps the block only, so the memory model's arrays stay out of the VCD.
build-power-sim:
	@mkdir -p $(POWER_WORK)/sim
	@printf '`verilator_config\ntracing_off -scope "tb_top"\ntracing_on -scope "tb_top.u_dut*"\n' > $(POWER_WORK)/trace.vlt
	$(VERILATOR) $(VSIM_FLAGS) --trace --trace-max-array 65536 --trace-max-width 65536 --top-module tb_top $(POWER_WORK)/trace.vlt -f $(SIM_F) -f dv/tb/tb.f --Mdir $(POWER_WORK)/sim -o Vtb_top > $(POWER_WORK)/sim/build.log 2>&1 || (tail -40 $(POWER_WORK)/sim/build.log; exit 1)

# the netlist of the last make synth is reused
$(POWER_NETLIST):
	$(MAKE) --no-print-directory synth-hdr

power: build-power-sim $(POWER_NETLIST)
	rm -rf $(POWER_WORK)/case && mkdir -p $(POWER_WORK)/case
	$(PYTHON) dv/model/gen_case.py $(POWER_CASE) $(POWER_WORK)/case
	$(POWER_WORK)/sim/Vtb_top +case=$(POWER_WORK)/case +verilator+rand+reset+2 +verilator+seed+$(SEED) +vcd=$(POWER_WORK)/case/sim.vcd > $(POWER_WORK)/sim.log 2>&1 || (tail -20 $(POWER_WORK)/sim.log; exit 1)
	$(PYTHON) dv/model/check_case.py $(POWER_WORK)/case
	POWER_LIBS="$$($(SYNTH_FLOW) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	POWER_NETLIST=$(POWER_NETLIST) POWER_SDC=$(basename $(POWER_NETLIST)).sdc POWER_TOP=$(TOP) \
	POWER_WORK=$(POWER_WORK) POWER_SCOPE=$(POWER_SCOPE) POWER_VCD=$(POWER_WORK)/case/sim.vcd \
	POWER_RESULTS=$(POWER_WORK)/case/results.txt POWER_GAP_LIMIT=$(POWER_GAP_LIMIT) \
	POWER_TARGET_PIXELS=$(POWER_TARGET_PIXELS) \
	$(STA) -no_init -no_splash -exit syn/power.tcl 2>&1 | tee $(POWER_WORK)/power.log; exit $${PIPESTATUS[0]}
