dv/common/tcn_tb_pkg.sv
dv/ltm/tb/tcn_ltm_tb_pkg.sv
dv/common/tcn_axi_checker.sv
dv/ltm/checkers/tcn_ltm_top_checker.sv
dv/ltm/checkers/tcn_ltm_top_binds.sv
dv/ltm/checkers/tcn_ltm_ctrl_checker.sv
dv/ltm/checkers/tcn_ltm_rd_checker.sv
dv/ltm/checkers/tcn_ltm_wr_checker.sv
dv/ltm/checkers/tcn_ltm_luma_checker.sv
dv/ltm/checkers/tcn_ltm_pyramid_checker.sv
dv/ltm/checkers/tcn_ltm_recon_checker.sv
dv/ltm/checkers/tcn_ltm_upsample_checker.sv
dv/ltm/checkers/tcn_ltm_apply_checker.sv
dv/ltm/checkers/tcn_ltm_apply_ring_checker.sv
dv/ltm/checkers/tcn_ltm_unit_binds.sv
dv/common/tcn_tb_axi_memory.sv
dv/common/tcn_tb_apb_host.sv
dv/ltm/tb/tb_ltm_top.sv
