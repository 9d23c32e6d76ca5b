[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 30
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang --top tcn_job_queue_formal tcn_pkg.sv tcn_clock_gate.sv tcn_job_queue.sv tcn_job_queue_formal.sv
prep -top tcn_job_queue_formal
flatten
# the entry and shadow flops have no enable besides their clock gate, so each gate becomes an enable on the ungated clock
simplemap t:$logic_and
formalff -declockgate
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/lib/sim/tcn_clock_gate.sv
../../rtl/job_ctrl/tcn_job_queue.sv
tcn_job_queue_formal.sv
