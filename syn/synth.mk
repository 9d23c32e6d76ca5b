FLOW_HOME ?= /opt/orfs/flow
SYNTH_WORK = $(abspath $(BUILD)/synth)
SYNTH_LTM_WORK = $(abspath $(BUILD)/synth_ltm)

# $(1) work folder, $(2) block top
synth_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(1) TCN_BLOCK_TOP=$(2) NUM_CORES=2 \
  RESET_UNTIMED=1
SYNTH_FLOW = $(call synth_flow,$(SYNTH_WORK),$(TOP))
SYNTH_LTM_FLOW = $(call synth_flow,$(SYNTH_LTM_WORK),$(LTM_TOP))

# $(1) work folder, $(2) flow
define synth_block
	@mkdir -p $(1)
	$(2) synth
	$(2) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing > $(1)/timing.log 2>&1 || (tail -30 $(1)/timing.log; exit 1)
	@awk 'NF == 0 { blank++ } blank == 3 { exit } { print }' $(1)/timing.rpt
	@tail -1 $(1)/area.rpt
	@awk '$$1 == "worst" && $$2 == "slack" { found = 1; negative = $$3 < 0 } \
	  END { exit !found || negative }' $(1)/timing.rpt || (echo "setup slack below 0 ps or missing in $(1)/timing.rpt"; exit 1)
endef

.PHONY: synth synth-hdr synth-ltm

# both blocks, the second even when the first fails
synth:
	@status=0; for block in hdr ltm; do $(MAKE) --no-print-directory synth-$$block || status=1; done; exit $$status

synth-hdr:
	$(call synth_block,$(SYNTH_WORK),$(SYNTH_FLOW))

synth-ltm:
	$(call synth_block,$(SYNTH_LTM_WORK),$(SYNTH_LTM_FLOW))
