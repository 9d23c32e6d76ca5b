module tcn_out_curve
  import tcn_pkg::*;
#(
    localparam int unsigned Banks = 2,
    localparam int unsigned EvenPoints = 129,
    localparam int unsigned OddPoints = 128,
    localparam int unsigned WordW = 8,
    localparam int unsigned PointW = CURVE_OUT_W
) (
    input logic clk_i,
    input logic rst_ni,
    input logic flush_i,

    // register port
    input  logic                         write_i,
    input  logic                         read_i,
    input  logic                         bank_i,
    input  logic [WordW-1:0]             word_i,
    input  logic [      1:0][PointW-1:0] data_i,
    output logic [      1:0][PointW-1:0] data_o,

    // job settings
    input logic job_bank_i,

    // pixels
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  logic [1:0][ OUT_W-1:0] in_px_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output logic [1:0][PointW-1:0] out_px_o
);

  localparam int unsigned FracW = 12;
  localparam int unsigned SegW = OUT_W - FracW;
  localparam int unsigned DiffW = PointW + 1;
  localparam int unsigned ProductW = DiffW + FracW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned Stages = 5;
  localparam logic [SumW-1:0] Half = SumW'(1 << (FracW - 1));
  localparam logic signed [DiffW:0] PointMax = (DiffW + 1)'((1 << PointW) - 1);

  // even points 0 to 254 and odd points 1 to 255 of both banks, four points a word
  localparam int unsigned RamPoints = OddPoints;
  localparam int unsigned IndexW = $clog2(RamPoints);
  localparam int unsigned Lanes = 4;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned RamDepth = Banks * RamPoints / Lanes;
  localparam int unsigned RamAddrW = $clog2(RamDepth);
  localparam int unsigned RamW = Lanes * PointW;
  localparam logic [WordW-1:0] TopWord = WordW'(EvenPoints - 1);

  // P[256] and the written flags of both banks, each bank clocked only for its own register
  // writes. The RAMs have no reset, so a point reads as zero until its word has been written.
  logic [Banks-1:0][   PointW-1:0] top_points;
  logic [Banks-1:0][RamPoints-1:0] loaded;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                 bank_write;
    logic                 bank_clk;
    logic [   PointW-1:0] top_q;
    logic [RamPoints-1:0] loaded_q;

    assign bank_write = write_i && (bank_i == 1'(b));

    tcn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (bank_write),
        .test_en_i(1'b0),
        .clk_o    (bank_clk)
    );

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        top_q    <= '0;
        loaded_q <= '0;
      end else if (bank_write) begin
        if (word_i == TopWord) begin
          top_q <= data_i[0];
        end
        for (int j = 0; j < RamPoints; j++) begin
          if (word_i == WordW'(j)) begin
            loaded_q[j] <= 1'b1;
          end
        end
      end
    end

    assign top_points[b] = top_q;
    assign loaded[b]     = loaded_q;
  end

  // pipeline control
  logic [Stages-1:0] valid_q;
  logic              advance;
  logic              in_take;
  logic              replay_q;
  logic              load;

  assign advance    = !valid_q[Stages-1] || out_ready_i;
  assign in_ready_o = advance && !replay_q;
  assign in_take    = in_valid_i && in_ready_o;
  assign load       = advance && valid_q[0] && !replay_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:1], load, in_take || replay_q};
    end
  end

  // A register read takes the RAMs of pixel 0 for its cycle. A pixel taken in that cycle
  // reads its points again in the next one, while the input is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= 1'b0;
    end else if (flush_i) begin
      replay_q <= 1'b0;
    end else begin
      replay_q <= read_i && (in_take || replay_q);
    end
  end

  assign out_valid_o = valid_q[Stages-1];

  // input values
  logic [1:0][OUT_W-1:0] value_q;

  always_ff @(posedge clk_i) begin
    if (in_take) begin
      value_q <= in_px_i;
    end
  end

  // RAM writes, both points of a register word in one lane
  logic                ram_write;
  logic [RamAddrW-1:0] ram_waddr;
  logic [   Lanes-1:0] ram_wlane;

  assign ram_write = write_i && (word_i < TopWord);
  assign ram_waddr = {bank_i, word_i[IndexW-1:LaneW]};
  assign ram_wlane = Lanes'(1) << word_i[LaneW-1:0];

  // P[seg] and P[seg + 1] are always one even and one odd point, so each pixel reads one
  // word from its own even RAM and one from its own odd RAM
  logic [1:0][OUT_W-1:0] read_px;
  logic [1:0]            pixel_read;
  logic                  ram_blocked;
  logic [1:0][ RamW-1:0] even_rdata;
  logic [1:0][ RamW-1:0] odd_rdata;

  assign read_px[0]    = replay_q ? value_q[0] : in_px_i[0];
  assign read_px[1]    = in_px_i[1];
  assign pixel_read[0] = (in_take || replay_q) && !read_i;
  assign pixel_read[1] = in_take;

  // A register write reaches the job's bank only while a halt drains the pipeline, whose
  // results are then never written. Its pixel reads are dropped, so no word is read and
  // written in one cycle.
  assign ram_blocked   = write_i && (bank_i == job_bank_i);

  for (genvar p = 0; p < 2; p++) begin : g_pixel
    logic [        SegW-1:0] segment;
    logic [IndexW-LaneW-1:0] even_word;
    logic [IndexW-LaneW-1:0] odd_word;
    logic                    even_read;
    logic                    odd_read;
    logic                    even_re;
    logic                    odd_re;
    logic [    RamAddrW-1:0] even_raddr;
    logic [    RamAddrW-1:0] odd_raddr;

    assign segment   = read_px[p][OUT_W-1:FracW];
    assign even_word = (IndexW - LaneW)'(({1'b0, segment} + 1'b1) >> (LaneW + 1));
    assign odd_word  = segment[SegW-1:LaneW+1];
    assign even_read = pixel_read[p] && !ram_blocked && !(&segment);
    assign odd_read  = pixel_read[p] && !ram_blocked;

    // the register port shares the RAMs of pixel 0
    if (p == 0) begin : g_register
      logic register_read;

      assign register_read = read_i && (word_i < TopWord);
      assign even_re = even_read || register_read;
      assign odd_re = odd_read || register_read;
      assign even_raddr = read_i ? {bank_i, word_i[IndexW-1:LaneW]} : {job_bank_i, even_word};
      assign odd_raddr = read_i ? {bank_i, word_i[IndexW-1:LaneW]} : {job_bank_i, odd_word};
    end else begin : g_pixel_only
      assign even_re = even_read;
      assign odd_re = odd_read;
      assign even_raddr = {job_bank_i, even_word};
      assign odd_raddr = {job_bank_i, odd_word};
    end

    tcn_sram_1r1w #(
        .DEPTH(RamDepth),
        .WIDTH(RamW),
        .LANES(Lanes),
        .MACRO(1'b1),
        .READ_HOLD(1'b0)
    ) u_even (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .wlane_i(ram_wlane),
        .waddr_i(ram_waddr),
        .wdata_i({Lanes{data_i[0]}}),
        .re_i   (even_re),
        .raddr_i(even_raddr),
        .rdata_o(even_rdata[p])
    );

    tcn_sram_1r1w #(
        .DEPTH(RamDepth),
        .WIDTH(RamW),
        .LANES(Lanes),
        .MACRO(1'b1),
        .READ_HOLD(1'b0)
    ) u_odd (
        .clk_i  (clk_i),
        .we_i   (ram_write),
        .wlane_i(ram_wlane),
        .waddr_i(ram_waddr),
        .wdata_i({Lanes{data_i[1]}}),
        .re_i   (odd_re),
        .raddr_i(odd_raddr),
        .rdata_o(odd_rdata[p])
    );
  end

  // register read, from the RAMs of pixel 0 in the cycle after the setup phase
  logic                         read_q;
  logic                         read_bank_q;
  logic [WordW-1:0]             read_word_q;
  logic [      1:0][PointW-1:0] read_data;
  logic [      1:0][PointW-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_bank_q <= bank_i;
      read_word_q <= word_i;
    end
  end

  always_comb begin
    read_data = '0;
    if (read_word_q == TopWord) begin
      read_data[0] = top_points[read_bank_q];
    end else if ((read_word_q < TopWord) && loaded[read_bank_q][read_word_q[IndexW-1:0]]) begin
      read_data[0] = even_rdata[0][read_word_q[LaneW-1:0]*PointW+:PointW];
      read_data[1] = odd_rdata[0][read_word_q[LaneW-1:0]*PointW+:PointW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (read_q) begin
      read_data_q <= read_data;
    end
  end

  assign data_o = read_q ? read_data : read_data_q;

  // read data arrives for one cycle, so a stalled stage 0 keeps it here
  logic [1:0]             fresh_q;
  logic [1:0][PointW-1:0] even_hold_q;
  logic [1:0][PointW-1:0] odd_hold_q;
  logic [1:0][PointW-1:0] even_fresh;
  logic [1:0][PointW-1:0] odd_fresh;
  logic [1:0][PointW-1:0] low_point;
  logic [1:0][PointW-1:0] high_point;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else begin
      fresh_q <= pixel_read;
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      logic [  SegW-1:0] segment;
      logic [IndexW-1:0] even_index;
      logic [PointW-1:0] even_point;
      logic [PointW-1:0] odd_point;

      segment = value_q[p][OUT_W-1:FracW];
      even_index = IndexW'(({1'b0, segment} + 1'b1) >> 1);
      even_fresh[p] = even_rdata[p][even_index[LaneW-1:0]*PointW+:PointW];
      odd_fresh[p] = odd_rdata[p][segment[LaneW:1]*PointW+:PointW];

      even_point = '0;
      odd_point = '0;
      if (&segment) begin
        even_point = top_points[job_bank_i];
      end else if (loaded[job_bank_i][even_index]) begin
        even_point = fresh_q[p] ? even_fresh[p] : even_hold_q[p];
      end
      if (loaded[job_bank_i][segment[SegW-1:1]]) begin
        odd_point = fresh_q[p] ? odd_fresh[p] : odd_hold_q[p];
      end

      low_point[p]  = segment[0] ? odd_point : even_point;
      high_point[p] = segment[0] ? even_point : odd_point;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < 2; p++) begin
      if (fresh_q[p] && !load) begin
        even_hold_q[p] <= even_fresh[p];
        odd_hold_q[p]  <= odd_fresh[p];
      end
    end
  end

  // points
  logic [1:0][PointW-1:0] low_q;
  logic [1:0][PointW-1:0] high_q;
  logic [1:0][ FracW-1:0] frac_lookup_q;

  always_ff @(posedge clk_i) begin
    if (load) begin
      for (int p = 0; p < 2; p++) begin
        low_q[p] <= low_point[p];
        high_q[p] <= high_point[p];
        frac_lookup_q[p] <= value_q[p][FracW-1:0];
      end
    end
  end

  // slope
  logic [1:0][PointW-1:0] base_diff_q;
  logic [1:0][ DiffW-1:0] diff_q;
  logic [1:0][ FracW-1:0] frac_q;

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[1]) begin
      for (int p = 0; p < 2; p++) begin
        diff_q[p] <= DiffW'(high_q[p]) - DiffW'(low_q[p]);
        base_diff_q[p] <= low_q[p];
        frac_q[p] <= frac_lookup_q[p];
      end
    end
  end

  // 15x12 product
  logic [1:0][ProductW-1:0] product_q;
  logic [1:0][  PointW-1:0] base_product_q;

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[2]) begin
      for (int p = 0; p < 2; p++) begin
        logic signed [ProductW-1:0] product;

        product = $signed(diff_q[p]) * $signed({1'b0, frac_q[p]});
        product_q[p] <= product;
        base_product_q[p] <= base_diff_q[p];
      end
    end
  end

  // rounding, offset and clamp
  logic [1:0][PointW-1:0] result_q;

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[3]) begin
      for (int p = 0; p < 2; p++) begin
        logic signed [SumW-1:0] rounded;
        logic signed [ DiffW:0] step;
        logic signed [ DiffW:0] sum;

        rounded = $signed(SumW'($signed(product_q[p])) + Half);
        step = (DiffW + 1)'(rounded >>> FracW);
        sum = $signed({2'b00, base_product_q[p]}) + step;
        if (sum < 0) begin
          result_q[p] <= '0;
        end else if (sum > PointMax) begin
          result_q[p] <= '1;
        end else begin
          result_q[p] <= sum[PointW-1:0];
        end
      end
    end
  end

  assign out_px_o = result_q;

endmodule
