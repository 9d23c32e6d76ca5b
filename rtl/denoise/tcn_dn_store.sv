module tcn_dn_store
  import tcn_dn_pkg::*;
#(
    parameter  int unsigned ROW_HIGH_W  = 2,
    parameter  int unsigned PAIR_HIGH_W = 2,
    parameter  int unsigned BUFFERS     = 2,
    localparam int unsigned BufferW     = $clog2(BUFFERS),
    localparam int unsigned RowW        = 3 + ROW_HIGH_W,
    localparam int unsigned PairW       = 2 + PAIR_HIGH_W
) (
    input logic clk_i,

    input logic                       write_i,
    input logic         [BufferW-1:0] write_buffer_i,
    input logic         [   RowW-1:0] write_row_i,
    input logic         [  PairW-1:0] write_pair_i,
    input tcn_dn_pair_t               write_data_i,

    input  logic                                  read_i,
    input  logic         [BufferW-1:0]            read_buffer_i,
    input  logic         [   TAPS-1:0][ RowW-1:0] read_row_i,
    input  logic         [   TAPS-1:0][PairW-1:0] read_pair_i,
    output tcn_dn_pair_t [   TAPS-1:0][ TAPS-1:0] read_data_o
);

  localparam int unsigned RowBanks = 8;
  localparam int unsigned PairBanks = 4;
  localparam int unsigned Depth = BUFFERS << (ROW_HIGH_W + PAIR_HIGH_W);
  localparam int unsigned AddrW = $clog2(Depth);

  // three rows two apart and three adjacent pairs always fall in distinct banks
  tcn_dn_pair_t [RowBanks-1:0][PairBanks-1:0] bank_data;
  logic [TAPS-1:0][2:0] row_bank_q;
  logic [TAPS-1:0][1:0] pair_bank_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      for (int a = 0; a < TAPS; a++) begin
        row_bank_q[a]  <= read_row_i[a][2:0];
        pair_bank_q[a] <= read_pair_i[a][1:0];
      end
    end
  end

  for (genvar a = 0; a < TAPS; a++) begin : g_row_taps
    for (genvar b = 0; b < TAPS; b++) begin : g_pair_taps
      assign read_data_o[a][b] = bank_data[row_bank_q[a]][pair_bank_q[b]];
    end
  end

  for (genvar r = 0; r < RowBanks; r++) begin : g_rows
    for (genvar p = 0; p < PairBanks; p++) begin : g_pairs
      logic [ ROW_HIGH_W-1:0] read_row_high;
      logic [PAIR_HIGH_W-1:0] read_pair_high;
      logic                   write_enable;
      logic [      AddrW-1:0] write_address;
      logic [      AddrW-1:0] read_address;

      always_comb begin
        read_row_high  = '0;
        read_pair_high = '0;
        for (int a = 0; a < TAPS; a++) begin
          if (read_row_i[a][2:0] == 3'(r)) begin
            read_row_high = read_row_i[a][RowW-1:3];
          end
          if (read_pair_i[a][1:0] == 2'(p)) begin
            read_pair_high = read_pair_i[a][PairW-1:2];
          end
        end
      end

      assign write_enable = write_i && (write_row_i[2:0] == 3'(r)) && (write_pair_i[1:0] == 2'(p));
      assign write_address = AddrW'({
        write_buffer_i, write_row_i[RowW-1:3], write_pair_i[PairW-1:2]
      });
      assign read_address = AddrW'({read_buffer_i, read_row_high, read_pair_high});

      tcn_sram_1r1w #(
          .DEPTH(Depth),
          .WIDTH($bits(tcn_dn_pair_t))
      ) u_bank (
          .clk_i  (clk_i),
          .we_i   (write_enable),
          .waddr_i(write_address),
          .wdata_i(write_data_i),
          .re_i   (read_i),
          .raddr_i(read_address),
          .rdata_o(bank_data[r][p])
      );
    end
  end

endmodule
