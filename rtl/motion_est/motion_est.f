rtl/motion_est/tcn_me_pkg.sv
rtl/motion_est/tcn_me_compare.sv
rtl/motion_est/tcn_me_sad.sv
rtl/motion_est/tcn_me_reader.sv
rtl/motion_est/tcn_me_search.sv
rtl/motion_est/tcn_me_vectors.sv
rtl/motion_est/tcn_me_sched.sv
rtl/motion_est/tcn_motion_est.sv
