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
read_slang --top tcn_ltm_ctrl_queue_formal tcn_pkg.sv tcn_ltm_pkg.sv tcn_clock_gate.sv tcn_ltm_ctrl_queue.sv tcn_ltm_ctrl_queue_formal.sv
prep -top tcn_ltm_ctrl_queue_formal
flatten
# the entry and shadow flops have no enable besides their clock gate, so each gate becomes an enable on the ungated clock
simplemap t:$logic_and
formalff -declockgate
cover: chformal -assert -remove
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/ltm/tcn_ltm_pkg.sv
../../rtl/lib/sim/tcn_clock_gate.sv
../../rtl/ltm/tcn_ltm_ctrl_queue.sv
tcn_ltm_ctrl_queue_formal.sv
