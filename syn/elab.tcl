yosys -import

set flow $::env(FLOW_HOME)/platforms/asap7/verilog
foreach macro {fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64} {
  read_verilog -lib $flow/$macro.v
}
read_verilog -lib $flow/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v

read_slang -f rtl/tcn_hdr_syn.f --top tcn_hdr_top
hierarchy -check -top tcn_hdr_top
proc

# the clock-gate wrapper is the only place allowed to hold a latch
select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u tcn_clock_gate/* %d

check -assert
