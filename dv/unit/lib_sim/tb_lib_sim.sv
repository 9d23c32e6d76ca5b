module tb_lib_sim;

  tb_lib u_tb ();

endmodule
