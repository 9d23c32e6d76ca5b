[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcn_out_beat_fifo_formal tcn_fifo.sv tcn_sram_1r1w.sv tcn_out_beat_fifo.sv tcn_out_beat_fifo_formal.sv
prep -top tcn_out_beat_fifo_formal
flatten
cover: chformal -assert -remove
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/out_write/tcn_out_beat_fifo.sv
tcn_out_beat_fifo_formal.sv
