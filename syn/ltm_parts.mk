# tone-mapping engine layout parts
LTM_PNR_PARTS = \
  tcn_ltm_divide tcn_ltm_hist tcn_ltm_luma_g0 tcn_ltm_apply_ring tcn_ltm_recon_write \
  tcn_ltm_pyramid_level tcn_ltm_ctrl_validate

# own logic of the unit tops. the upsample is used in both the reconstruction and the apply
# unit and is too large for one run, so its own logic is a glue part with the divider boxed.
LTM_PNR_PARTS += \
  tcn_ltm_ctrl_glue tcn_ltm_rd_glue tcn_ltm_luma_glue tcn_ltm_pyramid_glue tcn_ltm_recon_glue \
  tcn_ltm_apply_glue tcn_ltm_wr_glue tcn_ltm_upsample_glue

# own logic of the block top
LTM_PNR_PARTS += \
  tcn_ltm_top_glue
