rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
-f rtl/motion_est/motion_est.f
dv/checkers/tcn_motion_est_checker.sv
dv/unit/motion_est/tb_motion_est.sv
