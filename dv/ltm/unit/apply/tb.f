rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/lib/tcn_recip_table.sv
rtl/lib/sim/tcn_sram_1r1w.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_exp2_table.sv
rtl/ltm/tcn_ltm_divide.sv
rtl/ltm/tcn_ltm_upsample.sv
rtl/ltm/tcn_ltm_apply_pkg.sv
rtl/ltm/tcn_ltm_apply_ring.sv
rtl/ltm/tcn_ltm_apply_taps.sv
rtl/ltm/tcn_ltm_apply_gain.sv
rtl/ltm/tcn_ltm_apply_pack.sv
rtl/ltm/tcn_ltm_apply.sv
dv/ltm/checkers/tcn_ltm_apply_checker.sv
dv/ltm/checkers/tcn_ltm_apply_ring_checker.sv
dv/ltm/checkers/tcn_ltm_upsample_checker.sv
dv/ltm/unit/apply/tcn_ltm_apply_binds.sv
dv/ltm/unit/apply/tb_ltm_apply.sv
dv/ltm/unit/upsample/tb_ltm_env_dpi.c
