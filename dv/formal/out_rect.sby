[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcn_out_rect_formal tcn_pkg.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_rect.sv tcn_out_rect_formal.sv
prep -top tcn_out_rect_formal
flatten
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/out_write/tcn_out_beat_fifo.sv
../../rtl/out_write/tcn_out_rect.sv
tcn_out_rect_formal.sv
