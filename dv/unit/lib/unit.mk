$(eval $(call UNIT_TB,lib,tb_lib,dv/unit/lib/tb.f))
