$(eval $(call UNIT_TB,ltm_recon,tb_ltm_recon,dv/ltm/unit/recon/tb.f))

# cases from the bit-exact model, drawn again for every seed
.PHONY: cases-ltm_recon
cases-ltm_recon:
	@mkdir -p $(BUILD)/ltm_recon
	$(PYTHON) dv/ltm/unit/recon/gen_cases.py --seed $(SEED) --out $(BUILD)/ltm_recon/cases

test-ltm_recon: cases-ltm_recon
test-ltm_recon: export LTM_RECON_CASES := $(BUILD)/ltm_recon/cases
