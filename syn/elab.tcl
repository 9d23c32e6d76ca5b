yosys -import

# macro and cell ports only; their models are not parsed
read_verilog -lib syn/asap7_blackboxes.v

set file_list $::env(ELAB_F)
set top $::env(ELAB_TOP)
read_slang -f $file_list --top $top
yosys hierarchy -check -top $top
yosys proc

# clock gating uses the platform cell, so the synthesis build holds no latch at all
yosys select -assert-none t:\$dlatch t:\$adlatch %u t:\$dlatchsr %u

yosys check -assert
yosys stat -width
