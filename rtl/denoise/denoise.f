rtl/denoise/tcn_dn_pkg.sv
rtl/denoise/tcn_dn_seq.sv
rtl/denoise/tcn_dn_ram.sv
rtl/denoise/tcn_dn_row_port.sv
rtl/denoise/tcn_dn_store.sv
rtl/denoise/tcn_dn_window.sv
rtl/denoise/tcn_dn_threshold.sv
rtl/denoise/tcn_dn_filter.sv
rtl/denoise/tcn_denoise.sv
