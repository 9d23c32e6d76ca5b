# layout parts, one per line, largest first
PNR_PARTS = \
  tcn_job_queue \
  tcn_merge_drain \
  tcn_me_reader \
  tcn_fetch_window \
  tcn_ingress_pyramid \
  tcn_merge_weight \
  tcn_dn_window \
  tcn_me_search \
  tcn_merge_window \
  tcn_ingress_defect \
  tcn_dn_store \
  tcn_fetch_axi_rd \
  tcn_dn_threshold \
  tcn_fetch_sched \
  tcn_dn_filter \
  tcn_me_sched \
  tcn_merge_accum \
  tcn_ingress_pack \
  tcn_merge_stats \
  tcn_merge_pass

# own logic of the unit tops
PNR_PARTS += \
  tcn_out_write_glue \
  tcn_job_ctrl_glue \
  tcn_merge_glue \
  tcn_denoise_glue \
  tcn_ingress_glue \
  tcn_tile_fetch_glue \
  tcn_motion_est_glue

# own logic of the block top
PNR_PARTS += \
  tcn_hdr_top_glue
