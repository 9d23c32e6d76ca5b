# line and branch coverage of the rtl and the cover points over the whole suite
COV_DIR := $(BUILD)/cov
COV_MIN ?= 90
COV_FLAGS := $(VSIM_FLAGS) --coverage-line --coverage-user
COV_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
COV_UNITS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f)))))
COV_RUNS := $(addprefix $(COV_DIR)/runs/top_,$(COV_CASES)) \
  $(addprefix $(COV_DIR)/runs/unit_,$(COV_UNITS))

.PHONY: coverage cov-build cov-run cov-report cov-build-top $(addprefix cov-build-,$(COV_UNITS))

# Runs are cleared first so that a stale coverage.dat never enters the merge.
coverage:
	rm -rf $(COV_DIR)/runs $(COV_DIR)/annotated
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory cov-build
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory cov-run
	$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory cov-report

# builds
cov-build: cov-build-top $(addprefix cov-build-,$(COV_UNITS))

cov-build-top:
	@mkdir -p $(COV_DIR)/top
	$(VERILATOR) $(COV_FLAGS) --top-module tb_top -f $(SIM_F) -f dv/tb/tb.f --Mdir $(COV_DIR)/top -o Vtb_top > $(COV_DIR)/top/build.log 2>&1 || (tail -40 $(COV_DIR)/top/build.log; exit 1)

$(addprefix cov-build-,$(COV_UNITS)): cov-build-%:
	@mkdir -p $(COV_DIR)/unit/$*
	$(VERILATOR) $(COV_FLAGS) --top-module tb_$* -f dv/unit/$*/tb.f --Mdir $(COV_DIR)/unit/$* -o Vtb_$* > $(COV_DIR)/unit/$*/build.log 2>&1 || (tail -40 $(COV_DIR)/unit/$*/build.log; exit 1)

# runs
# A failing run keeps its coverage and is listed in the report, because the
# figure should describe the suite as it is, known failures included.
cov-run: $(COV_RUNS)

$(COV_DIR)/runs/top_%: dv/tests/cases/%.json
	@mkdir -p $(COV_DIR)/runs
	@rm -rf $(COV_DIR)/cases/$* && mkdir -p $(COV_DIR)/cases/$*
	@{ $(PYTHON) dv/model/gen_case.py $< $(COV_DIR)/cases/$* && \
	  $(COV_DIR)/top/Vtb_top +case=$(COV_DIR)/cases/$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +verilator+coverage+file+$(COV_DIR)/cases/$*/coverage.dat && \
	  $(PYTHON) dv/model/check_case.py $(COV_DIR)/cases/$* ; } > $(COV_DIR)/cases/$*/run.log 2>&1 \
	  && echo PASS > $@ || echo FAIL > $@
	@echo "$$(cat $@) top/$*"

$(COV_DIR)/runs/unit_%:
	@mkdir -p $(COV_DIR)/runs
	@rm -f $(COV_DIR)/unit/$*/coverage.dat
	@$(COV_DIR)/unit/$*/Vtb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED) \
	  +verilator+coverage+file+$(COV_DIR)/unit/$*/coverage.dat > $(COV_DIR)/unit/$*/run.log 2>&1 \
	  && echo PASS > $@ || echo FAIL > $@
	@echo "$$(cat $@) unit/$*"

# merge, annotate and report
cov-report:
	$(PYTHON) scripts/coverage.py --dir $(COV_DIR) --waivers dv/coverage_waivers.txt --min $(COV_MIN) \
	  --cover-source dv/checkers/tcn_cover.sv --cover-waivers dv/cover_waivers.txt
