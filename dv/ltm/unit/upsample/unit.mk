$(eval $(call UNIT_TB,ltm_upsample,tb_ltm_upsample,dv/ltm/unit/upsample/tb.f))

# vectors from the bit-exact model, drawn again for every seed
.PHONY: vectors-ltm_upsample
vectors-ltm_upsample:
	@mkdir -p $(BUILD)/ltm_upsample
	$(PYTHON) dv/ltm/unit/upsample/gen_vectors.py --seed $(SEED) --out $(BUILD)/ltm_upsample/vectors.hex

test-ltm_upsample: vectors-ltm_upsample
test-ltm_upsample: export LTM_UPSAMPLE_VECTORS := $(BUILD)/ltm_upsample/vectors.hex
