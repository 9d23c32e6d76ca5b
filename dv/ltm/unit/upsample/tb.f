rtl/pkg/tcn_pkg.sv
rtl/lib/tcn_recip_table.sv
rtl/ltm/tcn_ltm_pkg.sv
rtl/ltm/tcn_ltm_divide.sv
rtl/ltm/tcn_ltm_upsample.sv
dv/ltm/checkers/tcn_ltm_upsample_checker.sv
dv/ltm/unit/upsample/tb_ltm_upsample.sv
dv/ltm/unit/upsample/tb_ltm_env_dpi.c
