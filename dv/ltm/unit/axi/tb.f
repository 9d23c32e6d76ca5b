rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_rd_addr.sv
rtl/ltm/tcn_ltm_rd.sv
rtl/ltm/tcn_ltm_wr_stage.sv
rtl/ltm/tcn_ltm_wr.sv
dv/ltm/checkers/tcn_ltm_rd_checker.sv
dv/ltm/checkers/tcn_ltm_wr_checker.sv
dv/ltm/unit/axi/tb_ltm_axi.sv
