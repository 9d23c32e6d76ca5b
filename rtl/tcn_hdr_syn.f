rtl/pkg/tcn_pkg.sv
-f rtl/lib/lib_syn.f
-f rtl/job_ctrl/job_ctrl.f
-f rtl/ingress/ingress.f
-f rtl/tile_fetch/tile_fetch.f
-f rtl/merge/merge.f
-f rtl/out_write/out_write.f
-f rtl/motion_est/motion_est.f
-f rtl/denoise/denoise.f
rtl/top/tcn_hdr_top.sv
