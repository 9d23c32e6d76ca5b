module tcn_sram_1r1w #(
    parameter  int unsigned DEPTH     = 256,
    parameter  int unsigned WIDTH     = 32,
    // write lanes of WIDTH / LANES bits, each with its own enable
    parameter  int unsigned LANES     = 1,
    // keep read data until the next read; without it the data is valid for one cycle
    parameter  bit          READ_HOLD = 1'b1,
    parameter  bit          MACRO     = 1'b0,
    localparam int unsigned AddrW     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned LaneW     = WIDTH / LANES
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [LANES-1:0] wlane_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // the flow refuses inferred memories above this size
  localparam int unsigned FlopBits = 4096;

  localparam bit UseFlops = !MACRO && (DEPTH * WIDTH <= FlopBits);

  localparam int unsigned Macro = tcn_sram_pkg::pick_macro(DEPTH, WIDTH, 1'b1);
  localparam int unsigned MacroDepth = tcn_sram_pkg::MACRO_LIST[Macro].depth;
  localparam int unsigned MacroWidth = tcn_sram_pkg::MACRO_LIST[Macro].width;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned WideW = Cols * MacroWidth;

  logic [WIDTH-1:0] wmask;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lanes
    assign wmask[lane*LaneW+:LaneW] = {LaneW{wlane_i[lane]}};
  end

  if (UseFlops) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= (mem_q[waddr_i] & ~wmask) | (wdata_i & wmask);
      end
    end

    // a read of the address being written returns the old word
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= mem_q[raddr_i];
      end
    end

  end else begin : g_macros

    logic [MacroAddrW-1:0]            macro_waddr;
    logic [MacroAddrW-1:0]            macro_raddr;
    logic [      RowW-1:0]            write_row;
    logic [      RowW-1:0]            read_row;
    logic [      RowW-1:0]            read_row_q;
    logic [     WideW-1:0]            wdata_wide;
    logic [     WideW-1:0]            wmask_wide;
    logic [      Rows-1:0][WideW-1:0] rdata_rows;

    // macro columns past WIDTH are padding
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     WideW-1:0]            rdata_wide;
    /* verilator lint_on UNUSEDSIGNAL */

    assign macro_waddr = MacroAddrW'(waddr_i);
    assign macro_raddr = MacroAddrW'(raddr_i);
    assign wdata_wide  = WideW'(wdata_i);
    assign wmask_wide  = WideW'(wmask);

    if (Rows > 1) begin : g_row
      assign write_row = RowW'(waddr_i >> MacroAddrW);
      assign read_row  = RowW'(raddr_i >> MacroAddrW);
    end else begin : g_single_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // pins are those of the liberty and LEF views. the platform's verilog model of this
    // macro lists one-port pins and must not be used to resolve it.
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic write_enable;
      logic read_enable;
      logic write_clk;
      logic read_clk;

      assign write_enable = we_i && (write_row == RowW'(r));
      assign read_enable  = re_i && (read_row == RowW'(r));

      // the macros draw power on every clock edge, enabled or not
      tcn_clock_gate u_write_gate (
          .clk_i    (clk_i),
          .en_i     (write_enable),
          .test_en_i(1'b0),
          .clk_o    (write_clk)
      );

      tcn_clock_gate u_read_gate (
          .clk_i    (clk_i),
          .en_i     (read_enable),
          .test_en_i(1'b0),
          .clk_o    (read_clk)
      );

      for (genvar c = 0; c < Cols; c++) begin : g_cols
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] wm;
        logic [MacroWidth-1:0] rd;

        assign wd = wdata_wide[c*MacroWidth+:MacroWidth];
        assign wm = wmask_wide[c*MacroWidth+:MacroWidth];
        assign rdata_rows[r][c*MacroWidth+:MacroWidth] = rd;

        case (Macro)
          12: begin : g_128x64
            fakeregfile_128x64 u_ram (
                .wclk     (write_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in (wm),
                .rclk     (read_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          13: begin : g_64x64
            fakeregfile_64x64 u_ram (
                .wclk     (write_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in (wm),
                .rclk     (read_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          default:
          begin : g_32x46
            fakeregfile_32x46 u_ram (
                .wclk     (write_clk),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in (wm),
                .rclk     (read_clk),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        read_row_q <= read_row;
      end
    end

    assign rdata_wide = rdata_rows[read_row_q];

    // read data holds until the next read
    if (READ_HOLD) begin : g_hold
      logic             read_q;
      logic [WIDTH-1:0] hold_q;

      always_ff @(posedge clk_i) begin
        if (re_i || read_q) begin
          read_q <= re_i;
        end
      end

      always_ff @(posedge clk_i) begin
        if (read_q) begin
          hold_q <= rdata_wide[WIDTH-1:0];
        end
      end

      assign rdata_o = read_q ? rdata_wide[WIDTH-1:0] : hold_q;
    end else begin : g_no_hold
      assign rdata_o = rdata_wide[WIDTH-1:0];
    end

  end

endmodule
