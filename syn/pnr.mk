include $(dir $(lastword $(MAKEFILE_LIST)))parts.mk
-include $(dir $(lastword $(MAKEFILE_LIST)))ltm_parts.mk

# Two runs of two threads fit the 8-core, 24 GB build machine, because detailed routing of a
# part of 15,000 to 35,000 cells peaks at 6.5 to 10 GB. A part above
# PNR_ALONE_CELLS after synthesis runs alone.
PNR_JOBS ?= 2
PNR_CORES ?= 2
PNR_ALONE_CELLS ?= 40000
PNR_FREE_GB ?= 8
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$(PART) PART=$(PART) \
  NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-synth pnr-report

ifeq ($(PART),)
pnr:
	$(PYTHON) syn/pnr_run.py --work $(PNR_WORK) --jobs $(PNR_JOBS) --cores $(PNR_CORES) \
	  --alone-cells $(PNR_ALONE_CELLS) --free-gb $(PNR_FREE_GB) --make $(MAKE) \
	  --table "$(PYTHON) syn/pnr_table.py $(PNR_WORK)" $(PNR_PARTS) $(LTM_PNR_PARTS)
else
pnr-synth:
	@mkdir -p $(PNR_WORK)/$(PART)
	$(PNR_FLOW) synth > $(PNR_WORK)/$(PART)/synth.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/synth.log; exit 1)

pnr:
	@mkdir -p $(PNR_WORK)/$(PART) && rm -f $(PNR_WORK)/$(PART)/pnr.rpt
	/usr/bin/time -v -o $(PNR_WORK)/$(PART)/time.txt $(PNR_FLOW) finish > $(PNR_WORK)/$(PART)/flow.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/flow.log; exit 1)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report > $(PNR_WORK)/$(PART)/report.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/report.log; exit 1)
	$(PYTHON) syn/pnr_table.py $(PNR_WORK) $(PART)
endif

# table of every part run so far
pnr-report:
	$(PYTHON) syn/pnr_table.py $(PNR_WORK)
