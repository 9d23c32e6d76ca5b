module tcn_job_validate
  import tcn_pkg::*;
(
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    // the rules read only part of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input  tcn_desc_t         desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic              done_o,
    output logic        [3:0] code_o,
    output tcn_layout_t       layout_o
);

  localparam int unsigned StepW = 3;
  localparam int unsigned ProductW = 29;
  localparam int unsigned StrideW = 16;

  localparam logic [StepW-1:0] StepChecks = 3'd0;
  localparam logic [StepW-1:0] StepRawProduct = 3'd1;
  localparam logic [StepW-1:0] StepG1Product = 3'd2;
  localparam logic [StepW-1:0] StepG2Product = 3'd3;
  localparam logic [StepW-1:0] StepG3Product = 3'd4;
  localparam logic [StepW-1:0] StepRegion = 3'd5;
  localparam logic [StepW-1:0] StepResult = 3'd6;

  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeMode = 4'd3;
  localparam logic [3:0] CodeRefIndex = 4'd4;
  localparam logic [3:0] CodeSize = 4'd5;
  localparam logic [3:0] CodeGain = 4'd6;
  localparam logic [3:0] CodeAlignment = 4'd7;
  localparam logic [3:0] CodePitch = 4'd8;
  localparam logic [3:0] CodePedestal = 4'd10;

  typedef struct packed {
    logic mode;
    logic ref_index;
    logic size;
    logic gain;
    logic alignment;
    logic pedestal;
  } failures_t;

  logic                       check_clk;
  logic                       active_q;
  logic        [   StepW-1:0] step_q;
  failures_t                  failures;
  failures_t                  failures_q;
  tcn_layout_t                layout_q;
  logic        [   WIDTH_W:0] width_pad_8;
  logic        [   WIDTH_W:0] width_pad_32;
  logic        [  HEIGHT_W:0] height_pad_8;
  logic        [  HEIGHT_W:0] height_pad_32;
  logic        [ WIDTH_W-1:0] g1_width;
  logic        [ WIDTH_W-1:0] g2_width;
  logic        [ WIDTH_W-1:0] g3_width;
  logic        [HEIGHT_W-1:0] g1_height;
  logic        [HEIGHT_W-1:0] g2_height;
  logic        [HEIGHT_W-1:0] g3_height;
  logic        [ StrideW-1:0] raw_stride;
  logic        [ StrideW-1:0] g1_stride;
  logic        [ StrideW-1:0] g2_stride;
  logic        [ StrideW-1:0] g3_stride;
  logic        [ StrideW-1:0] operand_a_q;
  logic        [HEIGHT_W-1:0] operand_b_q;
  logic        [ProductW-1:0] product_q;
  logic                       pitch_fail;
  logic                       at_checks;
  logic                       at_raw;
  logic                       at_g1;
  logic                       at_g2;
  logic                       at_g3;
  logic                       at_region;
  logic                       at_result;

  function automatic logic [StrideW-1:0] up64(logic [StrideW-1:0] bytes);
    return (bytes + StrideW'(63)) & ~StrideW'(63);
  endfunction

  // the checker is clocked only while it runs
  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (start_i || active_q),
      .test_en_i(1'b0),
      .clk_o    (check_clk)
  );

  // sequencing
  always_ff @(posedge check_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      step_q   <= StepChecks;
    end else if (start_i) begin
      active_q <= 1'b1;
      step_q   <= StepChecks;
    end else if (active_q) begin
      active_q <= (step_q != StepResult);
      step_q   <= step_q + 1'b1;
    end
  end

  assign at_checks = active_q && (step_q == StepChecks);
  assign at_raw    = active_q && (step_q == StepRawProduct);
  assign at_g1     = active_q && (step_q == StepG1Product);
  assign at_g2     = active_q && (step_q == StepG2Product);
  assign at_g3     = active_q && (step_q == StepG3Product);
  assign at_region = active_q && (step_q == StepRegion);
  assign at_result = active_q && (step_q == StepResult);

  // descriptor rules
  always_comb begin
    logic [COUNT_W-1:0] frames;
    logic [WIDTH_W-1:0] width;
    logic [HEIGHT_W-1:0] height;
    logic video;

    frames = desc_i.frames;
    width = desc_i.width;
    height = desc_i.height;
    video = (desc_i.mode == MODE_VIDEO);

    failures = '0;

    if (desc_i.mode == MODE_VIDEO) begin
      failures.mode = (frames < COUNT_W'(2)) || (frames > COUNT_W'(3));
    end else if ((desc_i.mode == MODE_BURST) || (desc_i.mode == MODE_BRACKET)) begin
      failures.mode = (frames < COUNT_W'(2)) || (frames > COUNT_W'(MAX_FRAMES));
    end else begin
      failures.mode = 1'b1;
    end

    failures.ref_index = ({1'b0, desc_i.ref_index} >= frames);

    failures.size = width[0] || height[0]
        || (width < WIDTH_W'(MIN_SIZE)) || (height < HEIGHT_W'(MIN_SIZE))
        || (width > WIDTH_W'(MAX_WIDTH)) || (height > HEIGHT_W'(MAX_HEIGHT))
        || (video && ((width > WIDTH_W'(VIDEO_MAX_WIDTH))
                      || (height > HEIGHT_W'(VIDEO_MAX_HEIGHT))));

    for (int f = 0; f < MAX_FRAMES; f++) begin
      if (COUNT_W'(f) < frames) begin
        if ((desc_i.frame[f].gain == '0)
            || ((desc_i.mode == MODE_BURST) && (desc_i.frame[f].gain != GAIN_W'(GAIN_ONE)))) begin
          failures.gain = 1'b1;
        end
        for (int c = 0; c < CHANNELS; c++) begin
          if (desc_i.pedestal > desc_i.frame[f].black[c]) begin
            failures.pedestal = 1'b1;
          end
        end
      end
    end

    failures.alignment = (desc_i.in_base[7:0] != '0)
        || (desc_i.out_base[7:0] != '0)
        || (desc_i.stats_base[7:0] != '0)
        || (desc_i.frame_pitch[7:0] != '0)
        || (desc_i.out_stride[5:0] != '0)
        || (desc_i.out_stride < (desc_i.en.curve ? {9'd0, width, 1'b0} : {8'd0, width, 2'b00}));
  end

  // level sizes and strides
  assign width_pad_8 = (WIDTH_W + 1)'(desc_i.width) + (WIDTH_W + 1)'(7);
  assign width_pad_32 = (WIDTH_W + 1)'(desc_i.width) + (WIDTH_W + 1)'(31);
  assign height_pad_8 = (HEIGHT_W + 1)'(desc_i.height) + (HEIGHT_W + 1)'(7);
  assign height_pad_32 = (HEIGHT_W + 1)'(desc_i.height) + (HEIGHT_W + 1)'(31);

  assign g1_width = desc_i.width >> 1;
  assign g2_width = WIDTH_W'(width_pad_8 >> 3);
  assign g3_width = WIDTH_W'(width_pad_32 >> 5);
  assign g1_height = desc_i.height >> 1;
  assign g2_height = HEIGHT_W'(height_pad_8 >> 3);
  assign g3_height = HEIGHT_W'(height_pad_32 >> 5);

  assign raw_stride = up64(StrideW'(desc_i.width) + StrideW'(g1_width));
  assign g1_stride = up64(StrideW'(g1_width) << 1);
  assign g2_stride = up64(StrideW'(g2_width) << 1);
  assign g3_stride = up64(StrideW'(g3_width) << 1);

  always_ff @(posedge check_clk) begin
    if (at_checks) begin
      failures_q          <= failures;
      layout_q.raw_stride <= raw_stride;
      layout_q.g1_stride  <= g1_stride;
      layout_q.g2_stride  <= g2_stride;
      layout_q.g3_stride  <= g3_stride;
      layout_q.g1_width   <= g1_width;
      layout_q.g2_width   <= g2_width;
      layout_q.g3_width   <= g3_width;
      layout_q.g1_height  <= g1_height;
      layout_q.g2_height  <= g2_height;
      layout_q.g3_height  <= g3_height;
      layout_q.tile_cols  <= (TILE_COL_W + 1)'(g3_width);
      layout_q.tile_rows  <= (TILE_ROW_W + 1)'(g3_height);
    end
  end

  // region offsets through one shared multiplier
  always_ff @(posedge check_clk) begin
    if (at_checks) begin
      operand_a_q <= raw_stride;
      operand_b_q <= desc_i.height;
    end else if (at_raw) begin
      operand_a_q <= layout_q.g1_stride;
      operand_b_q <= layout_q.g1_height;
    end else if (at_g1) begin
      operand_a_q <= layout_q.g2_stride;
      operand_b_q <= layout_q.g2_height;
    end else if (at_g2) begin
      operand_a_q <= layout_q.g3_stride;
      operand_b_q <= layout_q.g3_height;
    end
  end

  always_ff @(posedge check_clk) begin
    if (at_raw || at_g1 || at_g2 || at_g3) begin
      product_q <= operand_a_q * operand_b_q;
    end
  end

  always_ff @(posedge check_clk) begin
    if (at_g1) begin
      layout_q.g1_offset <= 32'(product_q);
    end
    if (at_g2) begin
      layout_q.g2_offset <= layout_q.g1_offset + 32'(product_q);
    end
    if (at_g3) begin
      layout_q.g3_offset <= layout_q.g2_offset + 32'(product_q);
    end
    if (at_region) begin
      layout_q.region_size <= (desc_i.en.pyramid || desc_i.en.align) ? layout_q.g3_offset + 32'(product_q)
                                                : layout_q.g1_offset;
    end
  end

  // first failing rule wins
  assign pitch_fail = (desc_i.frame_pitch < layout_q.region_size);

  always_comb begin
    if (failures_q.mode) begin
      code_o = CodeMode;
    end else if (failures_q.ref_index) begin
      code_o = CodeRefIndex;
    end else if (failures_q.size) begin
      code_o = CodeSize;
    end else if (failures_q.gain) begin
      code_o = CodeGain;
    end else if (failures_q.alignment) begin
      code_o = CodeAlignment;
    end else if (pitch_fail) begin
      code_o = CodePitch;
    end else if (failures_q.pedestal) begin
      code_o = CodePedestal;
    end else begin
      code_o = CodeOk;
    end
  end

  assign done_o   = at_result;
  assign layout_o = layout_q;

endmodule
