rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_apply_pkg.sv
rtl/ltm/tcn_ltm_recon_pkg.sv
rtl/ltm/tcn_ltm_log2_table.sv
rtl/ltm/tcn_ltm_exp2_table.sv
rtl/ltm/tcn_ltm_ctrl_regs.sv
rtl/ltm/tcn_ltm_ctrl_validate.sv
rtl/ltm/tcn_ltm_ctrl_queue.sv
rtl/ltm/tcn_ltm_ctrl_curves.sv
rtl/ltm/tcn_ltm_ctrl_seq.sv
rtl/ltm/tcn_ltm_ctrl.sv
rtl/ltm/tcn_ltm_rd_addr.sv
rtl/ltm/tcn_ltm_rd.sv
rtl/ltm/tcn_ltm_wr_stage.sv
rtl/ltm/tcn_ltm_wr.sv
rtl/ltm/tcn_ltm_luma_g0.sv
rtl/ltm/tcn_ltm_hist.sv
rtl/ltm/tcn_ltm_luma.sv
rtl/ltm/tcn_ltm_pyramid_level.sv
rtl/ltm/tcn_ltm_pyramid_writer.sv
rtl/ltm/tcn_ltm_pyramid.sv
rtl/ltm/tcn_ltm_divide.sv
rtl/ltm/tcn_ltm_upsample.sv
rtl/ltm/tcn_ltm_recon_ingest.sv
rtl/ltm/tcn_ltm_recon_ring.sv
rtl/ltm/tcn_ltm_recon_feed.sv
rtl/ltm/tcn_ltm_recon_detail.sv
rtl/ltm/tcn_ltm_recon_write.sv
rtl/ltm/tcn_ltm_recon.sv
rtl/ltm/tcn_ltm_apply_ring.sv
rtl/ltm/tcn_ltm_apply_taps.sv
rtl/ltm/tcn_ltm_apply_gain.sv
rtl/ltm/tcn_ltm_apply_pack.sv
rtl/ltm/tcn_ltm_apply.sv
rtl/ltm/tcn_ltm_top.sv
