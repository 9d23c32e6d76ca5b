rtl/pkg/tcn_pkg.sv
-f rtl/lib/lib_sim.f
-f rtl/ltm/ltm.f
