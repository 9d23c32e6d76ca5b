$(eval $(call UNIT_TB,lib_sim,tb_lib_sim,dv/unit/lib_sim/tb.f))
