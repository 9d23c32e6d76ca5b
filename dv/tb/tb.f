dv/common/tcn_tb_pkg.sv
dv/common/tcn_axi_checker.sv
dv/checkers/tcn_axis_checker.sv
dv/checkers/tcn_apb_checker.sv
dv/checkers/tcn_cover.sv
dv/checkers/tcn_top_binds.sv
dv/checkers/tcn_job_ctrl_checker.sv
dv/checkers/tcn_gated_bank_checker.sv
dv/checkers/tcn_ingress_checker.sv
dv/checkers/tcn_ingress_line_checker.sv
dv/checkers/tcn_ingress_pyramid_checker.sv
dv/checkers/tcn_tile_fetch_checker.sv
dv/checkers/tcn_motion_est_checker.sv
dv/checkers/tcn_merge_checker.sv
dv/checkers/tcn_out_write_checker.sv
dv/checkers/tcn_denoise_checker.sv
dv/checkers/tcn_top_order_checker.sv
dv/checkers/tcn_idle_gate_checker.sv
dv/common/tcn_tb_axi_memory.sv
dv/tb/tcn_tb_pixel_source.sv
dv/common/tcn_tb_apb_host.sv
dv/tb/tb_top.sv
dv/tb/tcn_regs_dpi.c
