// Cell decision
`include "xt_defs.vh"

module xt_verify_decide (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    flush,
    input  wire [   `XT_JOB_W-1:0] job,
    input  wire                    s_pk_valid,
    input  wire [  `XT_DESC_W-1:0] s_pk_desc,
    input  wire [            13:0] s_pk_pos0,
    input  wire [            32:0] s_pk_val0,
    input  wire                    s_pk_pass0,
    input  wire [            13:0] s_pk_pos1,
    input  wire [            32:0] s_pk_val1,
    input  wire                    s_pk_pass1,
    input  wire [`XT_FR_EXP_W-1:0] s_pk_exp,
    input  wire                    verify_done,
    output wire                    m_cell_valid,
    output wire [            15:0] m_cell_step,
    output wire [             7:0] m_cell_bin,
    output wire                    m_cell_candidate,
    output wire                    cand_valid,
    output wire [             2:0] cand_ns,
    output wire [  `XT_CODE_W-1:0] cand_base,
    output wire [            31:0] cand_fcw,
    output wire [             7:0] cand_bin,
    output wire [             3:0] group_valid,
    output wire [         4*3-1:0] group_ns,
    output wire [        4*13-1:0] group_d,
    output wire [         4*8-1:0] group_jlo,
    output wire [         4*8-1:0] group_jhi
);

  localparam PEAKS = 4;
  localparam POS_W = 14;
  localparam D_W = 13;
  localparam EXP_W = 10;
  localparam MANT_W = 33;
  localparam J_W = 8;

  // Sequence states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_KEY = 4'd1;
  localparam [3:0] ST_DIST = 4'd2;
  localparam [3:0] ST_GROUP = 4'd3;
  localparam [3:0] ST_SHIFT = 4'd4;
  localparam [3:0] ST_RANGE = 4'd5;
  localparam [3:0] ST_ORDER = 4'd6;
  localparam [3:0] ST_OUT = 4'd7;
  localparam [3:0] ST_HOLD = 4'd8;

  integer i;
  integer j;

  // Job figures
  wire [3:0] log2n = job[`XT_JOB_LOG2N];
  wire [1:0] log2k = job[`XT_JOB_LOG2K];
  wire [`XT_F_W-1:0] job_f = job[`XT_JOB_F];
  wire [2:0] nth = job[`XT_JOB_NTH];
  wire folded = (job[`XT_JOB_LOG2P] != {`XT_LOG2P_W{1'b0}});
  wire [`XT_JOB_W-1:0] unused_job = job;
  wire [POS_W-1:0] n_pos = 14'd1 << log2n;
  wire [POS_W-1:0] n_mask = n_pos - 14'd1;
  wire [POS_W-1:0] frame_mask = {n_mask[POS_W-2:0], 1'b1};
  wire [POS_W-1:0] k_pos = 14'd1 << log2k;

  // Peaks agree within one chip at every K, so a peak split between two lags still agrees
  localparam [POS_W-1:0] AGREE_POS = 14'd1;
  wire signed [POS_W:0] half_pos = $signed({2'b00, n_pos[POS_W-1:1]});
  wire signed [J_W-1:0] f_s = $signed({2'b00, job_f});

  reg [3:0] state_reg;
  reg [3:0] state_next;

  // Stored channel 0 result
  reg held_reg;
  reg [`XT_DESC_W-1:0] held_desc_reg;
  reg [POS_W-1:0] held_pos0_reg;
  reg [32:0] held_val0_reg;
  reg held_pass0_reg;
  reg [POS_W-1:0] held_pos1_reg;
  reg [32:0] held_val1_reg;
  reg held_pass1_reg;
  reg [`XT_FR_EXP_W-1:0] held_exp_reg;

  // Working copy of the four peaks
  reg [POS_W-1:0] pos_reg[0:PEAKS-1];
  reg [32:0] val_reg[0:PEAKS-1];
  reg [`XT_FR_EXP_W-1:0] pexp_reg[0:PEAKS-1];
  reg [PEAKS-1:0] kept_reg;
  reg signed [EXP_W-1:0] key_exp_reg[0:PEAKS-1];
  reg [MANT_W-1:0] key_mant_reg[0:PEAKS-1];
  reg [POS_W-1:0] dist_reg[0:PEAKS-1][0:PEAKS-1];
  reg [1:0] apart_reg;
  reg [PEAKS-1:0] mask_reg[0:PEAKS-1];
  reg [PEAKS-1:0] str_reg[0:PEAKS-1];
  reg [PEAKS-1:0] distinct_reg;
  reg [2:0] size_reg[0:PEAKS-1];
  reg [1:0] leader_reg[0:PEAKS-1];
  reg signed [J_W-1:0] mlo_reg[0:PEAKS-1][0:PEAKS-1];
  reg signed [J_W-1:0] mhi_reg[0:PEAKS-1][0:PEAKS-1];
  reg signed [J_W-1:0] jlo_reg[0:PEAKS-1];
  reg signed [J_W-1:0] jhi_reg[0:PEAKS-1];
  reg [PEAKS-1:0] qual_reg;
  reg [2:0] cell_ns_reg;
  reg [`XT_DESC_W-1:0] cell_desc_reg;

  // Outputs
  reg cell_valid_reg;
  reg [15:0] cell_step_reg;
  reg [7:0] cell_bin_reg;
  reg cell_cand_reg;
  reg cand_valid_reg;
  reg [3:0] out_valid_reg;
  reg [2:0] out_ns_reg[0:PEAKS-1];
  reg [D_W-1:0] out_d_reg[0:PEAKS-1];
  reg signed [J_W-1:0] out_jlo_reg[0:PEAKS-1];
  reg signed [J_W-1:0] out_jhi_reg[0:PEAKS-1];

  wire [`XT_DESC_W-1:0] unused_desc = cell_desc_reg;

  // Pairing
  wire pk_chan = s_pk_desc[`XT_DESC_CHAN];
  wire pk_match = held_reg &&
      (s_pk_desc[`XT_DESC_STEP] == held_desc_reg[`XT_DESC_STEP]) &&
      (s_pk_desc[`XT_DESC_BIN] == held_desc_reg[`XT_DESC_BIN]);
  wire pk_take = s_pk_valid && (state_reg == ST_IDLE);
  wire pair_done = pk_take && pk_chan && pk_match;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE:  if (pair_done) state_next = ST_KEY;
      ST_KEY:   state_next = ST_DIST;
      ST_DIST:  state_next = ST_GROUP;
      ST_GROUP: state_next = ST_SHIFT;
      ST_SHIFT: state_next = ST_RANGE;
      ST_RANGE: state_next = ST_ORDER;
      ST_ORDER: state_next = ST_OUT;
      ST_OUT:   state_next = (qual_reg != 4'd0) ? ST_HOLD : ST_IDLE;
      ST_HOLD:  if (verify_done) state_next = ST_IDLE;
      default:  state_next = ST_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= ST_IDLE;
      held_reg  <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (pk_take) held_reg <= !pk_chan;
    end
  end

  // Hold channel 0 and collect the cell
  always @(posedge clk) begin
    if (pk_take && !pk_chan) begin
      held_desc_reg  <= s_pk_desc;
      held_pos0_reg  <= s_pk_pos0;
      held_val0_reg  <= s_pk_val0;
      held_pass0_reg <= s_pk_pass0;
      held_pos1_reg  <= s_pk_pos1;
      held_val1_reg  <= s_pk_val1;
      held_pass1_reg <= s_pk_pass1;
      held_exp_reg   <= s_pk_exp;
    end
    if (pair_done) begin
      cell_desc_reg <= held_desc_reg;
      pos_reg[0] <= held_pos0_reg;
      pos_reg[1] <= held_pos1_reg;
      pos_reg[2] <= s_pk_pos0;
      pos_reg[3] <= s_pk_pos1;
      val_reg[0] <= held_val0_reg;
      val_reg[1] <= held_val1_reg;
      val_reg[2] <= s_pk_val0;
      val_reg[3] <= s_pk_val1;
      pexp_reg[0] <= held_exp_reg;
      pexp_reg[1] <= held_exp_reg;
      pexp_reg[2] <= s_pk_exp;
      pexp_reg[3] <= s_pk_exp;
      kept_reg <= {s_pk_pass1, s_pk_pass0, held_pass1_reg, held_pass0_reg};
    end
  end

  // Normalize each power to exponent and mantissa
  function [5:0] lead_zeros;
    input [MANT_W-1:0] value;
    integer b;
    begin
      lead_zeros = 6'd33;
      for (b = 0; b < MANT_W; b = b + 1) begin
        if (value[b]) lead_zeros = 6'd32 - b[5:0];
      end
    end
  endfunction

  // Compare two normalized powers, zero mantissa lowest
  function stronger;
    input signed [EXP_W-1:0] exp_a;
    input [MANT_W-1:0] mant_a;
    input signed [EXP_W-1:0] exp_b;
    input [MANT_W-1:0] mant_b;
    begin
      if (mant_a == {MANT_W{1'b0}}) stronger = 1'b0;
      else if (mant_b == {MANT_W{1'b0}}) stronger = 1'b1;
      else if (exp_a != exp_b) stronger = (exp_a > exp_b);
      else stronger = (mant_a > mant_b);
    end
  endfunction

  // Rank of group a over group b
  function group_before;
    input [2:0] size_a;
    input [1:0] lead_a;
    input [1:0] index_a;
    input [2:0] size_b;
    input [1:0] lead_b;
    input [1:0] index_b;
    input a_over_b;
    input b_over_a;
    begin
      if (size_a != size_b) group_before = (size_a > size_b);
      else if (a_over_b) group_before = 1'b1;
      else if (b_over_a) group_before = 1'b0;
      else if (lead_a != lead_b) group_before = (lead_a < lead_b);
      else group_before = (index_a < index_b);
    end
  endfunction

  reg [5:0] lz;
  reg [PEAKS-1:0] agree;
  reg [2:0] count;
  reg [1:0] lead;
  reg dup;
  reg signed [J_W-1:0] low;
  reg signed [J_W-1:0] high;
  reg signed [J_W-1:0] member_low;
  reg signed [J_W-1:0] member_high;
  reg signed [J_W-1:0] member_shift;
  reg upper;
  reg signed [POS_W:0] lead_gap;
  reg [2:0] rank;
  reg [2:0] best_ns;
  reg [PEAKS-1:0] beats;

  reg signed [EXP_W-1:0] key_exp_next[0:PEAKS-1];
  reg [MANT_W-1:0] key_mant_next[0:PEAKS-1];
  reg [POS_W-1:0] dist_next[0:PEAKS-1][0:PEAKS-1];
  reg [1:0] apart_next;
  reg [POS_W-1:0] span;
  reg [PEAKS-1:0] mask_next[0:PEAKS-1];
  reg [PEAKS-1:0] str_next[0:PEAKS-1];
  reg [2:0] size_next[0:PEAKS-1];
  reg [1:0] leader_next[0:PEAKS-1];
  reg [PEAKS-1:0] distinct_next;
  reg signed [J_W-1:0] mlo_next[0:PEAKS-1][0:PEAKS-1];
  reg signed [J_W-1:0] mhi_next[0:PEAKS-1][0:PEAKS-1];
  reg signed [J_W-1:0] jlo_next[0:PEAKS-1];
  reg signed [J_W-1:0] jhi_next[0:PEAKS-1];
  reg [PEAKS-1:0] qual_next;
  reg [2:0] cell_ns_next;
  reg [2:0] rank_next[0:PEAKS-1];

  // Exponent and mantissa of every peak, and distances
  always @(*) begin
    for (i = 0; i < PEAKS; i = i + 1) begin
      lz = lead_zeros(val_reg[i]);
      key_mant_next[i] = val_reg[i] << lz;
      key_exp_next[i] = $signed({{2{pexp_reg[i][7]}}, pexp_reg[i]}) * 2 +
          $signed({4'd0, 6'd32 - lz});
      for (j = 0; j < PEAKS; j = j + 1) begin
        dist_next[i][j] = (pos_reg[i] - pos_reg[j]) & n_mask;
      end
    end
    for (i = 0; i < 2; i = i + 1) begin
      span = (pos_reg[2*i] - pos_reg[2*i+1]) & frame_mask;
      apart_next[i] = folded && (span > AGREE_POS) && (span < frame_mask);
    end
  end

  // Agreement masks and strength order
  always @(*) begin
    for (i = 0; i < PEAKS; i = i + 1) begin
      for (j = 0; j < PEAKS; j = j + 1) begin
        agree[j] = kept_reg[i] && kept_reg[j] &&
            ((dist_reg[i][j] <= AGREE_POS) || (((n_pos - dist_reg[i][j]) & n_mask) <= AGREE_POS));
        str_next[i][j] = stronger(key_exp_reg[i], key_mant_reg[i], key_exp_reg[j], key_mant_reg[j]);
      end
      mask_next[i] = agree;
    end
  end

  // Size, leader and duplicates of each group
  // A folded channel's two peaks that agree without being adjacent are N
  // apart, and the overlapping windows correlate them, so they count once.
  always @(*) begin
    for (i = 0; i < PEAKS; i = i + 1) begin
      count = 3'd0;
      lead  = i[1:0];
      dup   = 1'b0;
      for (j = 0; j < PEAKS; j = j + 1) begin
        if (mask_reg[i][j]) begin
          count = count + 3'd1;
          if (str_reg[j][lead] || (!str_reg[lead][j] && (j < lead))) lead = j[1:0];
        end
        if (j < i && kept_reg[j] && mask_reg[j] == mask_reg[i]) dup = 1'b1;
      end
      for (j = 0; j < 2; j = j + 1) begin
        if (apart_reg[j] && mask_reg[i][2*j] && mask_reg[i][2*j+1]) count = count - 3'd1;
      end
      size_next[i] = count;
      leader_next[i] = lead;
      distinct_next[i] = kept_reg[i] && !dup;
    end
  end

  // Range of each member in the reading of its group leader
  always @(*) begin
    for (i = 0; i < PEAKS; i = i + 1) begin
      for (j = 0; j < PEAKS; j = j + 1) begin
        upper = (pos_reg[j] >= n_pos) || (pos_reg[j] < k_pos);
        if (j < 2) begin
          member_low  = upper ? -8'sd1 : 8'sd0;
          member_high = upper ? f_s : f_s - 8'sd1;
        end else begin
          member_low  = upper ? -8'sd3 : -8'sd2;
          member_high = upper ? f_s - 8'sd2 : f_s - 8'sd3;
        end
        lead_gap = $signed({1'b0, pos_reg[leader_reg[i]] & n_mask}) -
            $signed({1'b0, pos_reg[j] & n_mask});
        if (lead_gap > half_pos) member_shift = 8'sd1;
        else if (lead_gap < -half_pos) member_shift = -8'sd1;
        else member_shift = 8'sd0;
        mlo_next[i][j] = member_low + member_shift;
        mhi_next[i][j] = member_high + member_shift;
      end
    end
  end

  // Segment range of each group
  always @(*) begin
    best_ns = 3'd0;
    for (i = 0; i < PEAKS; i = i + 1) begin
      low  = -8'sd1;
      high = f_s;
      for (j = 0; j < PEAKS; j = j + 1) begin
        if (mask_reg[i][j] && mlo_reg[i][j] > low) low = mlo_reg[i][j];
        if (mask_reg[i][j] && mhi_reg[i][j] < high) high = mhi_reg[i][j];
      end
      jlo_next[i]  = low;
      jhi_next[i]  = high;
      qual_next[i] = distinct_reg[i] && (size_reg[i] >= nth) && (low <= high);
      if (distinct_reg[i] && size_reg[i] > best_ns) best_ns = size_reg[i];
    end
    cell_ns_next = best_ns;
  end

  // Order the verified groups
  always @(*) begin
    for (i = 0; i < PEAKS; i = i + 1) begin
      rank = 3'd0;
      for (j = 0; j < PEAKS; j = j + 1) begin
        beats[j] = qual_reg[j] && (j != i) && group_before(
          size_reg[j],
          leader_reg[j],
          j[1:0],
          size_reg[i],
          leader_reg[i],
          i[1:0],
          str_reg[leader_reg[j]][leader_reg[i]],
          str_reg[leader_reg[i]][leader_reg[j]]
        );
        if (beats[j]) rank = rank + 3'd1;
      end
      rank_next[i] = rank;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_KEY) begin
      for (i = 0; i < PEAKS; i = i + 1) begin
        key_mant_reg[i] <= key_mant_next[i];
        key_exp_reg[i]  <= key_exp_next[i];
        for (j = 0; j < PEAKS; j = j + 1) dist_reg[i][j] <= dist_next[i][j];
      end
      apart_reg <= apart_next;
    end
    if (state_reg == ST_DIST) begin
      for (i = 0; i < PEAKS; i = i + 1) begin
        mask_reg[i] <= mask_next[i];
        str_reg[i]  <= str_next[i];
      end
    end
    if (state_reg == ST_GROUP) begin
      for (i = 0; i < PEAKS; i = i + 1) begin
        size_reg[i]   <= size_next[i];
        leader_reg[i] <= leader_next[i];
      end
      distinct_reg <= distinct_next;
    end
    if (state_reg == ST_SHIFT) begin
      for (i = 0; i < PEAKS; i = i + 1) begin
        for (j = 0; j < PEAKS; j = j + 1) begin
          mlo_reg[i][j] <= mlo_next[i][j];
          mhi_reg[i][j] <= mhi_next[i][j];
        end
      end
    end
    if (state_reg == ST_RANGE) begin
      for (i = 0; i < PEAKS; i = i + 1) begin
        jlo_reg[i] <= jlo_next[i];
        jhi_reg[i] <= jhi_next[i];
      end
      qual_reg <= qual_next;
      cell_ns_reg <= cell_ns_next;
    end
    if (state_reg == ST_ORDER) begin
      for (i = 0; i < PEAKS; i = i + 1) out_valid_reg[i] <= 1'b0;
      for (i = 0; i < PEAKS; i = i + 1) begin
        if (qual_reg[i]) begin
          out_valid_reg[rank_next[i][1:0]] <= 1'b1;
          out_ns_reg[rank_next[i][1:0]] <= size_reg[i];
          out_d_reg[rank_next[i][1:0]] <= pos_reg[leader_reg[i]][D_W-1:0] & n_mask[D_W-1:0];
          out_jlo_reg[rank_next[i][1:0]] <= jlo_reg[i];
          out_jhi_reg[rank_next[i][1:0]] <= jhi_reg[i];
        end
      end
    end
  end

  // Cell result
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cell_valid_reg <= 1'b0;
      cand_valid_reg <= 1'b0;
      cell_step_reg  <= 16'd0;
      cell_bin_reg   <= 8'd0;
      cell_cand_reg  <= 1'b0;
    end else begin
      cell_valid_reg <= (state_reg == ST_OUT);
      cand_valid_reg <= (state_reg == ST_OUT) && (qual_reg != 4'd0);
      if (state_reg == ST_OUT) begin
        cell_step_reg <= cell_desc_reg[`XT_DESC_STEP];
        cell_bin_reg  <= cell_desc_reg[`XT_DESC_BIN];
        cell_cand_reg <= (qual_reg != 4'd0);
      end
    end
  end

  assign m_cell_valid = cell_valid_reg;
  assign m_cell_step = cell_step_reg;
  assign m_cell_bin = cell_bin_reg;
  assign m_cell_candidate = cell_cand_reg;
  assign cand_valid = cand_valid_reg;
  assign cand_ns = cell_ns_reg;
  assign cand_base = cell_desc_reg[`XT_DESC_CODE_BASE];
  assign cand_fcw = cell_desc_reg[`XT_DESC_FCW];
  assign cand_bin = cell_desc_reg[`XT_DESC_BIN];

  genvar g;
  generate
    for (g = 0; g < PEAKS; g = g + 1) begin : g_out
      assign group_valid[g] = out_valid_reg[g];
      assign group_ns[3*g+:3] = out_ns_reg[g];
      assign group_d[13*g+:13] = out_d_reg[g];
      assign group_jlo[8*g+:8] = out_jlo_reg[g];
      assign group_jhi[8*g+:8] = out_jhi_reg[g];
    end
  endgenerate

endmodule
