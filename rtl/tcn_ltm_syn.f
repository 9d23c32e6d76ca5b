rtl/pkg/tcn_pkg.sv
-f rtl/lib/lib_syn.f
-f rtl/ltm/ltm.f
