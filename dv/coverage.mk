# line and branch coverage of the rtl and the cover points over the whole suite
COV_DIR := $(BUILD)/cov
COV_MIN ?= 90
COV_FLAGS := $(VSIM_FLAGS) --coverage-line --coverage-user
COV_UNITS := $(sort $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f)))))
SUITE_RESULTS := $(BUILD)/logs/suite.json

.PHONY: coverage suite cov-build cov-report cov-build-top $(addprefix cov-build-,$(COV_UNITS))

# With test among the goals the suite runs every test once, here, and make
# test reports from its results. Alone it runs only the instrumented tests.
ifneq ($(filter test,$(MAKECMDGOALS)),)
SUITE_SCOPE :=
else
SUITE_SCOPE := --covered-only
endif

coverage: suite
	$(COV_REPORT)

# runs
# Runs are cleared first so that a stale coverage.dat never enters the merge.
# A failing run keeps its coverage and is listed in the report, because the
# figure should describe the suite as it is, known failures included.
suite:
	rm -rf $(COV_DIR)/runs $(COV_DIR)/annotated $(SUITE_RESULTS)
	$(PYTHON) scripts/run_tests.py --build $(BUILD) --jobs $(JOBS) --seed $(SEED) \
	  --coverage $(COV_DIR) --record $(SUITE_RESULTS) $(SUITE_SCOPE)

# builds
cov-build: cov-build-top $(addprefix cov-build-,$(COV_UNITS))

cov-build-top:
	@mkdir -p $(COV_DIR)/top
	$(VERILATOR) $(COV_FLAGS) --top-module tb_top -f $(SIM_F) -f dv/tb/tb.f --Mdir $(COV_DIR)/top -o Vtb_top > $(COV_DIR)/top/build.log 2>&1 || (tail -40 $(COV_DIR)/top/build.log; exit 1)

$(addprefix cov-build-,$(COV_UNITS)): cov-build-%:
	@mkdir -p $(COV_DIR)/unit/$*
	$(VERILATOR) $(COV_FLAGS) --top-module tb_$* -f dv/unit/$*/tb.f --Mdir $(COV_DIR)/unit/$* -o Vtb_$* > $(COV_DIR)/unit/$*/build.log 2>&1 || (tail -40 $(COV_DIR)/unit/$*/build.log; exit 1)

# merge, annotate and report
COV_REPORT = $(PYTHON) scripts/coverage.py --dir $(COV_DIR) --waivers dv/coverage_waivers.txt --min $(COV_MIN) \
	  --cover-source dv/checkers/tcn_cover.sv --cover-waivers dv/cover_waivers.txt

cov-report:
	$(COV_REPORT)
