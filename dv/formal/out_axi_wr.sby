[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang --top tcn_out_axi_wr_formal tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_axi_wr.sv tcn_out_axi_wr_formal.sv
prep -top tcn_out_axi_wr_formal

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/out_write/tcn_out_beat_fifo.sv
../../rtl/out_write/tcn_out_axi_wr.sv
tcn_out_axi_wr_formal.sv
