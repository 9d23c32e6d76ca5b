$(eval $(call UNIT_TB,ltm_luma_pyramid,tb_ltm_luma_pyramid,dv/ltm/unit/luma_pyramid/tb.f))
