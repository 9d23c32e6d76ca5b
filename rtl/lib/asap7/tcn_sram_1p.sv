module tcn_sram_1p #(
    parameter  int unsigned DEPTH = 256,
    parameter  int unsigned WIDTH = 32,
    parameter  bit          MACRO = 1'b0,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // the flow refuses inferred memories above this size
  localparam int unsigned FlopBits = 4096;

  localparam bit UseFlops = !MACRO && (DEPTH * WIDTH <= FlopBits);

  localparam int unsigned Macro = tcn_sram_pkg::pick_macro(DEPTH, WIDTH, 1'b0);
  localparam int unsigned MacroDepth = tcn_sram_pkg::MACRO_LIST[Macro].depth;
  localparam int unsigned MacroWidth = tcn_sram_pkg::MACRO_LIST[Macro].width;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WideW = Cols * MacroWidth;

  if (UseFlops) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end

  end else begin : g_macros

    logic [MacroAddrW-1:0]            macro_addr;
    logic [      RowW-1:0]            row;
    logic [      RowW-1:0]            row_q;
    logic                             read_q;
    logic [     WideW-1:0]            wdata_wide;
    logic [      Rows-1:0][WideW-1:0] rdata_rows;
    logic [     WIDTH-1:0]            hold_q;

    // macro columns past WIDTH are padding
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     WideW-1:0]            rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_addr = MacroAddrW'(addr_i);
    assign wdata_wide = WideW'(wdata_i);

    if (Rows > 1) begin : g_row
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_single_row
      assign row = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic row_enable;
      logic row_clk;

      assign row_enable = req_i && (row == RowW'(r));

      // the macros draw power on every clock edge, enabled or not
      tcn_clock_gate u_row_gate (
          .clk_i    (clk_i),
          .en_i     (row_enable),
          .test_en_i(1'b0),
          .clk_o    (row_clk)
      );

      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_wide[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;

        case (Macro)
          0: begin : g_2048x39
            fakeram7_2048x39 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          1: begin : g_256x256
            fakeram7_256x256 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          2: begin : g_64x256
            fakeram7_64x256 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          3: begin : g_256x32
            fakeram7_256x32 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          4: begin : g_256x34
            fakeram7_256x34 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          5: begin : g_128x64
            fakeram7_128x64 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          6: begin : g_64x21
            fakeram7_64x21 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          7: begin : g_64x25
            fakeram7_64x25 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          8: begin : g_64x28
            fakeram7_64x28 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          9: begin : g_256x128
            fakeram_256x128 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          10: begin : g_256x64
            fakeram_256x64 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          default:
          begin : g_512x8
            fakeram_512x8 u_ram (
                .clk    (row_clk),
                .ce_in  (row_enable),
                .we_in  (we_i),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end

    // read data holds until the next read
    always_ff @(posedge clk_i) begin
      if (req_i || read_q) begin
        read_q <= req_i && !we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_i && !we_i) begin
        row_q <= row;
      end
    end

    // the macro output is not defined after a write or an idle cycle, so it is kept here
    always_ff @(posedge clk_i) begin
      if (read_q) begin
        hold_q <= rdata_wide[WIDTH-1:0];
      end
    end

    assign rdata_wide = rdata_rows[row_q];
    assign rdata_o    = read_q ? rdata_wide[WIDTH-1:0] : hold_q;

  end

endmodule
