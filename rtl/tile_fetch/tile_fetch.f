rtl/tile_fetch/tcn_fetch_pkg.sv
rtl/tile_fetch/tcn_fetch_axi_rd.sv
rtl/tile_fetch/tcn_fetch_sched.sv
rtl/tile_fetch/tcn_fetch_window.sv
rtl/tile_fetch/tcn_tile_fetch.sv
