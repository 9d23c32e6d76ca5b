+define+TCN_RAM_MODEL=tcn_gls_ram
+define+TCN_REGFILE_MODEL=tcn_gls_regfile
dv/gls/tcn_gls_ram.sv
dv/gls/tcn_gls_regfile.sv
dv/unit/lib/tcn_macros.sv
