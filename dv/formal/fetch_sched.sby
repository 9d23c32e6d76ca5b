[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcn_fetch_sched_formal tcn_pkg.sv tcn_fifo.sv tcn_fetch_pkg.sv tcn_fetch_sched.sv tcn_fetch_sched_formal.sv
hierarchy -top tcn_fetch_sched_formal
proc
flatten
cutpoint w:u_dut.need_read w:u_dut.req_done w:u_dut.window_room w:u_dut.row_room
prep -top tcn_fetch_sched_formal
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/tile_fetch/tcn_fetch_pkg.sv
../../rtl/tile_fetch/tcn_fetch_sched.sv
tcn_fetch_sched_formal.sv
