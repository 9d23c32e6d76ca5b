dv/gls/tcn_gls_apb_host.sv
dv/gls/tcn_gls_stream_source.sv
dv/gls/tcn_gls_axi_memory.sv
dv/gls/tb_gls.sv
