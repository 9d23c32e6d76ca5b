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
read_slang --top tcn_job_queue_formal tcn_pkg.sv tcn_clock_gate_open.sv tcn_job_queue.sv tcn_job_queue_formal.sv
prep -top tcn_job_queue_formal
flatten
memory_map
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
tcn_clock_gate_open.sv
../../rtl/job_ctrl/tcn_job_queue.sv
tcn_job_queue_formal.sv
