rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/tcn_recip_table.sv
rtl/lib/sim/tcn_sram_1p.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_recon_pkg.sv
rtl/ltm/tcn_ltm_divide.sv
rtl/ltm/tcn_ltm_upsample.sv
rtl/ltm/tcn_ltm_recon_ingest.sv
rtl/ltm/tcn_ltm_recon_ring.sv
rtl/ltm/tcn_ltm_recon_feed.sv
rtl/ltm/tcn_ltm_recon_detail.sv
rtl/ltm/tcn_ltm_recon_write.sv
rtl/ltm/tcn_ltm_recon.sv
dv/ltm/checkers/tcn_ltm_upsample_checker.sv
dv/ltm/checkers/tcn_ltm_recon_checker.sv
dv/ltm/unit/recon/tb_ltm_recon.sv
dv/ltm/unit/upsample/tb_ltm_env_dpi.c
