// Time-domain correlator
`include "xt_defs.vh"

module xt_verify_corr (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`XT_CODE_CFG_W-1:0] cfg,
    input  wire [   `XT_LOG2K_W-1:0] log2k,
    input  wire                      load,
    input  wire [    `XT_CODE_W-1:0] load_state,
    input  wire [    `XT_CODE_W-1:0] load_phase,
    input  wire [               1:0] load_sub,
    input  wire                      clear,
    input  wire                      beat_valid,
    input  wire                      beat_start,
    input  wire                      beat_end,
    input  wire [              31:0] beat_data0,
    input  wire [              31:0] beat_data1,
    output wire [              31:0] metric
);

  localparam ACC_W = 32;
  localparam HALF_W = ACC_W / 2;
  localparam TERM_W = 17;
  localparam SUM_W = 18;

  // Code generator
  wire [1:0] chip;
  wire [`XT_CODE_W-1:0] gen_phase;
  reg [1:0] adv;
  reg [1:0] sub_reg;
  reg [1:0] sub_next;
  reg chip1_sel;

  xt_codegen_gen u_gen (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .load(load),
      .load_state(load_state),
      .load_phase(load_phase),
      .adv(adv),
      .chip(chip),
      .phase(gen_phase)
  );

  wire [`XT_CODE_W-1:0] unused_phase = gen_phase;

  // Step the sub-chip count by two samples per beat
  always @(*) begin
    adv = 2'd0;
    sub_next = sub_reg;
    chip1_sel = 1'b0;
    case (log2k)
      2'd0: begin
        adv = 2'd2;
        chip1_sel = 1'b1;
        sub_next = 2'd0;
      end
      2'd1: begin
        adv = 2'd1;
        chip1_sel = sub_reg[0];
        sub_next = sub_reg;
      end
      default: begin
        adv = {1'b0, sub_reg[1]};
        chip1_sel = (sub_reg == 2'd3);
        sub_next = sub_reg + 2'd2;
      end
    endcase
    if (!beat_valid) begin
      adv = 2'd0;
      sub_next = sub_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) sub_reg <= 2'd0;
    else if (load) sub_reg <= load_sub;
    else sub_reg <= sub_next;
  end

  // Apply the chip signs
  wire chip0 = chip[0];
  wire chip1 = chip1_sel ? chip[1] : chip[0];
  wire signed [TERM_W-1:0] i0 = {beat_data0[31], beat_data0[31:16]};
  wire signed [TERM_W-1:0] q0 = {beat_data0[15], beat_data0[15:0]};
  wire signed [TERM_W-1:0] i1 = {beat_data1[31], beat_data1[31:16]};
  wire signed [TERM_W-1:0] q1 = {beat_data1[15], beat_data1[15:0]};

  reg t_valid_reg;
  reg t_start_reg;
  reg t_end_reg;
  reg signed [TERM_W-1:0] t_i0_reg;
  reg signed [TERM_W-1:0] t_q0_reg;
  reg signed [TERM_W-1:0] t_i1_reg;
  reg signed [TERM_W-1:0] t_q1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      t_valid_reg <= 1'b0;
      t_start_reg <= 1'b0;
      t_end_reg   <= 1'b0;
    end else begin
      t_valid_reg <= beat_valid;
      t_start_reg <= beat_valid && beat_start;
      t_end_reg   <= beat_valid && beat_end;
    end
    t_i0_reg <= chip0 ? -i0 : i0;
    t_q0_reg <= chip0 ? -q0 : q0;
    t_i1_reg <= chip1 ? -i1 : i1;
    t_q1_reg <= chip1 ? -q1 : q1;
  end

  // Add the two samples of a beat
  reg s_valid_reg;
  reg s_start_reg;
  reg s_end_reg;
  reg signed [SUM_W-1:0] s_i_reg;
  reg signed [SUM_W-1:0] s_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_valid_reg <= 1'b0;
      s_start_reg <= 1'b0;
      s_end_reg   <= 1'b0;
    end else begin
      s_valid_reg <= t_valid_reg;
      s_start_reg <= t_start_reg;
      s_end_reg   <= t_end_reg;
    end
    s_i_reg <= {t_i0_reg[TERM_W-1], t_i0_reg} + {t_i1_reg[TERM_W-1], t_i1_reg};
    s_q_reg <= {t_q0_reg[TERM_W-1], t_q0_reg} + {t_q1_reg[TERM_W-1], t_q1_reg};
  end

  // Accumulate one sub-block
  reg signed [ACC_W-1:0] acc_i_reg;
  reg signed [ACC_W-1:0] acc_q_reg;
  reg dump_reg;
  wire signed [ACC_W-1:0] s_i_wide = {{(ACC_W - SUM_W) {s_i_reg[SUM_W-1]}}, s_i_reg};
  wire signed [ACC_W-1:0] s_q_wide = {{(ACC_W - SUM_W) {s_q_reg[SUM_W-1]}}, s_q_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_reg <= 1'b0;
    end else begin
      dump_reg <= s_valid_reg && s_end_reg;
    end
    if (s_valid_reg) begin
      acc_i_reg <= s_start_reg ? s_i_wide : acc_i_reg + s_i_wide;
      acc_q_reg <= s_start_reg ? s_q_wide : acc_q_reg + s_q_wide;
    end
  end

  // Sub-block magnitude
  reg abs_valid_reg;
  reg [ACC_W-1:0] abs_i_reg;
  reg [ACC_W-1:0] abs_q_reg;

  always @(posedge clk) begin
    if (!rst_n) abs_valid_reg <= 1'b0;
    else abs_valid_reg <= dump_reg;
    abs_i_reg <= acc_i_reg[ACC_W-1] ? $unsigned(-acc_i_reg) : $unsigned(acc_i_reg);
    abs_q_reg <= acc_q_reg[ACC_W-1] ? $unsigned(-acc_q_reg) : $unsigned(acc_q_reg);
  end

  // Sort into larger and smaller component
  reg sort_valid_reg;
  reg [ACC_W-1:0] hi_reg;
  reg [ACC_W-1:0] lo_reg;

  always @(posedge clk) begin
    if (!rst_n) sort_valid_reg <= 1'b0;
    else sort_valid_reg <= abs_valid_reg;
    hi_reg <= (abs_i_reg >= abs_q_reg) ? abs_i_reg : abs_q_reg;
    lo_reg <= (abs_i_reg >= abs_q_reg) ? abs_q_reg : abs_i_reg;
  end

  // Form 7/8 of the larger and 1/2 of the smaller
  // The blend beats the larger component exactly when lo/2 >= hi/8, so that
  // choice is made here and the blend add can spread over the next two stages.
  reg scale_valid_reg;
  reg [ACC_W-1:0] scale_hi_reg;
  reg [ACC_W-1:0] scale_lo_reg;
  reg [ACC_W-1:0] keep_hi_reg;
  reg scale_take_reg;

  always @(posedge clk) begin
    if (!rst_n) scale_valid_reg <= 1'b0;
    else scale_valid_reg <= sort_valid_reg;
    scale_hi_reg   <= hi_reg - (hi_reg >> 3);
    scale_lo_reg   <= lo_reg >> 1;
    keep_hi_reg    <= hi_reg;
    scale_take_reg <= (lo_reg >> 1) >= (hi_reg >> 3);
  end

  // Add the low halves of the two parts
  reg blend_valid_reg;
  reg [HALF_W:0] blend_lo_reg;
  reg [ACC_W-HALF_W-1:0] blend_a_reg;
  reg [ACC_W-HALF_W-1:0] blend_b_reg;
  reg [ACC_W-1:0] blend_hi_reg;
  reg blend_take_reg;

  always @(posedge clk) begin
    if (!rst_n) blend_valid_reg <= 1'b0;
    else blend_valid_reg <= scale_valid_reg;
    blend_lo_reg   <= {1'b0, scale_hi_reg[HALF_W-1:0]} + {1'b0, scale_lo_reg[HALF_W-1:0]};
    blend_a_reg    <= scale_hi_reg[ACC_W-1:HALF_W];
    blend_b_reg    <= scale_lo_reg[ACC_W-1:HALF_W];
    blend_hi_reg   <= keep_hi_reg;
    blend_take_reg <= scale_take_reg;
  end

  // Add the high halves and keep the larger of the blend and the larger component
  reg add_valid_reg;
  reg [ACC_W:0] mag_reg;
  reg [ACC_W-1:0] metric_reg;
  wire [ACC_W:0] metric_sum = {1'b0, metric_reg} + mag_reg;
  wire [ACC_W-HALF_W:0] blend_upper = {1'b0, blend_a_reg} + {1'b0, blend_b_reg} +
      {{(ACC_W - HALF_W) {1'b0}}, blend_lo_reg[HALF_W]};
  wire [ACC_W:0] blend = {blend_upper, blend_lo_reg[HALF_W-1:0]};

  always @(posedge clk) begin
    if (!rst_n) add_valid_reg <= 1'b0;
    else add_valid_reg <= blend_valid_reg;
    mag_reg <= blend_take_reg ? blend : {1'b0, blend_hi_reg};
  end

  // Sum the sub-block magnitudes, saturating
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      metric_reg <= {ACC_W{1'b0}};
    end else if (add_valid_reg) begin
      metric_reg <= metric_sum[ACC_W] ? {ACC_W{1'b1}} : metric_sum[ACC_W-1:0];
    end
  end

  assign metric = metric_reg;

endmodule
