dv/gls/tcn_gls_ram.sv
dv/gls/tcn_gls_regfile.sv
dv/gls/tcn_gls_macros.sv
