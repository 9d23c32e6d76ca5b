$(eval $(call UNIT_TB,denoise,tb_denoise,dv/unit/denoise/tb.f))
