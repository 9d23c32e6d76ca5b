FORMAL_DIR := dv/formal
FORMAL_OUT := $(abspath $(BUILD))/formal

# proof name and sby task, one entry per run
FORMAL_RUNS := \
  job_queue:prove job_queue:cover \
  out_axi_wr:bmc out_axi_wr:cover \
  out_rect:bmc out_rect:cover \
  fetch_axi_rd:bmc fetch_axi_rd:cover \
  fetch_sched:prove fetch_sched:cover

FORMAL_TARGETS := $(addprefix formal-,$(subst :,-,$(FORMAL_RUNS)))

.PHONY: formal $(FORMAL_TARGETS)

formal: $(FORMAL_TARGETS)
	@echo "formal: $(words $(FORMAL_TARGETS)) runs passed"

# sby exits non-zero on a failed, undecided or broken run
$(FORMAL_TARGETS): formal-%:
	@mkdir -p $(FORMAL_OUT)
	cd $(FORMAL_DIR) && TMPDIR=/tmp sby -f -d $(FORMAL_OUT)/$* \
	  $(firstword $(subst -, ,$*)).sby $(lastword $(subst -, ,$*)) > $(FORMAL_OUT)/$*.log 2>&1 \
	  || (tail -20 $(FORMAL_OUT)/$*.log; exit 1)
	@grep -h "DONE" $(FORMAL_OUT)/$*.log
