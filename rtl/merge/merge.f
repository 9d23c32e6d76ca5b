rtl/merge/tcn_merge_pkg.sv
rtl/merge/tcn_merge_normalize.sv
rtl/merge/tcn_merge_weight.sv
rtl/merge/tcn_merge_window.sv
rtl/merge/tcn_merge_accum.sv
rtl/merge/tcn_merge_stats.sv
rtl/merge/tcn_merge_drain.sv
rtl/merge/tcn_merge_pass.sv
rtl/merge/tcn_merge.sv
