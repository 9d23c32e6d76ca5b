# layout parts, in any order
PNR_PARTS = \
  tcn_ingress_stream tcn_merge_accum tcn_fetch_axi_rd tcn_merge_weight tcn_dn_threshold \
  tcn_me_reader tcn_merge_drain tcn_dn_window tcn_dn_filter tcn_ingress_pyramid \
  tcn_job_queue tcn_me_search tcn_fetch_sched tcn_fetch_window tcn_me_sched \
  tcn_ingress_defect tcn_out_rect tcn_out_curve tcn_ingress_pack tcn_job_regs \
  tcn_out_axi_wr tcn_merge_stats tcn_job_validate tcn_merge_window tcn_out_stats \
  tcn_merge_pass tcn_dn_seq tcn_dn_store tcn_ingress_wr_arb

# own logic of the unit tops
PNR_PARTS += \
  tcn_job_ctrl_glue tcn_ingress_glue tcn_motion_est_glue tcn_tile_fetch_glue tcn_merge_glue \
  tcn_denoise_glue tcn_out_write_glue

# own logic of the block top
PNR_PARTS += \
  tcn_hdr_top_glue
