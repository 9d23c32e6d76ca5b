include $(dir $(lastword $(MAKEFILE_LIST)))parts.mk

PNR_CORES ?= 4
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$(PART) PART=$(PART) \
  NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report

ifeq ($(PART),)
pnr:
	@failed=; for part in $(PNR_PARTS); do $(MAKE) --no-print-directory pnr PART=$$part || failed="$$failed $$part"; done; \
	  if [ -n "$$failed" ]; then echo "failed:$$failed"; exit 1; fi
else
pnr:
	@mkdir -p $(PNR_WORK)/$(PART) && rm -f $(PNR_WORK)/$(PART)/pnr.rpt
	/usr/bin/time -v -o $(PNR_WORK)/$(PART)/time.txt $(PNR_FLOW) finish > $(PNR_WORK)/$(PART)/flow.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/flow.log; exit 1)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report > $(PNR_WORK)/$(PART)/report.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/report.log; exit 1)
	$(PYTHON) syn/pnr_table.py $(PNR_WORK) $(PART)
endif

# table of every part run so far
pnr-report:
	$(PYTHON) syn/pnr_table.py $(PNR_WORK)
