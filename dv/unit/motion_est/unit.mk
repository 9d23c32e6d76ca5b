$(eval $(call UNIT_TB,motion_est,tb_motion_est,dv/unit/motion_est/tb.f))
