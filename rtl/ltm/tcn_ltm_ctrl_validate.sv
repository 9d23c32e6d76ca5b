module tcn_ltm_ctrl_validate
  import tcn_pkg::APB_ADDR_W;
  import tcn_pkg::APB_DATA_W;
  import tcn_pkg::AXI_ADDR_W;
  import tcn_ltm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // the push write is decoded here from the register port, so that it reaches only flops.
    // taken_i is high once the register block has taken the transfer in its setup cycle.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic                           s_apb_psel_i,
    input logic                           s_apb_pwrite_i,
    input logic          [APB_ADDR_W-1:0] s_apb_paddr_i,
    input logic          [APB_DATA_W-1:0] s_apb_pwdata_i,
    input logic          [           3:0] s_apb_pstrb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           taken_i,
    // the rules read only part of the descriptor
    /* verilator lint_off UNUSEDSIGNAL */
    input tcn_ltm_desc_t                  desc_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic                  done_o,
    output logic            [3:0] code_o,
    output tcn_ltm_layout_t       layout_o
);

  localparam int unsigned StepW = 4;
  localparam int unsigned Products = 7;
  localparam int unsigned OperandW = PLANE_STRIDE_W - 4;
  localparam int unsigned ProductW = OperandW + LTM_HEIGHT_W;
  localparam int unsigned Levels = MAX_LEVELS + 1;

  localparam logic [APB_ADDR_W-3:0] RegCtrl = (APB_ADDR_W - 2)'(12'h008 >> 2);

  // steps after the start cycle
  localparam logic [StepW-1:0] StepStrides = 4'd0;
  localparam logic [StepW-1:0] StepFirstOperand = 4'd1;
  localparam logic [StepW-1:0] StepFirstProduct = 4'd2;
  localparam logic [StepW-1:0] StepFirstSum = 4'd3;
  localparam logic [StepW-1:0] StepResult = 4'd10;

  // a push is a full-strobe write of CTRL with the PUSH bit set
  logic start;

  assign start = s_apb_psel_i && !taken_i && s_apb_pwrite_i &&
      (s_apb_paddr_i[APB_ADDR_W-1:2] == RegCtrl) && s_apb_pwdata_i[0] && (s_apb_pstrb_i == 4'hF);

  localparam int unsigned FirstEProduct = 4;

  localparam logic [3:0] CodeOk = 4'd0;
  localparam logic [3:0] CodeSize = 4'd3;
  localparam logic [3:0] CodeLevels = 4'd4;
  localparam logic [3:0] CodeAlignment = 4'd5;
  localparam logic [3:0] CodeStride = 4'd6;
  localparam logic [3:0] CodeGainLimits = 4'd7;
  localparam logic [3:0] CodeWeight = 4'd8;
  localparam logic [3:0] CodeOutPedestal = 4'd9;

  typedef struct packed {
    logic size;
    logic levels;
    logic alignment;
    logic stride;
    logic gain_limits;
    logic weight;
    logic out_pedestal;
  } failures_t;

  logic                                                 check_clk;
  logic                                                 active_q;
  logic            [       StepW-1:0]                   step_q;
  logic            [       StepW-1:0]                   operand_index;
  logic            [       StepW-1:0]                   sum_index;
  logic                                                 operand_g;
  logic                                                 sum_g;
  logic            [     LEVEL_W-1:0]                   operand_level;
  logic            [     LEVEL_W-1:0]                   sum_level;
  logic                                                 at_strides;
  logic                                                 at_operand;
  logic                                                 at_product;
  logic                                                 at_sum;
  logic                                                 at_result;

  failures_t                                            failures;
  failures_t                                            failures_q;
  tcn_ltm_layout_t                                      layout_q;
  logic            [      Levels-1:0][ LTM_WIDTH_W-1:0] level_width;
  logic            [      Levels-1:0][LTM_HEIGHT_W-1:0] level_height;
  logic            [    OperandW-1:0]                   operand_stride_q;
  logic            [LTM_HEIGHT_W-1:0]                   operand_height_q;
  logic            [    ProductW-1:0]                   product_q;
  logic            [  AXI_ADDR_W-1:0]                   offset;

  function automatic logic [PLANE_STRIDE_W-1:0] roundup16(logic [PLANE_STRIDE_W-1:0] bytes);
    return (bytes + PLANE_STRIDE_W'(15)) & ~PLANE_STRIDE_W'(15);
  endfunction

  function automatic logic misaligned(logic [3:0] low_bits);
    return low_bits != '0;
  endfunction

  // clocked only while a push is checked
  tcn_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (start || active_q),
      .test_en_i(1'b0),
      .clk_o    (check_clk)
  );

  // sequencing
  always_ff @(posedge check_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      step_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      step_q   <= StepStrides;
    end else if (active_q) begin
      active_q <= (step_q != StepResult);
      step_q   <= step_q + 1'b1;
    end
  end

  // product j covers G(j + 1) for j up to 3, then E(j - 2)
  assign operand_index = step_q - StepFirstOperand;
  assign sum_index = step_q - StepFirstSum;
  assign operand_g = operand_index < StepW'(FirstEProduct);
  assign sum_g = sum_index < StepW'(FirstEProduct);
  assign operand_level = operand_g ? LEVEL_W'(operand_index + 1) : LEVEL_W'(operand_index - 2);
  assign sum_level = sum_g ? LEVEL_W'(sum_index + 1) : LEVEL_W'(sum_index - 2);

  assign at_strides = active_q && (step_q == StepStrides);
  assign at_operand    = active_q && (step_q >= StepFirstOperand)
                         && (operand_index < StepW'(Products));
  assign at_product    = active_q && (step_q >= StepFirstProduct)
                         && ((step_q - StepFirstProduct) < StepW'(Products));
  assign at_sum = active_q && (step_q >= StepFirstSum) && (sum_index < StepW'(Products));
  assign at_result = active_q && (step_q == StepResult);

  // descriptor rules
  always_comb begin
    logic [LTM_WIDTH_W-1:0] width;
    logic [LTM_HEIGHT_W-1:0] height;
    logic [STRIDE_W-1:0] in_row_bytes;
    logic [STRIDE_W-1:0] out_row_bytes;
    logic fused_gain_in;

    width = desc_i.width;
    height = desc_i.height;
    in_row_bytes = desc_i.ctrl.in_16 ? STRIDE_W'({width, 1'b0}) : STRIDE_W'({width, 2'b00});
    out_row_bytes = STRIDE_W'({width, 1'b0});
    fused_gain_in = (desc_i.ctrl.seq == SEQ_FUSED) && desc_i.ctrl.gain_in;

    failures = '0;

    failures.size = width[0] || height[0]
        || (width < LTM_WIDTH_W'(LTM_MIN_SIZE)) || (width > LTM_WIDTH_W'(LTM_MAX_WIDTH))
        || (height < LTM_HEIGHT_W'(LTM_MIN_SIZE)) || (height > LTM_HEIGHT_W'(LTM_MAX_HEIGHT));

    failures.levels = (desc_i.ctrl.levels < LEVEL_W'(MIN_LEVELS))
        || (desc_i.ctrl.levels > LEVEL_W'(MAX_LEVELS));

    failures.alignment = misaligned(desc_i.in_base[3:0]) || misaligned(desc_i.in_stride[3:0]);
    if (misaligned(desc_i.out_base[3:0]) || misaligned(desc_i.out_stride[3:0])) begin
      failures.alignment = 1'b1;
    end
    if (misaligned(desc_i.level_base[3:0]) || misaligned(desc_i.gain_out_base[3:0])) begin
      failures.alignment = 1'b1;
    end
    if ((desc_i.ctrl.levels >= LEVEL_W'(3)) && misaligned(desc_i.e_base[3:0])) begin
      failures.alignment = 1'b1;
    end
    if (desc_i.ctrl.hist && misaligned(desc_i.hist_base[3:0])) begin
      failures.alignment = 1'b1;
    end
    if (fused_gain_in && misaligned(desc_i.gain_in_base[3:0])) begin
      failures.alignment = 1'b1;
    end

    failures.stride = (desc_i.in_stride < in_row_bytes) || (desc_i.out_stride < out_row_bytes);

    failures.gain_limits = ($signed(desc_i.gain_min) > $signed(desc_i.gain_max));

    for (int c = 0; c < COLORS; c++) begin
      if (desc_i.weight[c] > LUMA_WEIGHT_W'(LUMA_WEIGHT_ONE)) begin
        failures.weight = 1'b1;
      end
    end

    failures.out_pedestal = !desc_i.ctrl.out_14 && (desc_i.out_pedestal[OUT_MAX_W-1:12] != '0);
  end

  // level sizes, each a ceiling of the quad grid over a power of two
  always_comb begin
    level_width = '0;
    level_height = '0;
    level_width[0] = desc_i.width >> 1;
    level_height[0] = desc_i.height >> 1;
    for (int k = 1; k < Levels; k++) begin
      level_width[k]  = LTM_WIDTH_W'((level_width[0] + LTM_WIDTH_W'((1 << k) - 1)) >> k);
      level_height[k] = LTM_HEIGHT_W'((level_height[0] + LTM_HEIGHT_W'((1 << k) - 1)) >> k);
    end
  end

  always_ff @(posedge check_clk) begin
    if (start) begin
      failures_q      <= failures;
      layout_q.width  <= level_width;
      layout_q.height <= level_height;
    end
  end

  // plane offsets through one shared multiplier, stride in 16-byte units times rows
  always_ff @(posedge check_clk) begin
    if (at_operand) begin
      if (operand_g) begin
        operand_stride_q <= layout_q.g_stride[operand_level][PLANE_STRIDE_W-1:4];
      end else begin
        operand_stride_q <= layout_q.e_stride[operand_level][PLANE_STRIDE_W-1:4];
      end
      operand_height_q <= layout_q.height[operand_level];
    end
  end

  always_ff @(posedge check_clk) begin
    if (at_product) begin
      product_q <= operand_stride_q * operand_height_q;
    end
  end

  assign offset = AXI_ADDR_W'({product_q, 4'b0000});

  // strides and first bases, then one plane offset added per step
  always_ff @(posedge check_clk) begin
    if (at_strides) begin
      layout_q.g_stride  <= '0;
      layout_q.e_stride  <= '0;
      layout_q.g_base[0] <= '0;
      layout_q.g_base[1] <= desc_i.level_base;
      layout_q.e_base[0] <= '0;
      layout_q.e_base[1] <= desc_i.gain_out_base;
      layout_q.e_base[2] <= desc_i.e_base;
      for (int k = 1; k < Levels; k++) begin
        layout_q.g_stride[k] <= roundup16(PLANE_STRIDE_W'({layout_q.width[k], 1'b0}));
        layout_q.e_stride[k] <= roundup16(PLANE_STRIDE_W'({layout_q.width[k], 2'b00}));
      end
    end else if (at_sum) begin
      if (sum_g) begin
        layout_q.g_base[sum_level+1] <= layout_q.g_base[sum_level] + offset;
      end else begin
        layout_q.e_base[sum_level+1] <= layout_q.e_base[sum_level] + offset;
      end
    end
  end

  // lowest failing rule wins
  always_comb begin
    if (failures_q.size) begin
      code_o = CodeSize;
    end else if (failures_q.levels) begin
      code_o = CodeLevels;
    end else if (failures_q.alignment) begin
      code_o = CodeAlignment;
    end else if (failures_q.stride) begin
      code_o = CodeStride;
    end else if (failures_q.gain_limits) begin
      code_o = CodeGainLimits;
    end else if (failures_q.weight) begin
      code_o = CodeWeight;
    end else if (failures_q.out_pedestal) begin
      code_o = CodeOutPedestal;
    end else begin
      code_o = CodeOk;
    end
  end

  assign done_o   = at_result;
  assign layout_o = layout_q;

endmodule
