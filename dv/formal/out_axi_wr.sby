[tasks]
prove
cover
cover_ids
cover_beats

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
cover: vcd_sim on
cover_ids: mode cover
cover_ids: depth 40
cover_ids: vcd_sim on
cover_beats: mode cover
cover_beats: depth 40
cover_beats: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
prove: read_slang --top tcn_out_axi_wr_formal tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_axi_wr.sv tcn_out_axi_wr_formal.sv
cover: read_slang --top tcn_out_axi_wr_formal tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_axi_wr.sv tcn_out_axi_wr_formal.sv
cover_ids: read_slang --top tcn_out_axi_wr_formal -G FLAT_OUT_BEATS=1 tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_axi_wr.sv tcn_out_axi_wr_formal.sv
cover_beats: read_slang --top tcn_out_axi_wr_formal -G FLAT_OUT_BEATS=16 tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_axi_wr.sv tcn_out_axi_wr_formal.sv
hierarchy -top tcn_out_axi_wr_formal
proc
flatten
prove: cutpoint w:u_dut.buffer_valid w:u_dut.buffer_beat
prep -top tcn_out_axi_wr_formal
cover: chformal -assert -remove
cover_ids: chformal -assert -remove
cover_beats: chformal -assert -remove
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/out_write/tcn_out_beat_fifo.sv
../../rtl/out_write/tcn_out_axi_wr.sv
tcn_out_axi_wr_formal.sv
