rtl/pkg/tcn_pkg.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/lib/sim/tcn_clock_gate.sv
rtl/ltm/tcn_ltm_ctrl_regs.sv
rtl/ltm/tcn_ltm_ctrl_curves.sv
rtl/ltm/tcn_ltm_ctrl_validate.sv
rtl/ltm/tcn_ltm_ctrl_queue.sv
rtl/ltm/tcn_ltm_ctrl_seq.sv
rtl/ltm/tcn_ltm_ctrl.sv
dv/common/tcn_tb_apb_host.sv
dv/ltm/checkers/tcn_ltm_ctrl_checker.sv
dv/ltm/unit/ctrl/tb_ltm_ctrl.sv
