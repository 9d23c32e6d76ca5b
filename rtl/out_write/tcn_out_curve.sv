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

  // banks, each clocked only for its own register writes
  logic [Banks-1:0][EvenPoints-1:0][PointW-1:0] even_points;
  logic [Banks-1:0][ OddPoints-1:0][PointW-1:0] odd_points;

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    logic                              bank_write;
    logic                              bank_clk;
    logic [EvenPoints-1:0][PointW-1:0] even_q;
    logic [ OddPoints-1:0][PointW-1:0] odd_q;

    assign bank_write = write_i && (bank_i == 1'(b));

    tcn_clock_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (bank_write),
        .test_en_i(1'b0),
        .clk_o    (bank_clk)
    );

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int j = 0; j < EvenPoints; j++) begin
          even_q[j] <= '0;
        end
      end else begin
        for (int j = 0; j < EvenPoints; j++) begin
          if (bank_write && (word_i == WordW'(j))) begin
            even_q[j] <= data_i[0];
          end
        end
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int j = 0; j < OddPoints; j++) begin
          odd_q[j] <= '0;
        end
      end else begin
        for (int j = 0; j < OddPoints; j++) begin
          if (bank_write && (word_i == WordW'(j))) begin
            odd_q[j] <= data_i[1];
          end
        end
      end
    end

    assign even_points[b] = even_q;
    assign odd_points[b]  = odd_q;
  end

  // register read, captured in the setup phase
  logic [1:0][PointW-1:0] read_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (read_i) begin
      read_data_q[0] <= (word_i < WordW'(EvenPoints)) ? even_points[bank_i][word_i] : '0;
      read_data_q[1] <= (word_i < WordW'(OddPoints)) ? odd_points[bank_i][word_i[WordW-2:0]] : '0;
    end
  end

  assign data_o = read_data_q;

  // pipeline control
  logic [Stages-1:0] valid_q;
  logic              advance;
  logic              in_take;

  assign advance    = !valid_q[Stages-1] || out_ready_i;
  assign in_ready_o = advance;
  assign in_take    = in_valid_i && advance;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (flush_i) begin
      valid_q <= '0;
    end else if (advance) begin
      valid_q <= {valid_q[Stages-2:0], in_take};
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

  // P[seg] and P[seg + 1] are always one even and one odd point, so each pixel reads
  // each half of the bank once
  logic [1:0][PointW-1:0] low_q;
  logic [1:0][PointW-1:0] high_q;
  logic [1:0][ FracW-1:0] frac_lookup_q;

  always_ff @(posedge clk_i) begin
    if (advance && valid_q[0]) begin
      for (int p = 0; p < 2; p++) begin
        logic [  SegW-1:0] segment;
        logic [  SegW-1:0] even_index;
        logic [PointW-1:0] even_point;
        logic [PointW-1:0] odd_point;

        segment = value_q[p][OUT_W-1:FracW];
        even_index = SegW'(({1'b0, segment} + 1'b1) >> 1);
        even_point = even_points[job_bank_i][even_index];
        odd_point = odd_points[job_bank_i][segment[SegW-1:1]];
        low_q[p] <= segment[0] ? odd_point : even_point;
        high_q[p] <= segment[0] ? even_point : odd_point;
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
