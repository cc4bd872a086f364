// Context propagator
`include "xt_defs.vh"

module xt_trk_prop (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_valid,
    output wire                      s_ready,
    input  wire [    `XT_CODE_W-1:0] s_chip,
    input  wire [              31:0] s_frac,
    input  wire [`XT_TRK_RATE_W-1:0] s_rate,
    input  wire [              31:0] s_cphase,
    input  wire [              31:0] s_fcw,
    input  wire [              47:0] s_time,
    input  wire [    `XT_CODE_W-1:0] s_length,
    input  wire [              47:0] s_target,
    input  wire [               3:0] s_tag,
    output wire                      m_valid,
    output wire [    `XT_CODE_W-1:0] m_chip,
    output wire [              31:0] m_frac,
    output wire [              31:0] m_cphase,
    output wire [               3:0] m_tag
);

  localparam TIME_W = 48;
  localparam HALF_W = 24;
  localparam LIMB_W = 17;
  localparam OPERAND_W = 18;
  localparam SPLIT_W = 9;
  localparam PRODUCT_W = 36;
  localparam ACC_W = 38;
  localparam BASE_W = 57;
  localparam REDUCE_W = 50;
  localparam INDEX_W = 4;

  // Phases
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_ELAPSED_LO = 3'd1;
  localparam [2:0] PHASE_ELAPSED_HI = 3'd2;
  localparam [2:0] PHASE_MULTIPLY = 3'd3;
  localparam [2:0] PHASE_REDUCE = 3'd4;

  // Partial products in issue order
  localparam [INDEX_W-1:0] PP_R0_D0 = 4'd0;
  localparam [INDEX_W-1:0] PP_R0_D1 = 4'd1;
  localparam [INDEX_W-1:0] PP_R1_D0 = 4'd2;
  localparam [INDEX_W-1:0] PP_R0_D2 = 4'd3;
  localparam [INDEX_W-1:0] PP_R1_D1 = 4'd4;
  localparam [INDEX_W-1:0] PP_R1_D2 = 4'd5;
  localparam [INDEX_W-1:0] PP_F0_D0 = 4'd6;
  localparam [INDEX_W-1:0] PP_F1_D0 = 4'd7;
  localparam [INDEX_W-1:0] PP_F0_D1 = 4'd8;

  reg [2:0] phase_reg;
  reg [`XT_CODE_W-1:0] chip_reg;
  reg [31:0] frac_reg;
  reg [`XT_TRK_RATE_W-1:0] rate_reg;
  reg [31:0] cphase_reg;
  reg [31:0] fcw_reg;
  reg [TIME_W-1:0] time_reg;
  reg [`XT_CODE_W-1:0] length_reg;
  reg [TIME_W-1:0] target_reg;
  reg [3:0] tag_reg;
  reg borrow_reg;
  reg [TIME_W-1:0] elapsed_reg;

  reg [INDEX_W-1:0] issue_reg;
  reg op_valid_reg;
  reg [INDEX_W-1:0] op_index_reg;
  reg signed [OPERAND_W-1:0] mul_a_reg;
  reg signed [OPERAND_W-1:0] mul_b_reg;
  reg half_valid_reg;
  reg [INDEX_W-1:0] half_index_reg;
  reg signed [OPERAND_W+SPLIT_W:0] low_reg;
  reg signed [OPERAND_W+SPLIT_W-1:0] high_reg;
  reg prod_valid_reg;
  reg [INDEX_W-1:0] prod_index_reg;
  reg signed [PRODUCT_W-1:0] product_reg;

  reg signed [ACC_W-1:0] acc_reg;
  reg [LIMB_W-1:0] digit0_reg;
  reg [LIMB_W-1:0] digit1_reg;
  reg [LIMB_W-1:0] digit2_reg;
  reg [31:0] cph_reg;
  reg total_ready_reg;
  reg negative_reg;

  reg m_valid_reg;
  reg [`XT_CODE_W-1:0] m_chip_reg;
  reg [31:0] m_frac_reg;
  reg [31:0] m_cphase_reg;
  reg [3:0] m_tag_reg;

  wire accept = s_valid && s_ready;
  wire reduce_done;
  wire [`XT_CODE_W-1:0] reduce_result;

  // Take a request
  always @(posedge clk) begin
    if (accept) begin
      chip_reg   <= s_chip;
      frac_reg   <= s_frac;
      rate_reg   <= s_rate;
      cphase_reg <= s_cphase;
      fcw_reg    <= s_fcw;
      time_reg   <= s_time;
      length_reg <= s_length;
      target_reg <= s_target;
      tag_reg    <= s_tag;
    end
  end

  // Sequence the request
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
      issue_reg <= {INDEX_W{1'b0}};
    end else begin
      case (phase_reg)
        PHASE_IDLE: if (accept) phase_reg <= PHASE_ELAPSED_LO;
        PHASE_ELAPSED_LO: phase_reg <= PHASE_ELAPSED_HI;
        PHASE_ELAPSED_HI: begin
          phase_reg <= PHASE_MULTIPLY;
          issue_reg <= PP_R0_D0;
        end
        PHASE_MULTIPLY: begin
          issue_reg <= issue_reg + 1'b1;
          if (issue_reg == PP_F0_D1) phase_reg <= PHASE_REDUCE;
        end
        PHASE_REDUCE: if (reduce_done) phase_reg <= PHASE_IDLE;
        default: phase_reg <= PHASE_IDLE;
      endcase
    end
  end

  // Form the elapsed time in two halves
  wire [HALF_W:0] elapsed_lo = {1'b0, target_reg[HALF_W-1:0]} - {1'b0, time_reg[HALF_W-1:0]};
  wire [HALF_W-1:0] elapsed_hi = target_reg[TIME_W-1:HALF_W] - time_reg[TIME_W-1:HALF_W] -
      {{(HALF_W - 1) {1'b0}}, borrow_reg};

  always @(posedge clk) begin
    if (phase_reg == PHASE_ELAPSED_LO) begin
      elapsed_reg[HALF_W-1:0] <= elapsed_lo[HALF_W-1:0];
      borrow_reg <= elapsed_lo[HALF_W];
    end
    if (phase_reg == PHASE_ELAPSED_HI) elapsed_reg[TIME_W-1:HALF_W] <= elapsed_hi;
  end

  // Cut the operands into limbs
  wire [OPERAND_W-1:0] rate0 = {1'b0, rate_reg[LIMB_W-1:0]};
  wire [OPERAND_W-1:0] rate1 = {1'b0, rate_reg[2*LIMB_W-1:LIMB_W]};
  wire [OPERAND_W-1:0] fcw0 = {1'b0, fcw_reg[LIMB_W-1:0]};
  wire [OPERAND_W-1:0] fcw1 = {3'b000, fcw_reg[31:LIMB_W]};
  wire [OPERAND_W-1:0] elapsed0 = {1'b0, elapsed_reg[LIMB_W-1:0]};
  wire [OPERAND_W-1:0] elapsed1 = {1'b0, elapsed_reg[2*LIMB_W-1:LIMB_W]};
  wire [OPERAND_W-1:0] elapsed2 = {
    {(OPERAND_W - TIME_W + 2 * LIMB_W) {elapsed_reg[TIME_W-1]}}, elapsed_reg[TIME_W-1:2*LIMB_W]
  };

  reg [OPERAND_W-1:0] select_a;
  reg [OPERAND_W-1:0] select_b;

  always @(*) begin
    case (issue_reg)
      PP_R0_D0: begin
        select_a = rate0;
        select_b = elapsed0;
      end
      PP_R0_D1: begin
        select_a = rate0;
        select_b = elapsed1;
      end
      PP_R1_D0: begin
        select_a = rate1;
        select_b = elapsed0;
      end
      PP_R0_D2: begin
        select_a = rate0;
        select_b = elapsed2;
      end
      PP_R1_D1: begin
        select_a = rate1;
        select_b = elapsed1;
      end
      PP_R1_D2: begin
        select_a = rate1;
        select_b = elapsed2;
      end
      PP_F0_D0: begin
        select_a = fcw0;
        select_b = elapsed0;
      end
      PP_F1_D0: begin
        select_a = fcw1;
        select_b = elapsed0;
      end
      default: begin
        select_a = fcw0;
        select_b = elapsed1;
      end
    endcase
  end

  // Issue one partial product per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      op_valid_reg   <= 1'b0;
      half_valid_reg <= 1'b0;
      prod_valid_reg <= 1'b0;
    end else begin
      op_valid_reg   <= phase_reg == PHASE_MULTIPLY;
      half_valid_reg <= op_valid_reg;
      prod_valid_reg <= half_valid_reg;
    end
  end

  // Multiply in two stages on the two halves of the second operand
  wire signed [SPLIT_W+1:0] mul_b_low = {2'b00, mul_b_reg[SPLIT_W-1:0]};
  wire signed [SPLIT_W-1:0] mul_b_high = mul_b_reg[OPERAND_W-1:SPLIT_W];
  wire signed [PRODUCT_W-1:0] low_wide = {
    {(PRODUCT_W - OPERAND_W - SPLIT_W - 1) {low_reg[OPERAND_W+SPLIT_W]}}, low_reg
  };
  wire signed [PRODUCT_W-1:0] high_wide = {high_reg, {SPLIT_W{1'b0}}};

  always @(posedge clk) begin
    op_index_reg   <= issue_reg;
    mul_a_reg      <= select_a;
    mul_b_reg      <= select_b;
    half_index_reg <= op_index_reg;
    low_reg        <= mul_a_reg * mul_b_low;
    high_reg       <= mul_a_reg * mul_b_high;
    prod_index_reg <= half_index_reg;
    product_reg    <= high_wide + low_wide;
  end

  // Accumulate the code phase by columns of 17 bits
  wire [BASE_W-1:0] base = {chip_reg, frac_reg};
  wire signed [ACC_W-1:0] product_wide = {
    {(ACC_W - PRODUCT_W) {product_reg[PRODUCT_W-1]}}, product_reg
  };
  wire signed [ACC_W-1:0] carry = acc_reg >>> LIMB_W;
  reg [ACC_W-1:0] column_base;

  always @(*) begin
    case (prod_index_reg)
      PP_R0_D1: column_base = {{(ACC_W - LIMB_W) {1'b0}}, base[2*LIMB_W-1:LIMB_W]};
      PP_R0_D2: column_base = {{(ACC_W - LIMB_W) {1'b0}}, base[3*LIMB_W-1:2*LIMB_W]};
      default:  column_base = {{(ACC_W - BASE_W + 3 * LIMB_W) {1'b0}}, base[BASE_W-1:3*LIMB_W]};
    endcase
  end

  always @(posedge clk) begin
    if (prod_valid_reg) begin
      case (prod_index_reg)
        PP_R0_D0: acc_reg <= product_wide + {{(ACC_W - LIMB_W) {1'b0}}, base[LIMB_W-1:0]};
        PP_R0_D1, PP_R0_D2, PP_R1_D2: acc_reg <= carry + column_base + product_wide;
        PP_R1_D0, PP_R1_D1: acc_reg <= acc_reg + product_wide;
        default: acc_reg <= acc_reg;
      endcase
      if (prod_index_reg == PP_R0_D1) digit0_reg <= acc_reg[LIMB_W-1:0];
      if (prod_index_reg == PP_R0_D2) digit1_reg <= acc_reg[LIMB_W-1:0];
      if (prod_index_reg == PP_R1_D2) digit2_reg <= acc_reg[LIMB_W-1:0];
    end
  end

  // Accumulate the carrier phase, low 32 bits only
  always @(posedge clk) begin
    if (prod_valid_reg) begin
      case (prod_index_reg)
        PP_F0_D0: cph_reg <= cphase_reg + product_reg[31:0];
        PP_F1_D0, PP_F0_D1: cph_reg <= cph_reg + {product_reg[31-LIMB_W:0], {LIMB_W{1'b0}}};
        default: cph_reg <= cph_reg;
      endcase
    end
  end

  // Reduce the whole chips modulo the length
  wire [REDUCE_W:0] whole = {
    acc_reg[REDUCE_W-LIMB_W-2:0], digit2_reg, digit1_reg[LIMB_W-1:LIMB_W-2]
  };
  wire [REDUCE_W-1:0] magnitude = whole[REDUCE_W] ? ~whole[REDUCE_W-1:0] : whole[REDUCE_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) total_ready_reg <= 1'b0;
    else total_ready_reg <= prod_valid_reg && prod_index_reg == PP_R1_D2;
  end

  always @(posedge clk) begin
    if (total_ready_reg) negative_reg <= whole[REDUCE_W];
  end

  xt_trk_modl #(
      .VALUE_W(REDUCE_W)
  ) u_modl (
      .clk   (clk),
      .rst_n (rst_n),
      .start (total_ready_reg),
      .value (magnitude),
      .length(length_reg),
      .done  (reduce_done),
      .result(reduce_result)
  );

  // Fold a negative count back into range
  wire [`XT_CODE_W-1:0] reflected = length_reg + ~reduce_result;

  always @(posedge clk) begin
    if (!rst_n) m_valid_reg <= 1'b0;
    else m_valid_reg <= reduce_done;
  end

  always @(posedge clk) begin
    if (reduce_done) begin
      m_chip_reg   <= negative_reg ? reflected : reduce_result;
      m_frac_reg   <= {digit1_reg[31-LIMB_W:0], digit0_reg};
      m_cphase_reg <= cph_reg;
      m_tag_reg    <= tag_reg;
    end
  end

  assign s_ready  = phase_reg == PHASE_IDLE;
  assign m_valid  = m_valid_reg;
  assign m_chip   = m_chip_reg;
  assign m_frac   = m_frac_reg;
  assign m_cphase = m_cphase_reg;
  assign m_tag    = m_tag_reg;

endmodule
