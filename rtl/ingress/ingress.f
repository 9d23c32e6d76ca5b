rtl/ingress/tcn_ingress_pkg.sv
rtl/ingress/tcn_pyramid_level.sv
rtl/ingress/tcn_pyramid_writer.sv
rtl/ingress/tcn_ingress_pyramid.sv
rtl/ingress/tcn_ingress_stream.sv
rtl/ingress/tcn_ingress_defect.sv
rtl/ingress/tcn_ingress_pack.sv
rtl/ingress/tcn_ingress_wr_arb.sv
rtl/ingress/tcn_ingress.sv
