FORMAL_DIR := dv/formal
FORMAL_OUT := $(abspath $(BUILD))/formal

# proof name and sby task, one entry per run, the longest first for -j4
FORMAL_RUNS_hdr := \
  job_queue:prove out_axi_wr:prove fetch_axi_rd:prove out_rect:bmc \
  fetch_sched:prove out_axi_wr:cover_beats fetch_sched:cover out_axi_wr:cover_ids \
  fetch_axi_rd:cover out_axi_wr:cover job_queue:cover out_rect:cover \
  out_beat_fifo:prove out_beat_fifo:cover

FORMAL_RUNS_ltm := \
  ltm_rd:prove ltm_ctrl:cover ltm_rd:cover ltm_ctrl_queue:prove ltm_ctrl:prove \
  ltm_ctrl_queue:cover

FORMAL_RUNS := $(foreach block,$(BLOCK),$(FORMAL_RUNS_$(block)))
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
