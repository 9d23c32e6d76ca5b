yosys -import

# macro and cell ports only; their models are not parsed
read_verilog -lib syn/asap7_blackboxes.v

read_slang -f rtl/tcn_hdr_syn.f --top tcn_hdr_top
yosys hierarchy -check -top tcn_hdr_top
yosys proc

# clock gating uses the platform cell, so the synthesis build holds no latch at all
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u

yosys check -assert
yosys stat -width
