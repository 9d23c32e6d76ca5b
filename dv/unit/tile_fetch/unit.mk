$(eval $(call UNIT_TB,tile_fetch,tb_tile_fetch,dv/unit/tile_fetch/tb.f))
