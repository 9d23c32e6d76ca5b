$(eval $(call UNIT_TB,ltm_apply,tb_ltm_apply,dv/ltm/unit/apply/tb.f))

# cases from the bit-exact model, drawn again for every seed
.PHONY: cases-ltm_apply
cases-ltm_apply:
	@mkdir -p $(BUILD)/ltm_apply
	$(PYTHON) dv/ltm/unit/apply/gen_cases.py --seed $(SEED) --out $(BUILD)/ltm_apply/cases

test-ltm_apply: cases-ltm_apply
test-ltm_apply: export LTM_APPLY_CASES := $(BUILD)/ltm_apply/cases
