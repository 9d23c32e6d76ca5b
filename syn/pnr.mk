# layout parts, in run order
PNR_PARTS = tcn_job_ctrl tcn_out_write tcn_tile_fetch tcn_ingress tcn_motion_est

PNR_CORES ?= 4
PNR_WORK = $(abspath $(BUILD)/pnr)
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(PNR_WORK)/$(PART) PART=$(PART) \
  NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-report

ifeq ($(PART),)
pnr:
	@for part in $(PNR_PARTS); do $(MAKE) --no-print-directory pnr PART=$$part || exit 1; done
else
pnr:
	@mkdir -p $(PNR_WORK)/$(PART)
	/usr/bin/time -v -o $(PNR_WORK)/$(PART)/time.txt $(PNR_FLOW) finish > $(PNR_WORK)/$(PART)/flow.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/flow.log; exit 1)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report > $(PNR_WORK)/$(PART)/report.log 2>&1 || (tail -30 $(PNR_WORK)/$(PART)/report.log; exit 1)
	$(PYTHON) syn/pnr_table.py $(PNR_WORK) $(PART)
endif

# table of every part run so far
pnr-report:
	$(PYTHON) syn/pnr_table.py $(PNR_WORK)
