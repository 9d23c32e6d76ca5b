[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 24
cover: vcd_sim on

[engines]
smtbmc bitwuzla

[script]
read_slang --top tcn_ltm_rd_formal tcn_pkg.sv tcn_ltm_pkg.sv tcn_clock_gate.sv tcn_fifo.sv tcn_sram_1r1w.sv tcn_ltm_rd_addr.sv tcn_ltm_rd.sv tcn_ltm_rd_formal.sv
prep -top tcn_ltm_rd_formal
flatten
# reorder bits that only carry zeros are dropped before the memories become flops
opt_clean
opt_mem
memory_map
opt_clean
# the assertion of the RAM model runs on the gated clock, so the harness states it on the
# ungated clock instead
chformal -remove w:u_dut.clk_gated %co:+[TRG] t:$check %i
# every flop of the unit is on the gated clock, so the gate becomes an enable on the ungated
# clock
simplemap t:$logic_and
formalff -declockgate
cover: chformal -assert -remove
opt
splitcells
opt_clean

[files]
../../rtl/pkg/tcn_pkg.sv
../../rtl/ltm/tcn_ltm_pkg.sv
../../rtl/lib/sim/tcn_clock_gate.sv
../../rtl/lib/tcn_fifo.sv
../../rtl/lib/sim/tcn_sram_1r1w.sv
../../rtl/ltm/tcn_ltm_rd_addr.sv
../../rtl/ltm/tcn_ltm_rd.sv
tcn_ltm_rd_formal.sv
