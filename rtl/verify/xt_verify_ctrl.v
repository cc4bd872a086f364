// Verification control
`include "xt_defs.vh"

module xt_verify_ctrl (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      flush,
    input  wire [     `XT_JOB_W-1:0] job,
    input  wire [`XT_CODE_CFG_W-1:0] code_cfg,
    input  wire                      cand_valid,
    input  wire [               2:0] cand_ns,
    input  wire [    `XT_CODE_W-1:0] cand_base,
    input  wire [              31:0] cand_fcw,
    input  wire [               7:0] cand_bin,
    input  wire [               3:0] group_valid,
    input  wire [           4*3-1:0] group_ns,
    input  wire [          4*13-1:0] group_d,
    input  wire [           4*8-1:0] group_jlo,
    input  wire [           4*8-1:0] group_jhi,
    input  wire                      verify_grant,
    output wire                      m_vcmd_valid,
    input  wire                      m_vcmd_ready,
    output wire [              31:0] m_vcmd_fcw,
    input  wire                      stream_last,
    output wire                      m_jreq_valid,
    input  wire                      m_jreq_ready,
    output wire [    `XT_CODE_W-1:0] m_jreq_phase,
    input  wire                      s_jresp_valid,
    input  wire [    `XT_CODE_W-1:0] s_jresp_state,
    input  wire [    `XT_CODE_W-1:0] s_jresp_phase,
    output wire [               7:0] corr_load,
    output wire [    `XT_CODE_W-1:0] corr_state,
    output wire [    `XT_CODE_W-1:0] corr_phase,
    output wire [               1:0] corr_sub,
    output wire                      corr_clear,
    input  wire [          8*32-1:0] corr_metric,
    output wire                      verify_done,
    output wire                      m_vdone_valid,
    output wire                      m_vdone_confirmed,
    output wire [    `XT_CODE_W-1:0] m_vdone_chips,
    output wire [               7:0] m_vdone_frac,
    output wire [               7:0] m_vdone_segment,
    output wire [               2:0] m_vdone_ns,
    output wire [               7:0] m_vdone_bin,
    output wire [              31:0] m_vdone_fcw,
    output wire [              31:0] m_vdone_metric
);

  localparam W = `XT_CODE_W;
  localparam METRIC_W = 32;
  localparam DRAIN = 4'd12;

  // Control states
  localparam [4:0] S_IDLE = 5'd0;
  localparam [4:0] S_GRANT = 5'd1;
  localparam [4:0] S_GROUP = 5'd2;
  localparam [4:0] S_NMOD = 5'd3;
  localparam [4:0] S_R1 = 5'd4;
  localparam [4:0] S_CM1 = 5'd5;
  localparam [4:0] S_ADV = 5'd6;
  localparam [4:0] S_ADV2 = 5'd7;
  localparam [4:0] S_SEG_SETUP = 5'd8;
  localparam [4:0] S_JREQ = 5'd9;
  localparam [4:0] S_JWAIT = 5'd10;
  localparam [4:0] S_VCMD = 5'd11;
  localparam [4:0] S_STREAM = 5'd12;
  localparam [4:0] S_DRAIN = 5'd13;
  localparam [4:0] S_COLLECT = 5'd14;
  localparam [4:0] S_JUDGE = 5'd15;
  localparam [4:0] S_REF_INIT = 5'd16;
  localparam [4:0] S_REF_SETUP = 5'd17;
  localparam [4:0] S_RPHASE = 5'd18;
  localparam [4:0] S_RPHASE_WAIT = 5'd19;
  localparam [4:0] S_FRAC = 5'd20;
  localparam [4:0] S_FRAC_WAIT = 5'd21;
  localparam [4:0] S_CHIPS = 5'd22;
  localparam [4:0] S_CHIPS_WAIT = 5'd23;
  localparam [4:0] S_DONE = 5'd24;

  // Job figures
  wire [3:0] log2n = job[`XT_JOB_LOG2N];
  wire [1:0] log2k = job[`XT_JOB_LOG2K];
  wire [31:0] conf_thr = job[`XT_JOB_CONF_THR];
  wire [31:0] step_fcw = job[`XT_JOB_STEP_FCW];
  wire [`XT_JOB_W-1:0] unused_job = job;
  wire [W-1:0] length = code_cfg[`XT_CODE_LENGTH];
  wire [`XT_CODE_CFG_W-1:0] unused_cfg = code_cfg;
  wire [W-1:0] n_chips = 25'd1 << log2n;
  wire signed [3:0] k_s = $signed(4'd1 << log2k);

  reg [4:0] state_reg;
  reg [4:0] state_next;
  reg [4:0] after_adv_reg;
  reg refine_reg;

  // Cell and group
  reg [2:0] cell_ns_reg;
  reg [W-1:0] base_reg;
  reg [31:0] fcw_reg;
  reg [7:0] bin_reg;
  reg [1:0] group_reg;
  wire [2:0] g_ns = group_ns[3*group_reg+:3];
  wire [12:0] g_d = group_d[13*group_reg+:13];
  wire signed [7:0] g_jlo = $signed(group_jlo[8*group_reg+:8]);
  wire signed [7:0] g_jhi = $signed(group_jhi[8*group_reg+:8]);

  // Phase arithmetic
  reg modl_start;
  reg [27:0] modl_value;
  wire modl_done;
  wire modl_busy;
  wire [W-1:0] modl_result;
  reg [W-1:0] nmod_reg;
  reg [W-1:0] phase_reg;
  reg [W-1:0] sum_reg;
  reg [W+1:0] wrap_reg;
  reg signed [7:0] j_reg;
  reg [2:0] slot_reg;
  reg [3:0] active_reg;
  reg last_slot_reg;
  reg signed [7:0] pass_j0_reg;
  reg [W-1:0] slot_phase_reg[0:7];
  reg [3:0] drain_reg;
  reg [2:0] index_reg;

  // Segment winner
  reg have_best_reg;
  reg [METRIC_W-1:0] best_metric_reg;
  reg signed [7:0] best_j_reg;
  reg [W-1:0] best_phase_reg;
  reg [2:0] best_ns_reg;

  // Refinement
  reg [1:0] rbin_reg;
  reg signed [3:0] off_reg;
  reg signed [3:0] pass_o0_reg;
  reg [1:0] sub_reg;
  reg have_rbest_reg;
  reg [METRIC_W-1:0] rbest_reg;
  reg signed [3:0] rbest_off_reg;
  reg [1:0] rbest_bin_reg;
  reg [METRIC_W-1:0] minus_reg;
  reg [METRIC_W-1:0] plus_reg;
  reg pending_reg;
  reg [METRIC_W-1:0] prev_reg;

  // Fraction and result
  reg frac_start;
  wire frac_done;
  wire [7:0] frac_q;
  reg [33:0] num_reg;
  reg [34:0] den_reg;
  reg neg_reg;
  reg signed [11:0] toff_reg;
  reg [W-1:0] chips_reg;
  reg vdone_reg;
  reg confirmed_reg;

  wire signed [3:0] off_first = -(k_s + 4'sd1);
  wire signed [3:0] off_last = k_s + 4'sd1;
  wire signed [3:0] off_floor = off_reg >>> log2k;
  wire [1:0] off_mod = off_reg[1:0] & ((2'd1 << log2k) - 2'd1);
  wire [METRIC_W-1:0] metric_now = corr_metric[METRIC_W*index_reg+:METRIC_W];
  wire signed [3:0] index_off = pass_o0_reg + $signed({1'b0, index_reg});
  wire in_window = (index_off >= -k_s) && (index_off <= k_s);
  wire [31:0] bin_fcw = (rbin_reg == 2'd1) ? fcw_reg - step_fcw : (rbin_reg == 2'd2) ? fcw_reg + step_fcw : fcw_reg;
  wire [31:0] pass_fcw = refine_reg ? bin_fcw : fcw_reg;
  wire [METRIC_W-1:0] lo_m = (minus_reg < plus_reg) ? minus_reg : plus_reg;
  wire [METRIC_W-1:0] hi_m = (minus_reg < plus_reg) ? plus_reg : minus_reg;
  wire signed [11:0] off_scaled = $signed({{8{rbest_off_reg[3]}}, rbest_off_reg}) <<< 8;
  wire signed [11:0] frac_signed = neg_reg ? -$signed({4'd0, frac_q}) : $signed({4'd0, frac_q});
  wire signed [11:0] theta_sum = off_scaled + frac_signed;
  wire signed [11:0] chips_off = toff_reg >>> 8;

  xt_verify_modl u_modl (
      .clk(clk),
      .rst_n(rst_n),
      .start(modl_start),
      .value(modl_value),
      .length(length),
      .busy(modl_busy),
      .done(modl_done),
      .result(modl_result)
  );

  xt_verify_frac u_frac (
      .clk(clk),
      .rst_n(rst_n),
      .start(frac_start),
      .num(num_reg),
      .den(den_reg),
      .done(frac_done),
      .quotient(frac_q)
  );

  wire unused_busy = modl_busy;

  // Start the reducer at the entry of each phase step
  always @(*) begin
    modl_start = 1'b0;
    modl_value = 28'd0;
    case (state_reg)
      S_GROUP: begin
        modl_start = 1'b1;
        modl_value = {3'd0, n_chips};
      end
      S_NMOD: begin
        modl_start = modl_done;
        modl_value = {15'd0, g_d} + {3'd0, n_chips};
      end
      S_R1: begin
        modl_start = modl_done;
        modl_value = {3'd0, base_reg} + {3'd0, length} - {3'd0, modl_result};
      end
      S_RPHASE: begin
        modl_start = 1'b1;
        modl_value = {3'd0, best_phase_reg} + {2'd0, length, 1'b0} +
            {{24{off_floor[3]}}, off_floor};
      end
      S_CHIPS: begin
        modl_start = 1'b1;
        modl_value = {3'd0, best_phase_reg} + {1'b0, length, 2'b00} +
            {{16{chips_off[11]}}, chips_off};
      end
      default: ;
    endcase
  end

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: if (cand_valid) state_next = S_GRANT;
      S_GRANT: if (verify_grant) state_next = S_GROUP;
      S_GROUP: state_next = S_NMOD;
      S_NMOD: if (modl_done) state_next = S_R1;
      S_R1: if (modl_done) state_next = S_CM1;
      S_CM1: if (modl_done) state_next = (g_jlo == -8'sd1) ? S_SEG_SETUP : S_ADV;
      S_ADV: state_next = S_ADV2;
      S_ADV2: state_next = after_adv_reg;
      S_SEG_SETUP: state_next = S_JREQ;
      S_JREQ: if (m_jreq_ready) state_next = S_JWAIT;
      S_JWAIT:
      if (s_jresp_valid) begin
        if (refine_reg) state_next = last_slot_reg ? S_VCMD : S_RPHASE;
        else state_next = S_ADV;
      end
      S_VCMD: if (m_vcmd_ready) state_next = S_STREAM;
      S_STREAM: if (stream_last) state_next = S_DRAIN;
      S_DRAIN: if (drain_reg == 4'd0) state_next = S_COLLECT;
      S_COLLECT:
      if ({1'b0, index_reg} == active_reg - 4'd1) begin
        if (!refine_reg) state_next = (j_reg <= g_jhi) ? S_SEG_SETUP : S_JUDGE;
        else if (off_reg <= off_last || rbin_reg != 2'd2) state_next = S_REF_SETUP;
        else state_next = S_FRAC;
      end
      S_JUDGE:
      if (best_metric_reg >= conf_thr) state_next = S_REF_INIT;
      else if (group_reg != 2'd3 && group_valid[group_reg+2'd1]) state_next = S_GROUP;
      else state_next = S_DONE;
      S_REF_INIT: state_next = S_REF_SETUP;
      S_REF_SETUP: state_next = S_RPHASE;
      S_RPHASE: state_next = S_RPHASE_WAIT;
      S_RPHASE_WAIT: if (modl_done) state_next = S_JREQ;
      S_FRAC: state_next = S_FRAC_WAIT;
      S_FRAC_WAIT: if (frac_done) state_next = S_CHIPS;
      S_CHIPS: state_next = S_CHIPS_WAIT;
      S_CHIPS_WAIT: if (modl_done) state_next = S_DONE;
      S_DONE: state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= S_IDLE;
      vdone_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      vdone_reg <= (state_reg == S_DONE);
    end
  end

  // Datapath of the sequence
  always @(posedge clk) begin
    frac_start <= 1'b0;
    case (state_reg)
      S_IDLE: begin
        if (cand_valid) begin
          cell_ns_reg <= cand_ns;
          base_reg <= cand_base;
          fcw_reg <= cand_fcw;
          bin_reg <= cand_bin;
          group_reg <= 2'd0;
          refine_reg <= 1'b0;
          confirmed_reg <= 1'b0;
        end
      end
      S_NMOD: if (modl_done) nmod_reg <= modl_result;
      S_CM1: begin
        if (modl_done) begin
          phase_reg <= modl_result;
          j_reg <= -8'sd1;
          after_adv_reg <= S_SEG_SETUP;
          have_best_reg <= 1'b0;
          best_metric_reg <= {METRIC_W{1'b0}};
          best_j_reg <= g_jlo;
          best_ns_reg <= g_ns;
        end
      end
      // Form the sum and the wrapped sum together, then pick by the sign
      S_ADV: begin
        sum_reg  <= phase_reg + nmod_reg;
        wrap_reg <= {2'b00, phase_reg} + {2'b00, nmod_reg} - {2'b00, length};
      end
      S_ADV2: begin
        phase_reg <= wrap_reg[W+1] ? sum_reg : wrap_reg[W-1:0];
        j_reg <= j_reg + 8'sd1;
      end
      S_SEG_SETUP: begin
        slot_reg <= 3'd0;
        active_reg <= 4'd0;
        pass_j0_reg <= j_reg;
        sub_reg <= 2'd0;
        last_slot_reg <= (j_reg == g_jhi);
      end
      S_JWAIT: begin
        if (s_jresp_valid) begin
          slot_phase_reg[slot_reg] <= phase_reg;
          active_reg <= {1'b0, slot_reg} + 4'd1;
          slot_reg <= slot_reg + 3'd1;
          if (!refine_reg) begin
            after_adv_reg <= (slot_reg == 3'd7 || j_reg == g_jhi) ? S_VCMD : S_JREQ;
            last_slot_reg <= (slot_reg == 3'd6) || (j_reg + 8'sd1 == g_jhi);
          end else begin
            off_reg <= off_reg + 4'sd1;
            last_slot_reg <= (slot_reg == 3'd6) || (off_reg + 4'sd1 == off_last);
          end
        end
      end
      S_VCMD: if (m_vcmd_ready) drain_reg <= DRAIN;
      S_STREAM: index_reg <= 3'd0;
      S_DRAIN: drain_reg <= drain_reg - 4'd1;
      S_COLLECT: begin
        index_reg <= index_reg + 3'd1;
        if (!refine_reg) begin
          if (!have_best_reg || metric_now > best_metric_reg) begin
            have_best_reg <= 1'b1;
            best_metric_reg <= metric_now;
            best_j_reg <= pass_j0_reg + $signed({5'd0, index_reg});
            best_phase_reg <= slot_phase_reg[index_reg];
          end
        end else begin
          if (pending_reg) plus_reg <= metric_now;
          pending_reg <= 1'b0;
          if (in_window && (!have_rbest_reg || metric_now > rbest_reg)) begin
            have_rbest_reg <= 1'b1;
            rbest_reg <= metric_now;
            rbest_off_reg <= index_off;
            rbest_bin_reg <= rbin_reg;
            minus_reg <= prev_reg;
            pending_reg <= 1'b1;
          end
          prev_reg <= metric_now;
          if ({1'b0, index_reg} == active_reg - 4'd1 && off_reg > off_last && rbin_reg != 2'd2) begin
            rbin_reg <= rbin_reg + 2'd1;
            off_reg  <= off_first;
          end
        end
      end
      S_JUDGE: begin
        if (best_metric_reg >= conf_thr) confirmed_reg <= 1'b1;
        else group_reg <= group_reg + 2'd1;
      end
      S_REF_INIT: begin
        refine_reg <= 1'b1;
        rbin_reg <= 2'd0;
        off_reg <= off_first;
        have_rbest_reg <= 1'b0;
        pending_reg <= 1'b0;
        rbest_reg <= {METRIC_W{1'b0}};
        minus_reg <= {METRIC_W{1'b0}};
        plus_reg <= {METRIC_W{1'b0}};
        prev_reg <= {METRIC_W{1'b0}};
      end
      S_REF_SETUP: begin
        slot_reg <= 3'd0;
        active_reg <= 4'd0;
        pass_o0_reg <= off_reg;
        last_slot_reg <= (off_reg == off_last);
      end
      S_RPHASE: sub_reg <= off_mod;
      S_RPHASE_WAIT: if (modl_done) phase_reg <= modl_result;
      S_FRAC: begin
        frac_start <= 1'b1;
        num_reg <= {2'b00, hi_m - lo_m};
        neg_reg <= (plus_reg < minus_reg);
        if (log2k == 2'd0) den_reg <= {3'b000, rbest_reg} + {3'b000, hi_m} - {2'b00, lo_m, 1'b0};
        else den_reg <= {2'b00, rbest_reg - lo_m, 1'b0};
      end
      S_FRAC_WAIT: if (frac_done) toff_reg <= theta_sum >>> log2k;
      S_CHIPS_WAIT: if (modl_done) chips_reg <= modl_result;
      default: ;
    endcase
  end

  // Jump requests and generator loads
  assign m_jreq_valid = (state_reg == S_JREQ);
  assign m_jreq_phase = phase_reg;
  assign corr_load = (state_reg == S_JWAIT && s_jresp_valid) ? (8'd1 << slot_reg) : 8'd0;
  assign corr_state = s_jresp_state;
  assign corr_phase = s_jresp_phase;
  assign corr_sub = sub_reg;
  assign corr_clear = (state_reg == S_VCMD) && m_vcmd_ready;
  assign m_vcmd_valid = (state_reg == S_VCMD);
  assign m_vcmd_fcw = pass_fcw;

  // Result, held until the next one
  reg [W-1:0] out_chips_reg;
  reg [7:0] out_frac_reg;
  reg [7:0] out_segment_reg;
  reg [2:0] out_ns_reg;
  reg [7:0] out_bin_reg;
  reg [31:0] out_fcw_reg;
  reg [METRIC_W-1:0] out_metric_reg;
  reg out_confirmed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_confirmed_reg <= 1'b0;
      out_chips_reg <= {W{1'b0}};
      out_frac_reg <= 8'd0;
      out_segment_reg <= 8'd0;
      out_ns_reg <= 3'd0;
      out_bin_reg <= 8'd0;
      out_fcw_reg <= 32'd0;
      out_metric_reg <= {METRIC_W{1'b0}};
    end else if (state_reg == S_DONE) begin
      out_confirmed_reg <= confirmed_reg;
      out_chips_reg <= confirmed_reg ? chips_reg : {W{1'b0}};
      out_frac_reg <= confirmed_reg ? toff_reg[7:0] : 8'd0;
      out_segment_reg <= best_j_reg;
      out_ns_reg <= confirmed_reg ? best_ns_reg : cell_ns_reg;
      out_bin_reg <= bin_reg;
      out_fcw_reg <= fcw_reg;
      if (confirmed_reg && rbest_bin_reg == 2'd1) begin
        out_bin_reg <= bin_reg - 8'd1;
        out_fcw_reg <= fcw_reg - step_fcw;
      end
      if (confirmed_reg && rbest_bin_reg == 2'd2) begin
        out_bin_reg <= bin_reg + 8'd1;
        out_fcw_reg <= fcw_reg + step_fcw;
      end
      out_metric_reg <= best_metric_reg;
    end
  end

  assign verify_done = vdone_reg;
  assign m_vdone_valid = vdone_reg;
  assign m_vdone_confirmed = out_confirmed_reg;
  assign m_vdone_chips = out_chips_reg;
  assign m_vdone_frac = out_frac_reg;
  assign m_vdone_segment = out_segment_reg;
  assign m_vdone_ns = out_ns_reg;
  assign m_vdone_bin = out_bin_reg;
  assign m_vdone_fcw = out_fcw_reg;
  assign m_vdone_metric = out_metric_reg;

endmodule
