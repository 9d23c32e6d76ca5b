module tcn_ltm_recon_ring
  import tcn_ltm_pkg::*;
  import tcn_ltm_recon_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    input logic                                     write_i,
    input logic                  [ RING_SLOT_W-1:0] write_slot_i,
    input logic                  [COARSE_COL_W-1:0] write_col_i,
    input tcn_ltm_recon_coarse_t                    write_data_i,

    // one column of the four entry rows, given by their slots
    input  logic                                                     read_i,
    input  logic                 [COARSE_COL_W-1:0]                  read_col_i,
    input  logic                 [  ENTRY_ROWS-1:0][RING_SLOT_W-1:0] read_slot_i,
    output logic                                                     entry_valid_o,
    output tcn_ltm_recon_entry_t                                     entry_o
);

  localparam int unsigned WordW = $bits(tcn_ltm_recon_coarse_t);

  // one RAM per slot, so every row of an entry is read in the same cycle. The slot being
  // written is never one that is read, which lets a single port serve both.
  logic [RING_SLOTS-1:0] slot_read;
  tcn_ltm_recon_coarse_t [RING_SLOTS-1:0] slot_data;

  always_comb begin
    slot_read = '0;
    for (int r = 0; r < ENTRY_ROWS; r++) begin
      slot_read[read_slot_i[r]] = read_i;
    end
  end

  for (genvar s = 0; s < RING_SLOTS; s++) begin : g_slot
    logic slot_write;

    assign slot_write = write_i && (write_slot_i == RING_SLOT_W'(s));

    tcn_sram_1p #(
        .DEPTH(COARSE_MAX_WIDTH),
        .WIDTH(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (slot_write || slot_read[s]),
        .we_i   (slot_write),
        .addr_i (slot_write ? write_col_i : read_col_i),
        .wdata_i(write_data_i),
        .rdata_o(slot_data[s])
    );
  end

  // row selection follows the read by one cycle
  logic [ENTRY_ROWS-1:0][RING_SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      slot_q <= read_slot_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_o <= 1'b0;
    end else if (flush_i) begin
      entry_valid_o <= 1'b0;
    end else begin
      entry_valid_o <= read_i;
    end
  end

  always_comb begin
    for (int r = 0; r < TAP_ROWS; r++) begin
      entry_o.tap[r] = slot_data[slot_q[r]];
    end
    entry_o.plain_g = slot_data[slot_q[TAP_ROWS]].g;
  end

endmodule
