$(eval $(call UNIT_TB,normalizer,tb_normalizer,dv/unit/normalizer/tb.f))
