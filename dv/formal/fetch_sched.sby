[tasks]
prove_96x70
prove_66x64
cover

[options]
prove_96x70: mode prove
prove_96x70: depth 6
prove_66x64: mode prove
prove_66x64: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc bitwuzla

[script]
prove_96x70: read_slang --top tcn_fetch_sched_formal -G WIDTH=96 -G HEIGHT=70 -G FRAMES=2 -G REF=1 tcn_pkg.sv tcn_fifo.sv tcn_fetch_pkg.sv tcn_fetch_sched.sv tcn_fetch_sched_formal.sv
prove_66x64: read_slang --top tcn_fetch_sched_formal -G WIDTH=66 -G HEIGHT=64 -G FRAMES=3 -G REF=2 tcn_pkg.sv tcn_fifo.sv tcn_fetch_pkg.sv tcn_fetch_sched.sv tcn_fetch_sched_formal.sv
cover: read_slang --top tcn_fetch_sched_formal tcn_pkg.sv tcn_fifo.sv tcn_fetch_pkg.sv tcn_fetch_sched.sv tcn_fetch_sched_formal.sv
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
