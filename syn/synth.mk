FLOW_HOME ?= /opt/orfs/flow
SYNTH_WORK = $(abspath $(BUILD)/synth)
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK) NUM_CORES=2 RESET_UNTIMED=1

.PHONY: synth
synth:
	@mkdir -p $(SYNTH_WORK)
	$(SYNTH_FLOW) synth
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing > $(SYNTH_WORK)/timing.log 2>&1 || (tail -30 $(SYNTH_WORK)/timing.log; exit 1)
	@awk 'NF == 0 { blank++ } blank == 3 { exit } { print }' $(SYNTH_WORK)/timing.rpt
	@tail -1 $(SYNTH_WORK)/area.rpt
