bind tcn_ltm_apply tcn_ltm_apply_checker u_checker (.*);

bind tcn_ltm_upsample tcn_ltm_upsample_checker u_checker (.*);

bind tcn_ltm_apply_ring tcn_ltm_apply_ring_checker u_checker (.*);
