$(eval $(call UNIT_TB,merge,tb_merge,dv/unit/merge/tb.f))
