$(eval $(call UNIT_TB,ltm_ctrl,tb_ltm_ctrl,dv/ltm/unit/ctrl/tb.f))
