// Code jump engine
`include "xt_defs.vh"

module xt_codegen_jump (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire [               `XT_JUMP_CLIENTS-1:0] s_jreq_valid,
    output wire [               `XT_JUMP_CLIENTS-1:0] s_jreq_ready,
    input  wire [`XT_JUMP_CLIENTS*`XT_CODE_CFG_W-1:0] s_jreq_cfg,
    input  wire [    `XT_JUMP_CLIENTS*`XT_CODE_W-1:0] s_jreq_phase,
    output wire [               `XT_JUMP_CLIENTS-1:0] m_jresp_valid,
    output wire [                     `XT_CODE_W-1:0] m_jresp_state,
    output wire [                     `XT_CODE_W-1:0] m_jresp_phase
);

  localparam W = `XT_CODE_W;
  localparam C = `XT_JUMP_CLIENTS;
  localparam CFG_W = `XT_CODE_CFG_W;
  localparam SEQ_W = 2 * W - 1;
  localparam [W-1:0] ONE = 1;
  localparam [3:0] BUILD_LAST = 4'd12;
  localparam [3:0] WINDOW_STEPS = 4'd12;

  // Front station states
  localparam [1:0] A_IDLE = 2'd0;
  localparam [1:0] A_SETUP = 2'd1;
  localparam [1:0] A_RUN = 2'd2;
  localparam [1:0] A_READY = 2'd3;

  // Back station states
  localparam [1:0] B_IDLE = 2'd0;
  localparam [1:0] B_POWER = 2'd1;
  localparam [1:0] B_COMBINE = 2'd2;

  integer i;
  integer k;

  // Multiply by x modulo the characteristic polynomial
  function [W-1:0] times_x;
    input [W-1:0] value;
    input [W-1:0] mask;
    input [W-1:0] top;
    input [W-1:0] low;
    begin
      times_x = ((value << 1) & low) ^ (mask & {W{|(value & top)}});
    end
  endfunction

  // Find the highest set bit
  function [4:0] highest_bit;
    input [W-1:0] value;
    integer n;
    begin
      highest_bit = 5'd0;
      for (n = 0; n < W; n = n + 1) if (value[n]) highest_bit = n[4:0];
    end
  endfunction

  // Grant by fixed priority, lowest client first
  reg  [  1:0] a_state_reg;
  reg  [  1:0] b_state_reg;
  wire         b_free = (b_state_reg == B_IDLE) || (b_state_reg == B_COMBINE);
  wire         handoff = (a_state_reg == A_READY) && b_free;
  wire         a_free = (a_state_reg == A_IDLE) || handoff;

  reg  [C-1:0] grant;
  always @(*) begin
    grant = {C{1'b0}};
    for (i = C - 1; i >= 0; i = i - 1) begin
      if (s_jreq_valid[i]) grant = ONE[C-1:0] << i;
    end
    if (!a_free) grant = {C{1'b0}};
  end

  assign s_jreq_ready = grant;

  reg [CFG_W-1:0] grant_cfg;
  reg [    W-1:0] grant_phase;
  always @(*) begin
    grant_cfg   = s_jreq_cfg[CFG_W-1:0];
    grant_phase = s_jreq_phase[W-1:0];
    for (i = 0; i < C; i = i + 1) begin
      if (grant[i]) begin
        grant_cfg   = s_jreq_cfg[i*CFG_W+:CFG_W];
        grant_phase = s_jreq_phase[i*W+:W];
      end
    end
  end

  // Front station reduces the phase and builds the tables
  reg  [        C-1:0] req_client_reg;
  reg  [        W-1:0] req_taps_reg;
  reg  [`XT_DEG_W-1:0] req_degree_reg;
  reg  [        W-1:0] req_init_reg;
  reg  [        W-1:0] req_length_reg;
  reg  [        W-1:0] req_phase_reg;

  reg  [        W-1:0] a_mask_reg;
  reg  [        W-1:0] a_top_reg;
  reg  [        W-1:0] a_low_reg;
  reg                  a_tap1_reg;
  reg  [          4:0] a_msbl_reg;
  reg  [        W-1:0] a_rem_reg;
  reg  [        W-1:0] a_div_reg;
  reg  [          5:0] a_div_count_reg;
  reg                  a_building_reg;
  reg  [          3:0] a_build_reg;
  reg  [        W-1:0] a_cur_reg;
  reg  [        W-1:0] a_window_reg;
  reg  [        W-2:0] a_seqlo_reg;
  reg  [        W-1:0] a_rows_reg                                                    [0:W-1];

  reg                  tag_valid_reg;
  reg  [        W-1:0] tag_taps_reg;
  reg  [`XT_DEG_W-1:0] tag_degree_reg;
  reg  [        W-1:0] tag_init_reg;

  // Decode the requested configuration
  wire [         31:0] req_degree_wide = {{(32 - `XT_DEG_W) {1'b0}}, req_degree_reg};
  wire [         31:0] req_taps_pad = {{(32 - W) {1'b0}}, req_taps_reg};
  reg  [        W-1:0] setup_mask;
  reg  [        W-1:0] setup_top;
  reg  [        W-1:0] setup_low;
  always @(*) begin
    setup_mask = {W{1'b0}};
    setup_top  = {W{1'b0}};
    setup_low  = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (i < req_degree_wide) begin
        setup_low[i]  = 1'b1;
        setup_mask[i] = req_taps_pad[req_degree_reg-5'd1-i[`XT_DEG_W-1:0]];
      end
      if (i == req_degree_wide - 1) setup_top[i] = 1'b1;
    end
  end

  // Align the length under the phase for shift and subtract
  wire [4:0] setup_msbl = highest_bit(req_length_reg);
  wire [4:0] setup_msbp = highest_bit(req_phase_reg);
  wire setup_reduce = (setup_msbp >= setup_msbl);
  wire [4:0] setup_shift = setup_msbp - setup_msbl;
  wire       setup_hit = tag_valid_reg && (tag_taps_reg == req_taps_reg) &&
      (tag_degree_reg == req_degree_reg) && (tag_init_reg == req_init_reg);

  // Subtract once per cycle
  wire [W:0] div_diff = {1'b0, a_rem_reg} - {1'b0, a_div_reg};
  wire div_active = (a_div_count_reg != 6'd0);

  // Build two squaring rows and two sequence chips per cycle
  wire [W-1:0] cur_x1 = times_x(a_cur_reg, a_mask_reg, a_top_reg, a_low_reg);
  wire [W-1:0] cur_x2 = times_x(cur_x1, a_mask_reg, a_top_reg, a_low_reg);
  wire [W-1:0] cur_x3 = times_x(cur_x2, a_mask_reg, a_top_reg, a_low_reg);
  wire [W-1:0] cur_x4 = times_x(cur_x3, a_mask_reg, a_top_reg, a_low_reg);
  wire window_fb1 = ^(a_mask_reg & a_window_reg);
  wire window_fb2 = (^(a_mask_reg & (a_window_reg >> 1))) ^ (a_tap1_reg & window_fb1);
  wire [W-1:0] window_step2 = (a_window_reg >> 2) | ((a_top_reg >> 1) & {W{window_fb1}}) |
      (a_top_reg & {W{window_fb2}});

  always @(posedge clk) begin
    if (!rst_n) begin
      a_state_reg     <= A_IDLE;
      req_client_reg  <= {C{1'b0}};
      a_div_count_reg <= 6'd0;
      a_building_reg  <= 1'b0;
      a_build_reg     <= 4'd0;
      tag_valid_reg   <= 1'b0;
    end else begin
      // Accept a request
      if (|grant) begin
        a_state_reg    <= A_SETUP;
        req_client_reg <= grant;
        req_taps_reg   <= grant_cfg[`XT_CODE_TAPS];
        req_degree_reg <= grant_cfg[`XT_CODE_DEGREE];
        req_init_reg   <= grant_cfg[`XT_CODE_INIT];
        req_length_reg <= grant_cfg[`XT_CODE_LENGTH];
        req_phase_reg  <= grant_phase;
      end else if (handoff) begin
        a_state_reg <= A_IDLE;
      end

      // Decode and start
      if (a_state_reg == A_SETUP) begin
        a_state_reg     <= A_RUN;
        a_mask_reg      <= setup_mask;
        a_top_reg       <= setup_top;
        a_low_reg       <= setup_low;
        a_tap1_reg      <= req_taps_reg[0];
        a_msbl_reg      <= setup_msbl;
        a_rem_reg       <= req_phase_reg;
        a_div_reg       <= req_length_reg << setup_shift;
        a_div_count_reg <= setup_reduce ? {1'b0, setup_shift} + 6'd1 : 6'd0;
        a_build_reg     <= 4'd0;
        if (!setup_hit) begin
          a_cur_reg      <= ONE;
          a_window_reg   <= req_init_reg & setup_low;
          a_building_reg <= 1'b1;
          tag_valid_reg  <= 1'b0;
          tag_taps_reg   <= req_taps_reg;
          tag_degree_reg <= req_degree_reg;
          tag_init_reg   <= req_init_reg;
        end
      end

      // Reduce and build
      if (a_state_reg == A_RUN) begin
        if (div_active) begin
          if (!div_diff[W]) a_rem_reg <= div_diff[W-1:0];
          a_div_reg       <= a_div_reg >> 1;
          a_div_count_reg <= a_div_count_reg - 6'd1;
        end
        if (a_building_reg) begin
          a_cur_reg   <= cur_x4;
          a_build_reg <= a_build_reg + 4'd1;
          if (a_build_reg < WINDOW_STEPS) begin
            a_window_reg <= window_step2;
            a_seqlo_reg  <= {a_window_reg[1:0], a_seqlo_reg[W-2:2]};
          end
          if (a_build_reg == BUILD_LAST) begin
            a_building_reg <= 1'b0;
            tag_valid_reg  <= 1'b1;
          end
        end
        if (!a_building_reg && !div_active) a_state_reg <= A_READY;
      end
    end
  end

  // Store the rows of x^(2i) modulo the characteristic polynomial
  always @(posedge clk) begin
    if (a_state_reg == A_RUN && a_building_reg) begin
      for (i = 0; i < W; i = i + 1) begin
        if (i[4:1] == a_build_reg) a_rows_reg[i] <= i[0] ? cur_x2 : a_cur_reg;
      end
    end
  end

  // Back station squares and multiplies, then combines the first windows
  reg  [    C-1:0] b_client_reg;
  reg  [    W-1:0] b_rows_reg                             [0:W-1];
  reg  [SEQ_W-1:0] b_seq_reg;
  reg  [    W-1:0] b_mask_reg;
  reg  [    W-1:0] b_top_reg;
  reg  [    W-1:0] b_low_reg;
  reg  [      W:0] b_m_reg;
  reg  [      4:0] b_bit_reg;
  reg  [    W-1:0] b_power_reg;

  reg  [    C-1:0] resp_valid_reg;
  reg  [    W-1:0] resp_state_reg;
  reg  [    W-1:0] resp_phase_reg;

  // Take two exponent bits per cycle, most significant first
  reg  [    W-1:0] square1;
  reg  [    W-1:0] power1;
  reg  [    W-1:0] square2;
  reg  [    W-1:0] power2;
  reg  [    W-1:0] combined;

  // Pad the exponent to the reach of the 5-bit bit pointer
  wire [     31:0] b_m_pad = {{(31 - W) {1'b0}}, b_m_reg};

  always @(*) begin
    square1 = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) square1 = square1 ^ (b_rows_reg[i] & {W{b_power_reg[i]}});
    power1  = b_m_pad[b_bit_reg] ? times_x(square1, b_mask_reg, b_top_reg, b_low_reg) : square1;
    square2 = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) square2 = square2 ^ (b_rows_reg[i] & {W{power1[i]}});
    power2 = b_m_pad[b_bit_reg-5'd1] ? times_x(square2, b_mask_reg, b_top_reg, b_low_reg) : square2;
    for (k = 0; k < W; k = k + 1) combined[k] = b_low_reg[k] & (^(b_power_reg & b_seq_reg[k+:W]));
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_state_reg    <= B_IDLE;
      b_client_reg   <= {C{1'b0}};
      resp_valid_reg <= {C{1'b0}};
      resp_state_reg <= {W{1'b0}};
      resp_phase_reg <= {W{1'b0}};
    end else begin
      resp_valid_reg <= {C{1'b0}};

      // Answer the client
      if (b_state_reg == B_COMBINE) begin
        b_state_reg    <= B_IDLE;
        resp_valid_reg <= b_client_reg;
        resp_state_reg <= combined;
        resp_phase_reg <= b_m_reg[W-1:0];
      end

      // Raise x to the reduced phase
      if (b_state_reg == B_POWER) begin
        b_power_reg <= power2;
        b_bit_reg   <= b_bit_reg - 5'd2;
        if (b_bit_reg == 5'd1) b_state_reg <= B_COMBINE;
      end

      // Take over from the front station
      if (handoff) begin
        b_state_reg  <= B_POWER;
        b_client_reg <= req_client_reg;
        b_seq_reg    <= {a_window_reg, a_seqlo_reg};
        b_mask_reg   <= a_mask_reg;
        b_top_reg    <= a_top_reg;
        b_low_reg    <= a_low_reg;
        b_m_reg      <= {1'b0, a_rem_reg};
        b_bit_reg    <= a_msbl_reg | 5'd1;
        b_power_reg  <= ONE;
      end
    end
  end

  always @(posedge clk) begin
    if (handoff) begin
      for (i = 0; i < W; i = i + 1) b_rows_reg[i] <= a_rows_reg[i];
    end
  end

  assign m_jresp_valid = resp_valid_reg;
  assign m_jresp_state = resp_state_reg;
  assign m_jresp_phase = resp_phase_reg;

endmodule
