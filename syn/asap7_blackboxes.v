// port lists of the ASAP7 platform macros and cells that the wrappers use,
// taken from their Liberty views; the platform's Verilog models are not read
(* blackbox *)
module fakeram7_2048x39 (
  output [38:0] rd_out,
  input  [10:0] addr_in,
  input         we_in,
  input  [38:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x256 (
  output [255:0] rd_out,
  input  [7:0]  addr_in,
  input         we_in,
  input  [255:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x256 (
  output [255:0] rd_out,
  input  [5:0]  addr_in,
  input         we_in,
  input  [255:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x32 (
  output [31:0] rd_out,
  input  [7:0]  addr_in,
  input         we_in,
  input  [31:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_256x34 (
  output [33:0] rd_out,
  input  [7:0]  addr_in,
  input         we_in,
  input  [33:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_128x64 (
  output [63:0] rd_out,
  input  [6:0]  addr_in,
  input         we_in,
  input  [63:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x21 (
  output [20:0] rd_out,
  input  [5:0]  addr_in,
  input         we_in,
  input  [20:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x25 (
  output [24:0] rd_out,
  input  [5:0]  addr_in,
  input         we_in,
  input  [24:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram7_64x28 (
  output [27:0] rd_out,
  input  [5:0]  addr_in,
  input         we_in,
  input  [27:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram_256x128 (
  output [127:0]rd_out,
  input  [7:0]  addr_in,
  input         we_in,
  input  [127:0]wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram_256x64 (
  output [63:0] rd_out,
  input  [7:0]  addr_in,
  input         we_in,
  input  [63:0] wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeram_512x8 (
  output [7:0]  rd_out,
  input  [8:0]  addr_in,
  input         we_in,
  input  [7:0]  wd_in,
  input         clk,
  input         ce_in
);
endmodule

(* blackbox *)
module fakeregfile_128x64 (
  output [63:0] rdata_out,
  input  [6:0]  raddr_in,
  input         ren_in,
  input  [63:0] wdata_in,
  input  [6:0]  waddr_in,
  input         wen_in,
  input  [63:0] wmask_in,
  input         rclk,
  input         wclk
);
endmodule

(* blackbox *)
module fakeregfile_64x64 (
  output [63:0] rdata_out,
  input  [5:0]  raddr_in,
  input         ren_in,
  input  [63:0] wdata_in,
  input  [5:0]  waddr_in,
  input         wen_in,
  input  [63:0] wmask_in,
  input         rclk,
  input         wclk
);
endmodule

(* blackbox *)
module fakeregfile_32x46 (
  output [45:0] rdata_out,
  input  [4:0]  raddr_in,
  input         ren_in,
  input  [45:0] wdata_in,
  input  [4:0]  waddr_in,
  input         wen_in,
  input  [45:0] wmask_in,
  input         rclk,
  input         wclk
);
endmodule

(* blackbox *)
module ICGx1_ASAP7_75t_R (
  input  CLK,
  input  ENA,
  input  SE,
  output GCLK
);
endmodule
