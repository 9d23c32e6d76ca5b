module tcn_dn_carry
  import tcn_pkg::*;
  import tcn_dn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // bottom rows of the tile being received
    input logic                            write_i,
    input logic         [CARRY_SLOT_W-1:0] write_slot_i,
    input logic         [FRAME_PAIR_W-1:0] write_pair_i,
    input tcn_dn_pair_t                    write_data_i,

    // replay of the rows above a tile
    input  logic                            start_i,
    input  logic         [  TILE_COL_W-1:0] start_column_i,
    input  logic         [   TILE_PAIR_W:0] start_pairs_i,
    output logic                            busy_o,
    output logic                            out_valid_o,
    output logic         [CARRY_SLOT_W-1:0] out_slot_o,
    output logic         [ TILE_PAIR_W-1:0] out_pair_o,
    output tcn_dn_pair_t                    out_data_o
);

  localparam int unsigned Depth = TOP_ROWS << FRAME_PAIR_W;
  localparam int unsigned AddrW = $clog2(Depth);

  // replay sequencer
  logic                    active_q;
  logic [CARRY_SLOT_W-1:0] slot_q;
  logic [ TILE_PAIR_W-1:0] pair_q;
  logic [ TILE_PAIR_W-1:0] pair_last_q;
  logic [  TILE_COL_W-1:0] column_q;
  logic                    read;
  logic                    read_end;

  assign read     = active_q;
  assign read_end = (slot_q == CARRY_SLOT_W'(TOP_ROWS - 1)) && (pair_q == pair_last_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (flush_i) begin
      active_q <= 1'b0;
    end else if (start_i) begin
      active_q <= 1'b1;
    end else if (read && read_end) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      slot_q      <= '0;
      pair_q      <= '0;
      pair_last_q <= TILE_PAIR_W'(start_pairs_i - 1'b1);
      column_q    <= start_column_i;
    end else if (read) begin
      if (pair_q == pair_last_q) begin
        pair_q <= '0;
        slot_q <= slot_q + 1'b1;
      end else begin
        pair_q <= pair_q + 1'b1;
      end
    end
  end

  // row carry across the frame width
  logic         [AddrW-1:0] write_address;
  logic         [AddrW-1:0] read_address;
  tcn_dn_pair_t             read_data;

  assign write_address = AddrW'({write_slot_i, write_pair_i});
  assign read_address  = AddrW'({slot_q, column_q, pair_q});

  tcn_sram_1r1w #(
      .DEPTH(Depth),
      .WIDTH($bits(tcn_dn_pair_t))
  ) u_rows (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(write_address),
      .wdata_i(write_data_i),
      .re_i   (read),
      .raddr_i(read_address),
      .rdata_o(read_data)
  );

  // read data is registered before it is stored again
  logic                    read_q;
  logic [CARRY_SLOT_W-1:0] read_slot_q;
  logic [ TILE_PAIR_W-1:0] read_pair_q;
  logic                    out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      read_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      read_q      <= read;
      out_valid_q <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_slot_q <= slot_q;
      read_pair_q <= pair_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      out_slot_o <= read_slot_q;
      out_pair_o <= read_pair_q;
      out_data_o <= read_data;
    end
  end

  assign busy_o      = active_q || read_q || out_valid_q;
  assign out_valid_o = out_valid_q;

endmodule
