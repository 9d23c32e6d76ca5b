rtl/out_write/tcn_out_beat_fifo.sv
rtl/out_write/tcn_out_curve.sv
rtl/out_write/tcn_out_rect.sv
rtl/out_write/tcn_out_stats.sv
rtl/out_write/tcn_out_axi_wr.sv
rtl/out_write/tcn_out_write.sv
