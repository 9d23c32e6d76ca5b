$(eval $(call UNIT_TB,ingress_wr_arb,tb_ingress_wr_arb,dv/unit/ingress_wr_arb/tb.f))
