rtl/pkg/tcn_pkg.sv
rtl/ingress/tcn_ingress_pkg.sv
rtl/lib/tcn_fifo.sv
rtl/ingress/tcn_ingress_wr_arb.sv
dv/unit/ingress_wr_arb/tb_ingress_wr_arb.sv
