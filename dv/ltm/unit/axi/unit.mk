$(eval $(call UNIT_TB,ltm_axi,tb_ltm_axi,dv/ltm/unit/axi/tb.f))
