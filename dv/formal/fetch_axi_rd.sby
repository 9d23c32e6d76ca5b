[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcn_fetch_axi_rd_formal tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_fetch_pkg.sv tcn_fetch_axi_rd.sv tcn_fetch_axi_rd_formal.sv
prep -top tcn_fetch_axi_rd_formal
flatten
cover: chformal -assert -remove
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/tile_fetch/tcn_fetch_pkg.sv
../../rtl/tile_fetch/tcn_fetch_axi_rd.sv
tcn_fetch_axi_rd_formal.sv
