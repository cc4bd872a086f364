// Sequencer checker
`include "xt_defs.vh"

module xt_seq_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            job_submit,
    input logic                            job_answer,
    input logic [                     2:0] m_go,
    input logic [                     2:0] s_prep_done,
    input logic [                     2:0] m_flush,
    input logic                            verify_grant,
    input logic                            verify_clear,
    input logic                            drained,
    input logic                            input_idle,
    input logic [`XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input logic                            cap_start,
    input logic                            cap_half,
    input logic                            cap_done,
    input logic                            cap_arm,
    input logic                            res_valid,
    input logic [           `XT_RES_W-1:0] res,
    input logic                            s_cell_valid,
    input logic                            s_cell_candidate,
    input logic [                    15:0] s_cell_step,
    input logic [                     7:0] s_cell_bin,
    input logic [                     3:0] state_reg,
    input logic [                    24:0] cursor_step,
    input logic [                     7:0] cursor_bin,
    input logic [           `XT_JOB_W-1:0] job_reg,
    input logic [                     2:0] m_prep_valid,
    input logic [                     2:0] s_prep_ready,
    input logic [        3*`XT_DESC_W-1:0] m_prep_desc,
    input logic                            sched_stop,
    input logic                            excise_stop,
    input logic [         `XT_LOG2P_W-1:0] cfg_log2p
);

  localparam logic [3:0] S_CAPTURE = 4'd3;
  localparam logic [3:0] S_PREP = 4'd4;
  localparam logic [3:0] S_PREP_WAIT = 4'd5;
  localparam logic [3:0] S_SEARCH = 4'd6;
  localparam logic [3:0] S_STOP = 4'd7;
  localparam logic [3:0] S_EXCISE = 4'd12;

  // Answer timing
  a_answer :
  assert property (@(posedge clk) disable iff (!rst_n) job_submit |-> ##3 job_answer);

  // One source started at a time, and only when prepared
  a_go_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(m_go));
  a_go_prepared :
  assert property (@(posedge clk) disable iff (!rst_n) (m_go & ~s_prep_done) == 3'b000);
  a_go_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_go != 3'b000 |-> (state_reg >= S_CAPTURE && state_reg <= S_STOP ||
                                       state_reg == S_EXCISE));

  // Fold factor of the job that owns the engine, changed only when a job is picked
  localparam logic [3:0] S_ARM = 4'd1;
  a_fold_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(cfg_log2p) |-> state_reg == S_ARM);

  // An X frame names a phase below K and a window below P
  logic [`XT_DESC_W-1:0] wipe_desc;
  assign wipe_desc = m_prep_desc[0+:`XT_DESC_W];
  a_x_term :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_prep_valid[0] && wipe_desc[`XT_DESC_KIND] == `XT_KIND_X |->
                   3'(wipe_desc[`XT_DESC_PHASE]) < (3'd1 << job_reg[`XT_JOB_LOG2K]) &&
                   3'(wipe_desc[`XT_DESC_WINDOW]) < (3'd1 << job_reg[`XT_JOB_LOG2P]));

  // Withdraw an offered descriptor only between a stop and the flush of its source, and then
  // offer and start nothing there until the flush. The excision stage stops source 0 as well.
  logic [2:0] stopping_reg;
  logic [2:0] offer_wait_reg;
  logic [2:0] withdrawn_reg;
  logic [2:0] withdrawal;
  assign withdrawal = offer_wait_reg & ~m_prep_valid;
  always @(posedge clk) begin
    if (!rst_n) begin
      stopping_reg   <= 3'b000;
      offer_wait_reg <= 3'b000;
      withdrawn_reg  <= 3'b000;
    end else begin
      stopping_reg   <= (stopping_reg & ~m_flush) | {3{sched_stop}} | {2'b00, excise_stop};
      offer_wait_reg <= m_prep_valid & ~s_prep_ready & ~m_flush;
      withdrawn_reg  <= (withdrawn_reg | withdrawal) & ~m_flush;
    end
  end
  a_prep_withdrawn_stop :
  assert property (@(posedge clk) disable iff (!rst_n) (withdrawal & ~stopping_reg) == 3'b000);
  a_prep_withdrawn_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((withdrawn_reg | withdrawal) & (m_prep_valid | m_go)) == 3'b000);

  // Frames at least N cycles apart
  int since_go;
  always @(posedge clk) begin
    if (!rst_n) since_go <= 1 << 20;
    else if (m_go != 3'b000) since_go <= 1;
    else if (since_go < (1 << 20)) since_go <= since_go + 1;
  end
  a_go_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_go != 3'b000 |-> since_go >= (1 << job_reg[`XT_JOB_LOG2N]));

  // Flush only between frames, grant only when drained
  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n) m_flush != 3'b000 |-> input_idle);
  a_grant_drained :
  assert property (@(posedge clk) disable iff (!rst_n) verify_grant |-> drained);

  // One owner per bank pair and legal codes
  genvar b;
  generate
    for (b = 0; b < `XT_LANE_BANKS; b = b + 1) begin : g_bank
      a_lanes_agree :
      assert property (@(posedge clk) disable iff (!rst_n)
                       bank_owner[b*3+:3] == bank_owner[(b+`XT_LANE_BANKS)*3+:3]);
      a_owner_code :
      assert property (@(posedge clk) disable iff (!rst_n) bank_owner[b*3+:3] <= `XT_PORT_TRACKER);
    end
  endgenerate

  // A capture bank passes to the wipe only once its channel is complete, and the two move
  // together without excision
  logic half_seen_reg;
  logic done_seen_reg;
  always @(posedge clk) begin
    if (!rst_n || cap_start) begin
      half_seen_reg <= 1'b0;
      done_seen_reg <= 1'b0;
    end else begin
      if (cap_half) half_seen_reg <= 1'b1;
      if (cap_done) done_seen_reg <= 1'b1;
    end
  end
  a_channel1_wipe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_owner[0+:3] == `XT_PORT_WIPE |-> half_seen_reg);
  a_channel2_wipe :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_owner[3+:3] == `XT_PORT_WIPE |-> done_seen_reg);
  a_capture_together :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !job_reg[`XT_JOB_EXCISE] |-> bank_owner[0+:3] == bank_owner[3+:3]);

  // Capture bank moves, as proved on the bank map: channel 1 at most one move ahead
  function automatic logic capture_move(input logic [2:0] from, input logic [2:0] to);
    return from == to || to == `XT_PORT_NONE ||
        (from == `XT_PORT_NONE && to == `XT_PORT_INGRESS) ||
        (from == `XT_PORT_INGRESS && to == `XT_PORT_WIPE) ||
        (from == `XT_PORT_WIPE && to == `XT_PORT_INGRESS) ||
        (from == `XT_PORT_WIPE && to == `XT_PORT_TRACKER);
  endfunction
  a_capture_split :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bank_owner[0+:3] == bank_owner[3+:3] ||
                   (bank_owner[0+:3] == `XT_PORT_WIPE && bank_owner[3+:3] == `XT_PORT_INGRESS));
  logic [5:0] capture_owner_reg;
  logic live_reg;
  always @(posedge clk) begin
    capture_owner_reg <= bank_owner[0+:6];
    live_reg <= rst_n;
  end
  a_channel1_move :
  assert property (@(posedge clk) disable iff (!rst_n) live_reg |-> capture_move(
      capture_owner_reg[0+:3], bank_owner[0+:3]
  ));
  a_channel2_move :
  assert property (@(posedge clk) disable iff (!rst_n) live_reg |-> capture_move(
      capture_owner_reg[3+:3], bank_owner[3+:3]
  ));

  // Capture request drops after the start
  a_arm_drops :
  assert property (@(posedge clk) disable iff (!rst_n) cap_start |=> !cap_arm);

  // Results are single pulses with a final state
  a_res_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |=> !res_valid);
  a_res_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid |-> res[`XT_RES_STATE] >= `XT_JSTATE_DETECTED &&
                   res[`XT_RES_STATE] <= `XT_JSTATE_REJECTED);

  // Verifier cleared as the capture ends, and no cell result of an earlier search after that
  a_clear_capture_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   verify_clear |-> state_reg == S_PREP || state_reg == S_EXCISE);
  a_no_stale_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_cell_valid |-> state_reg != S_PREP && state_reg != S_PREP_WAIT &&
                   state_reg != S_EXCISE);

  // A visited cell is the cursor cell
  a_cell_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_cell_valid && !s_cell_candidate && state_reg == S_SEARCH |->
                   s_cell_step == cursor_step[15:0] && s_cell_bin == cursor_bin);

endmodule
