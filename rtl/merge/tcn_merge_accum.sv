module tcn_merge_accum
  import tcn_pkg::*;
  import tcn_merge_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           valid_i,
    input  logic                           half_i,
    input  logic          [ACC_ADDR_W-1:0] addr_i,
    input  logic                           first_pass_i,
    input  logic                           tile_last_i,
    input  tcn_contrib_t  [     LANES-1:0] contrib_i,
    output logic                           tile_done_o,
    output logic                           tile_done_half_o,
    output logic                           busy_o,
    input  logic                           drain_read_i,
    input  logic                           drain_half_i,
    input  logic          [ACC_ADDR_W-1:0] drain_addr_i,
    output tcn_acc_word_t                  drain_data_o
);

  localparam int unsigned WordW = $bits(tcn_acc_word_t);

  typedef struct packed {
    logic half;
    logic [ACC_ADDR_W-1:0] addr;
    logic first_pass;
    logic tile_last;
    tcn_contrib_t [LANES-1:0] contrib;
  } item_t;

  typedef struct packed {
    logic half;
    logic [ACC_ADDR_W-1:0] addr;
    tcn_acc_word_t data;
  } write_t;

  // pipeline valids
  logic valid_a1;
  logic valid_a2;
  logic valid_a3;
  logic [1:0] history_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_a1        <= 1'b0;
      valid_a2        <= 1'b0;
      valid_a3        <= 1'b0;
      history_valid_q <= '0;
    end else if (flush_i) begin
      valid_a1        <= 1'b0;
      valid_a2        <= 1'b0;
      valid_a3        <= 1'b0;
      history_valid_q <= '0;
    end else begin
      valid_a1        <= valid_i;
      valid_a2        <= valid_a1;
      valid_a3        <= valid_a2;
      history_valid_q <= {history_valid_q[0], valid_a3};
    end
  end

  assign busy_o = valid_a1 || valid_a2 || valid_a3;

  // accumulator halves
  logic [HALVES-1:0] read_en;
  logic [HALVES-1:0][ACC_ADDR_W-1:0] read_addr;
  logic [HALVES-1:0] write_en;
  tcn_acc_word_t [HALVES-1:0] read_data;
  write_t write_a3;

  always_comb begin
    for (int h = 0; h < HALVES; h++) begin
      if (drain_read_i && (drain_half_i == h[0])) begin
        read_en[h]   = 1'b1;
        read_addr[h] = drain_addr_i;
      end else begin
        read_en[h]   = valid_i && !first_pass_i && (half_i == h[0]);
        read_addr[h] = addr_i;
      end
      write_en[h] = valid_a3 && (write_a3.half == h[0]);
    end
  end

  for (genvar h = 0; h < HALVES; h++) begin : gen_half
    tcn_sram_1r1w #(
        .DEPTH(ACC_DEPTH),
        .WIDTH(WordW),
        .READ_HOLD(1'b0)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (write_en[h]),
        .wlane_i(1'b1),
        .waddr_i(write_a3.addr),
        .wdata_i(write_a3.data),
        .re_i   (read_en[h]),
        .raddr_i(read_addr[h]),
        .rdata_o(read_data[h])
    );
  end

  // drain read data
  logic drain_half_d1;

  always_ff @(posedge clk_i) begin
    if (drain_read_i) begin
      drain_half_d1 <= drain_half_i;
    end
  end

  assign drain_data_o = read_data[drain_half_d1];

  // read-modify-write pipeline
  item_t item_a1;
  item_t item_a2;
  tcn_acc_word_t stored_a2;

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      item_a1 <= '{
          half: half_i,
          addr: addr_i,
          first_pass: first_pass_i,
          tile_last: tile_last_i,
          contrib: contrib_i
      };
    end
    if (valid_a1) begin
      item_a2   <= item_a1;
      stored_a2 <= read_data[item_a1.half];
    end
  end

  // up to three older writes to the same word are still on their way to the
  // RAM when the read returns, so the newest of them replaces the read data
  write_t [1:0] history_q;
  tcn_acc_word_t previous;
  tcn_acc_word_t updated;

  function automatic logic hits(logic valid, logic write_half, logic [ACC_ADDR_W-1:0] write_addr,
                                logic half, logic [ACC_ADDR_W-1:0] addr);
    return valid && (write_half == half) && (write_addr == addr);
  endfunction

  always_comb begin
    if (item_a2.first_pass) begin
      previous = '0;
    end else if (hits(valid_a3, write_a3.half, write_a3.addr, item_a2.half, item_a2.addr)) begin
      previous = write_a3.data;
    end else if (hits(
            history_valid_q[0], history_q[0].half, history_q[0].addr, item_a2.half, item_a2.addr
        )) begin
      previous = history_q[0].data;
    end else if (hits(
            history_valid_q[1], history_q[1].half, history_q[1].addr, item_a2.half, item_a2.addr
        )) begin
      previous = history_q[1].data;
    end else begin
      previous = stored_a2;
    end

    // an empty weight sum keeps the fallback value in the sum field
    for (int l = 0; l < LANES; l++) begin
      updated[l].wsum = previous[l].wsum + item_a2.contrib[l].wsum;
      if (updated[l].wsum != '0) begin
        updated[l].sum = ((previous[l].wsum == '0) ? '0 : previous[l].sum) + item_a2.contrib[l].sum;
      end else if (item_a2.contrib[l].fallback_valid) begin
        updated[l].sum = ACC_W'(item_a2.contrib[l].fallback);
      end else begin
        updated[l].sum = previous[l].sum;
      end
    end
  end

  logic tile_last_a3;

  always_ff @(posedge clk_i) begin
    if (valid_a2) begin
      write_a3     <= '{half: item_a2.half, addr: item_a2.addr, data: updated};
      tile_last_a3 <= item_a2.tile_last;
    end
    if (valid_a3) begin
      history_q[0] <= write_a3;
    end
    if (history_valid_q[0]) begin
      history_q[1] <= history_q[0];
    end
  end

  assign tile_done_o = valid_a3 && tile_last_a3;
  assign tile_done_half_o = write_a3.half;

endmodule
