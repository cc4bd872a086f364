// Frame walker and issue
`include "xt_defs.vh"

module xt_seq_sched #(
    parameter CELL_W = 188
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    restart,
    input  wire                    prefill,
    input  wire                    search,
    input  wire                    stop,
    input  wire                    flush,
    input  wire [      CELL_W-1:0] start_cell,
    // job settings
    input  wire [ `XT_LOG2N_W-1:0] log2n,
    input  wire [ `XT_LOG2K_W-1:0] log2k,
    input  wire [ `XT_LOG2P_W-1:0] log2p,
    input  wire [  `XT_LINK_W-1:0] link,
    input  wire                    kept,
    input  wire [  `XT_CODE_W-1:0] length,
    input  wire [  `XT_CODE_W-1:0] window_start,
    input  wire [  `XT_CODE_W-1:0] step,
    input  wire [  `XT_CODE_W-1:0] step_mod,
    input  wire [  `XT_CODE_W-1:0] base_offset,
    input  wire [  `XT_CODE_W-1:0] span,
    input  wire [             7:0] bin_count,
    input  wire [            31:0] center_fcw,
    input  wire [            31:0] step_fcw,
    // buffer state
    input  wire [             7:0] x_ready,
    input  wire [             7:0] slot_ready,
    input  wire [        8*16-1:0] slot_tag,
    // frame sources
    output reg  [             2:0] m_prep_valid,
    input  wire [             2:0] s_prep_ready,
    output wire [3*`XT_DESC_W-1:0] m_prep_desc,
    input  wire [             2:0] s_prep_done,
    output reg  [             2:0] m_go,
    output reg  [             2:0] m_flush,
    // engine and writer
    input  wire                    s_fr_valid,
    input  wire                    s_fr_last,
    input  wire                    s_eng_valid,
    input  wire                    s_eng_last,
    input  wire                    s_done_valid,
    // buffer events
    output wire                    go_valid,
    output wire [  `XT_KIND_W-1:0] go_kind,
    output wire                    go_chan,
    output wire [             1:0] go_term,
    output wire [             2:0] go_slot,
    output wire                    end_valid,
    output wire [  `XT_KIND_W-1:0] end_kind,
    output wire                    end_chan,
    output wire [             2:0] end_slot,
    // progress
    output wire                    input_idle,
    output reg                     drained,
    output wire                    walk_done
);

  localparam DW = `XT_DESC_W;
  localparam CW = `XT_CODE_W;
  localparam QD = 4;

  localparam SRC_WIPE = 2'd0;
  localparam SRC_FOLD = 2'd1;
  localparam SRC_XMUL = 2'd2;

  localparam W_IDLE = 4'd0;
  localparam W_LOAD = 4'd1;
  localparam W_X = 4'd2;
  localparam W_BASE = 4'd3;
  localparam W_BASE_WRAP = 4'd4;
  localparam W_NEXT = 4'd5;
  localparam W_NEXT_WRAP = 4'd6;
  localparam W_H0 = 4'd7;
  localparam W_H1 = 4'd8;
  localparam W_Y0 = 4'd9;
  localparam W_Y1 = 4'd10;
  localparam W_ADVANCE = 4'd11;
  localparam W_DONE = 4'd12;
  localparam W_PRE_LOAD = 4'd13;
  localparam W_PRE_WRAP = 4'd14;
  localparam W_PRE_H = 4'd15;

  reg [3:0] walk_reg;
  reg x_chan_reg;
  reg [1:0] x_term_reg;
  reg [CW:0] sum_reg;
  reg [CW-1:0] base_reg;
  reg [CW-1:0] next_base_reg;
  reg [7:0] hold_ok_reg;
  reg [15:0] hold_tag_reg[0:7];
  reg [2:0] pre_step_reg;
  reg [CW:0] pre_reach_reg;
  reg pre_end_reg;

  // Walker cell
  wire advance;
  wire [7:0] cell_bin;
  wire [31:0] cell_fcw;
  wire [CW-1:0] cell_step;
  wire [CW-1:0] cell_base;
  wire [CELL_W-1:0] cell_state;
  wire [7:0] cell_bin_index;
  wire cell_last_step;
  wire cell_last_bin;
  wire cell_busy;

  xt_seq_cell #(
      .CELL_W(CELL_W)
  ) u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .init(1'b0),
      .load(restart || prefill),
      .load_cell(start_cell),
      .advance(advance),
      .step(step),
      .step_mod(step_mod),
      .base_offset(base_offset),
      .length(length),
      .span(span),
      .bin_count(bin_count),
      .center_fcw(center_fcw),
      .step_fcw(step_fcw),
      .cell_state(cell_state),
      .bin_index(cell_bin_index),
      .bin_value(cell_bin),
      .fcw(cell_fcw),
      .step_index(cell_step),
      .base(cell_base),
      .last_step(cell_last_step),
      .last_bin(cell_last_bin),
      .busy(cell_busy)
  );

  wire unused_walk = ^{cell_state, cell_bin_index};

  // Queue of issued descriptors
  reg [DW-1:0] q_desc_reg[0:QD-1];
  reg [1:0] q_src_reg[0:QD-1];
  reg [QD-1:0] q_sent_reg;
  reg [1:0] q_head_reg;
  reg [2:0] q_count_reg;

  wire [3:0] prep_done_pad = {1'b0, s_prep_done};

  // Term of an X frame: window p and phase i of u = p*K + i
  wire folded = (log2p != 2'd0);
  wire [2:0] log2kp = {1'b0, log2k} + {1'b0, log2p};
  wire [1:0] x_phase = x_term_reg & ~(2'b11 << log2k);
  wire [1:0] x_window = x_term_reg >> log2k;

  // Buffer addresses, the folded spectra packed at max(N, 4096) words from 0x2000
  wire wide = (log2n == 4'd13);
  wire [15:0] x_base_single = 16'h2000 + ({14'd0, x_term_reg} << (5'd15 - {3'd0, log2k})) +
      ({15'd0, x_chan_reg} << (5'd14 - {3'd0, log2k}));
  wire [3:0] x_position = ({3'd0, x_chan_reg} << log2kp) | {2'd0, x_term_reg};
  wire [15:0] x_base_folded = 16'h2000 + ({12'd0, x_position} << (wide ? 4'd13 : 4'd12));
  wire [15:0] x_base = folded ? x_base_folded : x_base_single;
  wire [15:0] step_tag = cell_step[15:0];
  wire [15:0] next_tag = step_tag + 16'd1;
  wire [2:0] slot_now = kept ? cell_step[2:0] : {2'd0, cell_step[0]};
  wire [2:0] slot_next = kept ? next_tag[2:0] : {2'd0, next_tag[0]};
  wire [3:0] slot_count_now = {1'b0, slot_now} + 4'd1;
  wire [3:0] slot_count_next = {1'b0, slot_next} + 4'd1;
  wire [3:0] slot_count_pre = {1'b0, pre_step_reg} + 4'd1;
  wire [15:0] slot_base_now = 16'hE000 - ({12'd0, slot_count_now} << (wide ? 4'd13 : 4'd12));
  wire [15:0] slot_base_next = 16'hE000 - ({12'd0, slot_count_next} << (wide ? 4'd13 : 4'd12));
  wire need_now = !(hold_ok_reg[slot_now] && hold_tag_reg[slot_now] == step_tag);
  wire need_next = !cell_last_step && !(hold_ok_reg[slot_next] && hold_tag_reg[slot_next] == next_tag);
  wire [15:0] slot_base_pre = 16'hE000 - ({12'd0, slot_count_pre} << (wide ? 4'd13 : 4'd12));

  // Build one descriptor
  function automatic [DW-1:0] make_desc(
      input [1:0] kind, input chan, input [1:0] phase, input [3:0] dlog2n, input [1:0] dlog2k,
      input inverse, input [15:0] dstep, input [7:0] dbin, input [15:0] wbase, input [15:0] hbase,
      input [24:0] code_base, input [31:0] dfcw, input [2:0] tag);
    begin
      make_desc = {
        tag, dfcw, code_base, hbase, wbase, dbin, dstep, inverse, dlog2k, dlog2n, phase, chan, kind
      };
    end
  endfunction

  wire [DW-1:0] x_desc = make_desc(
      `XT_KIND_X,
      x_chan_reg,
      x_phase,
      log2n,
      log2k,
      1'b0,
      step_tag,
      cell_bin,
      x_base,
      {
        14'd0, x_window
      },
      {CW{1'b0}},
      cell_fcw,
      link
  );
  wire [DW-1:0] h0_desc = make_desc(
      `XT_KIND_H,
      1'b0,
      2'd0,
      log2n,
      log2k,
      1'b0,
      step_tag,
      cell_bin,
      slot_base_now,
      16'd0,
      base_reg,
      cell_fcw,
      link
  );
  wire [DW-1:0] h1_desc = make_desc(
      `XT_KIND_H,
      1'b0,
      2'd0,
      log2n,
      log2k,
      1'b0,
      next_tag,
      cell_bin,
      slot_base_next,
      16'd0,
      next_base_reg,
      cell_fcw,
      link
  );
  wire [DW-1:0] pre_desc = make_desc(
      `XT_KIND_H,
      1'b0,
      2'd0,
      log2n,
      log2k,
      1'b0,
      {
        13'd0, pre_step_reg
      },
      cell_bin,
      slot_base_pre,
      16'd0,
      base_reg,
      cell_fcw,
      link
  );
  wire [DW-1:0] y_desc = make_desc(
      `XT_KIND_Y,
      walk_reg == W_Y1,
      2'd0,
      log2n,
      log2k,
      1'b1,
      step_tag,
      cell_bin,
      16'd0,
      slot_base_now,
      base_reg,
      cell_fcw,
      link
  );

  // Choose what the walker pushes
  wire room = (q_count_reg < QD[2:0]);
  reg push;
  reg [DW-1:0] push_desc;
  reg [1:0] push_src;
  always @(*) begin
    push = 1'b0;
    push_desc = x_desc;
    push_src = SRC_WIPE;
    case (walk_reg)
      W_X: push = room;
      W_H0: begin
        push = room && need_now;
        push_desc = h0_desc;
        push_src = SRC_FOLD;
      end
      W_H1: begin
        push = room && need_next;
        push_desc = h1_desc;
        push_src = SRC_FOLD;
      end
      W_Y0, W_Y1: begin
        push = room;
        push_desc = y_desc;
        push_src = SRC_XMUL;
      end
      // Keep at most one replica queued ahead of the capture end
      W_PRE_H: begin
        push = (q_count_reg == 3'd0) && !pre_end_reg && !search;
        push_desc = pre_desc;
        push_src = SRC_FOLD;
      end
      default: ;
    endcase
  end

  wire [2:0] term_last = (log2kp == 3'd0) ? 3'd0 : (log2kp == 3'd1) ? 3'd1 : 3'd3;
  wire [CW:0] base_wrap = sum_reg - {1'b0, length};
  wire [CW-1:0] wrapped = base_wrap[CW] ? sum_reg[CW-1:0] : base_wrap[CW-1:0];

  assign advance = (walk_reg == W_Y1) && room && !(cell_last_step && cell_last_bin) && !stop;

  // Walk the schedule
  integer h;
  always @(posedge clk) begin
    if (!rst_n) begin
      walk_reg <= W_IDLE;
      x_chan_reg <= 1'b0;
      x_term_reg <= 2'd0;
      sum_reg <= {(CW + 1) {1'b0}};
      base_reg <= {CW{1'b0}};
      next_base_reg <= {CW{1'b0}};
      hold_ok_reg <= 8'd0;
      for (h = 0; h < 8; h = h + 1) hold_tag_reg[h] <= 16'd0;
      pre_step_reg  <= 3'd0;
      pre_reach_reg <= {(CW + 1) {1'b0}};
      pre_end_reg   <= 1'b0;
    end else if (stop) begin
      walk_reg <= W_IDLE;
    end else if (restart || prefill) begin
      walk_reg <= restart ? W_LOAD : W_PRE_LOAD;
      hold_ok_reg <= slot_ready;
      for (h = 0; h < 8; h = h + 1) hold_tag_reg[h] <= slot_tag[h*16+:16];
      pre_step_reg  <= 3'd0;
      pre_reach_reg <= {1'b0, step};
      pre_end_reg   <= 1'b0;
    end else if (search) begin
      walk_reg <= W_LOAD;
    end else begin
      case (walk_reg)
        // Replicas of every step while the capture fills
        W_PRE_LOAD: begin
          sum_reg <= {1'b0, window_start} + {1'b0, base_offset};
          if (!cell_busy) walk_reg <= W_PRE_WRAP;
        end
        W_PRE_WRAP: begin
          base_reg <= wrapped;
          walk_reg <= W_PRE_H;
        end
        W_PRE_H: begin
          if (push) begin
            hold_ok_reg[pre_step_reg] <= 1'b1;
            hold_tag_reg[pre_step_reg] <= {13'd0, pre_step_reg};
            pre_step_reg <= pre_step_reg + 3'd1;
            pre_reach_reg <= pre_reach_reg + {1'b0, step};
            sum_reg <= {1'b0, base_reg} + {1'b0, step_mod};
            if (pre_reach_reg >= {1'b0, span}) pre_end_reg <= 1'b1;
            else walk_reg <= W_PRE_WRAP;
          end
        end
        W_LOAD: begin
          x_chan_reg <= 1'b0;
          x_term_reg <= 2'd0;
          if (!cell_busy) walk_reg <= W_X;
        end
        W_X: begin
          if (room) begin
            x_term_reg <= x_term_reg + 1'b1;
            if ({1'b0, x_term_reg} == term_last) begin
              x_term_reg <= 2'd0;
              x_chan_reg <= 1'b1;
              if (x_chan_reg) walk_reg <= W_BASE;
            end
          end
        end
        W_BASE: begin
          sum_reg  <= {1'b0, window_start} + {1'b0, cell_base};
          walk_reg <= W_BASE_WRAP;
        end
        W_BASE_WRAP: begin
          base_reg <= wrapped;
          walk_reg <= W_NEXT;
        end
        W_NEXT: begin
          sum_reg  <= {1'b0, base_reg} + {1'b0, step_mod};
          walk_reg <= W_NEXT_WRAP;
        end
        W_NEXT_WRAP: begin
          next_base_reg <= wrapped;
          walk_reg <= W_H0;
        end
        W_H0: begin
          if (push || !need_now) walk_reg <= W_H1;
          if (push) begin
            hold_ok_reg[slot_now]  <= 1'b1;
            hold_tag_reg[slot_now] <= step_tag;
          end
        end
        W_H1: begin
          if (push || !need_next) walk_reg <= W_Y0;
          if (push) begin
            hold_ok_reg[slot_next]  <= 1'b1;
            hold_tag_reg[slot_next] <= next_tag;
          end
        end
        W_Y0: begin
          if (room) walk_reg <= W_Y1;
        end
        W_Y1: begin
          if (room) walk_reg <= (cell_last_step && cell_last_bin) ? W_DONE : W_ADVANCE;
          x_chan_reg <= 1'b0;
          x_term_reg <= 2'd0;
        end
        W_ADVANCE: begin
          // The walker cell flags are one step behind while it is busy
          if (!cell_busy) walk_reg <= (cell_step == {CW{1'b0}}) ? W_X : W_BASE;
        end
        default: ;
      endcase
    end
  end

  // Present the first unsent descriptor of each source
  reg [1:0] prep_slot[0:2];
  reg [2:0] prep_any;
  integer s;
  integer j;
  reg [1:0] probe;
  always @(*) begin
    for (s = 0; s < 3; s = s + 1) begin
      prep_any[s]  = 1'b0;
      prep_slot[s] = q_head_reg;
      for (j = QD - 1; j >= 0; j = j - 1) begin
        probe = q_head_reg + j[1:0];
        if (j < q_count_reg && q_src_reg[probe] == s[1:0]) begin
          prep_any[s]  = 1'b1;
          prep_slot[s] = probe;
        end
      end
      m_prep_valid[s] = prep_any[s] && !q_sent_reg[prep_slot[s]];
    end
  end

  assign m_prep_desc = {
    q_desc_reg[prep_slot[2]], q_desc_reg[prep_slot[1]], q_desc_reg[prep_slot[0]]
  };

  // Decide the next go
  wire [DW-1:0] head_desc = q_desc_reg[q_head_reg];
  wire [1:0] head_src = q_src_reg[q_head_reg];
  wire [`XT_KIND_W-1:0] head_kind = head_desc[`XT_DESC_KIND];
  wire head_chan = head_desc[`XT_DESC_CHAN];
  wire [15:0] head_step = head_desc[`XT_DESC_STEP];
  wire [2:0] head_slot = kept ? head_step[2:0] : {2'd0, head_step[0]};
  wire [1:0] head_window = head_desc[`XT_DESC_WINDOW] << log2k;
  wire [1:0] head_term = head_desc[`XT_DESC_PHASE] | head_window;
  wire [3:0] term_mask = (log2kp == 3'd0) ? 4'b0001 : (log2kp == 3'd1) ? 4'b0011 : 4'b1111;
  wire [3:0] x_chan_ready = head_chan ? x_ready[7:4] : x_ready[3:0];
  wire inputs_ready = (&(x_chan_ready | ~term_mask)) && slot_ready[head_slot] &&
      (slot_tag[head_slot*16+:16] == head_step);

  // Register the input check to keep the go decision short. It lags the head
  // by one cycle, which the N-cycle gap after every go covers.
  reg inputs_ready_reg;
  wire unused_head = ^{head_desc[`XT_DESC_W-1:54], head_desc[51:28], head_desc[11:5]};
  reg [13:0] gap_reg;
  wire go_fire = !stop && (q_count_reg != 3'd0) && q_sent_reg[q_head_reg] &&
      prep_done_pad[head_src] && (gap_reg == 14'd0) &&
      (head_kind != `XT_KIND_Y || inputs_ready_reg);

  always @(posedge clk) begin
    if (!rst_n) inputs_ready_reg <= 1'b0;
    else inputs_ready_reg <= inputs_ready && !go_fire;
  end

  // Update the queue
  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      q_head_reg  <= 2'd0;
      q_count_reg <= 3'd0;
      q_sent_reg  <= {QD{1'b0}};
      gap_reg     <= 14'd0;
      m_go        <= 3'd0;
      m_flush     <= 3'd0;
      for (e = 0; e < QD; e = e + 1) q_src_reg[e] <= 2'd0;
    end else begin
      m_go <= 3'd0;
      m_flush <= flush ? 3'b111 : 3'b000;
      if (gap_reg != 14'd0) gap_reg <= gap_reg - 1'b1;
      for (s = 0; s < 3; s = s + 1) begin
        if (m_prep_valid[s] && s_prep_ready[s]) q_sent_reg[prep_slot[s]] <= 1'b1;
      end
      if (stop) begin
        q_count_reg <= 3'd0;
        q_sent_reg  <= {QD{1'b0}};
      end else begin
        if (go_fire) begin
          m_go[head_src] <= 1'b1;
          gap_reg <= (14'd1 << log2n) - 14'd1;
          q_head_reg <= q_head_reg + 1'b1;
          q_sent_reg[q_head_reg] <= 1'b0;
        end
        if (push) begin
          q_desc_reg[q_head_reg+q_count_reg[1:0]] <= push_desc;
          q_src_reg[q_head_reg+q_count_reg[1:0]]  <= push_src;
          q_sent_reg[q_head_reg+q_count_reg[1:0]] <= 1'b0;
        end
        q_count_reg <= q_count_reg + {2'd0, push} - {2'd0, go_fire};
      end
    end
  end

  // Frames between go and their last input beat
  reg [5:0] fly_info_reg[0:QD-1];
  reg [1:0] fly_head_reg;
  reg [2:0] fly_count_reg;
  wire fly_pop = s_fr_valid && s_fr_last && (fly_count_reg != 3'd0);
  wire [5:0] fly_head = fly_info_reg[fly_head_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      fly_head_reg  <= 2'd0;
      fly_count_reg <= 3'd0;
    end else begin
      if (go_fire)
        fly_info_reg[fly_head_reg+fly_count_reg[1:0]] <= {head_slot, head_chan, head_kind};
      if (fly_pop) fly_head_reg <= fly_head_reg + 1'b1;
      fly_count_reg <= fly_count_reg + {2'd0, go_fire} - {2'd0, fly_pop};
    end
  end

  assign go_valid  = go_fire;
  assign go_kind   = head_kind;
  assign go_chan   = head_chan;
  assign go_term   = head_term;
  assign go_slot   = head_slot;
  assign end_valid = fly_pop;
  assign end_kind  = fly_head[1:0];
  assign end_chan  = fly_head[2];
  assign end_slot  = fly_head[5:3];

  // Count frames still in the engine or the writer
  reg [3:0] engine_count_reg;
  reg [3:0] write_count_reg;
  wire engine_pop = s_eng_valid && s_eng_last;
  wire write_push = go_fire && (head_kind != `XT_KIND_Y);
  always @(posedge clk) begin
    if (!rst_n) begin
      engine_count_reg <= 4'd0;
      write_count_reg <= 4'd0;
      drained <= 1'b1;
    end else begin
      engine_count_reg <= engine_count_reg + {3'd0, go_fire} - {3'd0, engine_pop};
      write_count_reg <= write_count_reg + {3'd0, write_push} - {3'd0, s_done_valid};
      drained <= (engine_count_reg == 4'd0) && (write_count_reg == 4'd0) &&
          (fly_count_reg == 3'd0) && !go_fire && (m_go == 3'd0);
    end
  end

  assign input_idle = (fly_count_reg == 3'd0) && (m_go == 3'd0) && !go_fire;
  assign walk_done  = (walk_reg == W_DONE) || (walk_reg == W_IDLE);

endmodule
