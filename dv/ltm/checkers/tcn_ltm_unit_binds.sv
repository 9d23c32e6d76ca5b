bind tcn_ltm_luma tcn_ltm_luma_checker u_checker (.*);

bind tcn_ltm_pyramid tcn_ltm_pyramid_checker u_checker (.*);

bind tcn_ltm_pyramid_level tcn_ltm_pyramid_level_checker #(
    .MAX_OUT_WIDTH(MAX_OUT_WIDTH)
) u_checker (.*);

bind tcn_ltm_pyramid_writer tcn_ltm_pyramid_writer_checker u_checker (.*);

bind tcn_ltm_recon tcn_ltm_recon_checker u_checker (.*);

bind tcn_ltm_upsample tcn_ltm_upsample_checker u_checker (.*);

bind tcn_ltm_apply tcn_ltm_apply_checker u_checker (.*);

bind tcn_ltm_apply_ring tcn_ltm_apply_ring_checker u_checker (.*);
