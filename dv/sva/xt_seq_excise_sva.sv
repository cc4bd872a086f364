// Excision stage checker
`include "xt_defs.vh"

// Rules that the sequencer and the units place on the stage's inputs: assumed by the proof,
// asserted wherever the checker is bound into a simulation
`ifdef FORMAL
`define XT_EXCISE_RULE assume
`else
`define XT_EXCISE_RULE assert
`endif

module xt_seq_excise_sva #(
    parameter int FRAMES = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start,
    input logic                   stop,
    input logic                   cap_complete,
    input logic [`XT_LOG2N_W-1:0] log2n,
    input logic [`XT_LOG2K_W-1:0] log2k,
    input logic [`XT_LOG2P_W-1:0] log2p,
    input logic                   m_prep_valid,
    input logic                   s_prep_ready,
    input logic [ `XT_DESC_W-1:0] m_prep_desc,
    input logic                   s_prep_done,
    input logic                   m_go,
    input logic                   m_flush,
    input logic                   m_cmd_valid,
    input logic                   s_cmd_ready,
    input logic [            1:0] m_cmd_pass,
    input logic [            3:0] m_cmd_frame,
    input logic [            1:0] m_cmd_phase,
    input logic [`XT_LANE_AW-1:0] m_cmd_base0,
    input logic [ `XT_DESC_W-1:0] m_cmd_desc,
    input logic [            3:0] s_done,
    input logic                   s_fr_valid,
    input logic                   s_fr_last,
    input logic                   s_done_valid,
    input logic [ `XT_DESC_W-1:0] s_done_desc,
    input logic                   capture_ingress,
    input logic [     FRAMES-1:0] engine_owner,
    input logic                   active,
    input logic                   idle,
    input logic                   done,
    input logic [            2:0] state_reg,
    input logic                   prep_sent_reg,
    input logic [            3:0] fly_reg,
    input logic [            3:0] unwritten_reg,
    input logic [            3:0] forward_reg,
    input logic [            3:0] forward_written_reg,
    input logic [            3:0] scan_issued_reg,
    input logic [            3:0] scan_done_reg,
    input logic [            1:0] inverse_phase_reg,
    input logic [            3:0] inverse_frame_reg,
    input logic [            3:0] inverse_issued_reg,
    input logic [            3:0] inverse_end_reg,
    input logic [            3:0] inverse_written_reg,
    input logic [            2:0] pack_issued_reg,
    input logic [            2:0] pack_done_reg
);

  localparam logic [1:0] PASS_START = 2'd0;
  localparam logic [1:0] PASS_SCAN = 2'd1;
  localparam logic [1:0] PASS_INVERSE = 2'd2;
  localparam logic [1:0] PASS_PACK = 2'd3;
  localparam logic [2:0] X_IDLE = 3'd0;
  localparam logic [2:0] X_START = 3'd1;
  localparam logic [2:0] X_RUN = 3'd2;
  localparam logic [2:0] X_STOP = 3'd3;
  localparam logic [2:0] X_DRAIN = 3'd4;
  localparam int SETTLE_CYCLES = 4;

  // Job size: 2P + 1 frames for each of the K phases
  logic [3:0] per_phase;
  logic [3:0] last_frame;
  logic [3:0] frames;
  logic [2:0] phases;
  logic wide;

  assign last_frame = 4'd2 << log2p;
  assign per_phase = last_frame + 4'd1;
  assign frames = 4'(per_phase << log2k);
  assign phases = 3'd1 << log2k;
  assign wide = (log2n == 4'd13);

  // Frame (i, f) is buffer (2P + 1)i + f, the forward frames go in the order f*K + i
  function automatic logic [3:0] buffer_index(input logic [1:0] phase, input logic [3:0] frame);
    return 4'(per_phase * 4'(phase)) + frame;
  endfunction

  function automatic logic [1:0] index_phase(input logic [3:0] index);
    return (5'(index) >= 5'(per_phase) * 5'd3) ? 2'd3 : (5'(index) >= 5'(per_phase) * 5'd2) ? 2'd2 :
        (index >= per_phase) ? 2'd1 : 2'd0;
  endfunction

  function automatic logic [3:0] index_frame(input logic [3:0] index);
    return index - 4'(per_phase * 4'(index_phase(index)));
  endfunction

  function automatic logic [3:0] forward_order(input logic [3:0] index, input logic [1:0] k_log2);
    return (index_frame(index) << k_log2) + 4'(index_phase(index));
  endfunction

  function automatic logic [3:0] order_index(input logic [3:0] order, input logic [1:0] k_log2);
    return buffer_index(2'(order & ~(4'hF << k_log2)), order >> k_log2);
  endfunction

  function automatic logic [`XT_LANE_AW-1:0] buffer_base(input logic [3:0] index,
                                                         input logic is_wide);
    return 16'h2000 + (16'(index) << (is_wide ? 4'd13 : 4'd12));
  endfunction

  // Descriptor fields that the stage sets for frame (i, f)
  function automatic logic desc_ok(input logic [`XT_DESC_W-1:0] desc, input logic [3:0] index,
                                   input logic inverse, input logic [`XT_LOG2N_W-1:0] size_log2n,
                                   input logic [`XT_LOG2K_W-1:0] size_log2k);
    return desc[`XT_DESC_KIND] == `XT_KIND_E && desc[`XT_DESC_INVERSE] == inverse &&
        desc[`XT_DESC_PHASE] == index_phase(index) &&
        desc[`XT_DESC_STEP] == 16'(index_frame(index)) && desc[`XT_DESC_FRAME] == index_frame(index) &&
        desc[`XT_DESC_LOG2N] == size_log2n && desc[`XT_DESC_LOG2K] == size_log2k &&
        desc[`XT_DESC_WBASE] == buffer_base(index, size_log2n == 4'd13) &&
        desc[`XT_DESC_CHAN] == 1'b0 && desc[`XT_DESC_BIN] == '0;
  endfunction

  // Events of the cycle
  logic cmd_fire;
  logic scan_offer;
  logic inverse_offer;
  logic pack_offer;
  logic scan_fire;
  logic inverse_fire;
  logic pack_fire;
  logic prep_fire;
  logic beat;
  logic done_excise;
  logic done_inverse;
  logic [3:0] done_index;
  logic [3:0] cmd_index;
  logic [3:0] pack_first;

  assign cmd_fire = m_cmd_valid && s_cmd_ready;
  assign scan_offer = m_cmd_valid && m_cmd_pass == PASS_SCAN;
  assign inverse_offer = m_cmd_valid && m_cmd_pass == PASS_INVERSE;
  assign pack_offer = m_cmd_valid && m_cmd_pass == PASS_PACK;
  assign scan_fire = cmd_fire && m_cmd_pass == PASS_SCAN;
  assign inverse_fire = cmd_fire && m_cmd_pass == PASS_INVERSE;
  assign pack_fire = cmd_fire && m_cmd_pass == PASS_PACK;
  assign prep_fire = m_prep_valid && s_prep_ready;
  assign beat = s_fr_valid && s_fr_last;
  assign done_excise = s_done_valid && s_done_desc[`XT_DESC_KIND] == `XT_KIND_E;
  assign done_inverse = s_done_desc[`XT_DESC_INVERSE];
  assign done_index = buffer_index(s_done_desc[`XT_DESC_PHASE], s_done_desc[`XT_DESC_FRAME]);
  assign cmd_index = buffer_index(m_cmd_phase, m_cmd_frame);
  assign pack_first = buffer_index(m_cmd_phase, 4'd0);

  // ---------------------------------------------------------------------------
  // Follow the activation from the ports: frames issued, past the engine input and written,
  // and passes issued and ended, each counted in the order of issue
  logic [3:0] issued_forward_reg;
  logic [3:0] entered_forward_reg;
  logic [3:0] written_forward_reg;
  logic [3:0] issued_scan_reg;
  logic [3:0] ended_scan_reg;
  logic [3:0] issued_inverse_reg;
  logic [3:0] entered_inverse_reg;
  logic [3:0] written_inverse_reg;
  logic [2:0] issued_pack_reg;
  logic [2:0] ended_pack_reg;
  logic held_reg;
  logic stopped_reg;
  logic [2:0] settle_reg;
  logic forward_flying;
  logic inverse_flying;
  logic forward_beat;
  logic inverse_beat;
  logic [3:0] forward_now;
  logic outstanding;

  assign forward_flying = entered_forward_reg != issued_forward_reg;
  assign inverse_flying = entered_inverse_reg != issued_inverse_reg;
  assign forward_beat = beat && forward_flying;
  assign inverse_beat = beat && !forward_flying && inverse_flying;
  assign forward_now = issued_forward_reg + 4'(m_go);
  assign outstanding = forward_flying || inverse_flying || m_go ||
      written_forward_reg != issued_forward_reg || written_inverse_reg != issued_inverse_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      issued_forward_reg <= '0;
      entered_forward_reg <= '0;
      written_forward_reg <= '0;
      issued_scan_reg <= '0;
      ended_scan_reg <= '0;
      issued_inverse_reg <= '0;
      entered_inverse_reg <= '0;
      written_inverse_reg <= '0;
      issued_pack_reg <= '0;
      ended_pack_reg <= '0;
      stopped_reg <= 1'b0;
    end else begin
      issued_forward_reg <= forward_now;
      entered_forward_reg <= entered_forward_reg + 4'(forward_beat);
      written_forward_reg <= written_forward_reg + 4'(done_excise && !done_inverse);
      issued_scan_reg <= issued_scan_reg + 4'(scan_fire);
      ended_scan_reg <= ended_scan_reg + 4'(s_done[1] && ended_scan_reg != issued_scan_reg);
      issued_inverse_reg <= issued_inverse_reg + 4'(inverse_fire);
      entered_inverse_reg <= entered_inverse_reg + 4'(inverse_beat);
      written_inverse_reg <= written_inverse_reg + 4'(done_excise && done_inverse);
      issued_pack_reg <= issued_pack_reg + 3'(pack_fire);
      ended_pack_reg <= ended_pack_reg + 3'(s_done[3] && ended_pack_reg != issued_pack_reg);
      if (stop && active) stopped_reg <= 1'b1;
    end
  end

  // Preparation held by the wipe for the stage, and cycles of a stopped stage with nothing left
  always_ff @(posedge clk) begin
    if (!rst_n || m_flush) held_reg <= 1'b0;
    else if (prep_fire) held_reg <= 1'b1;
    else if (m_go) held_reg <= 1'b0;
    if (!rst_n || !stopped_reg || !active || outstanding || start) settle_reg <= '0;
    else if (settle_reg != 3'd7) settle_reg <= settle_reg + 1'b1;
  end

  // Values of the last cycle
  logic live_reg;
  logic start_d1_reg;
  logic stop_d1_reg;
  logic done_d1_reg;
  logic inverse_beat_d1_reg;
  logic ingress_d1_reg;
  logic complete_d1_reg;
  logic prep_valid_d1_reg;
  logic prep_wait_d1_reg;
  logic [`XT_DESC_W-1:0] prep_desc_d1_reg;
  logic cmd_wait_d1_reg;
  logic [1:0] cmd_pass_d1_reg;
  logic [3:0] fly_d1_reg;
  logic [FRAMES-1:0] owner_d1_reg;
  logic [`XT_LOG2N_W-1:0] log2n_d1_reg;
  logic [`XT_LOG2K_W-1:0] log2k_d1_reg;
  logic [`XT_LOG2P_W-1:0] log2p_d1_reg;
  logic run_d1_reg;

  always_ff @(posedge clk) begin
    live_reg <= rst_n;
    start_d1_reg <= start;
    stop_d1_reg <= stop;
    done_d1_reg <= done_excise;
    inverse_beat_d1_reg <= inverse_beat;
    ingress_d1_reg <= capture_ingress;
    complete_d1_reg <= cap_complete;
    prep_valid_d1_reg <= m_prep_valid;
    prep_wait_d1_reg <= m_prep_valid && !s_prep_ready;
    prep_desc_d1_reg <= m_prep_desc;
    cmd_wait_d1_reg <= m_cmd_valid && !s_cmd_ready && !stop;
    cmd_pass_d1_reg <= m_cmd_pass;
    fly_d1_reg <= fly_reg;
    owner_d1_reg <= engine_owner;
    log2n_d1_reg <= log2n;
    log2k_d1_reg <= log2k;
    log2p_d1_reg <= log2p;
    run_d1_reg <= start || active || !idle;
  end

  // Buffer owner that the rules give, and the reads of each buffer in progress
  logic [FRAMES-1:0] owner_expected;
  logic [FRAMES-1:0] reading;

  always_comb begin
    for (int t = 0; t < FRAMES; t++) begin
      logic [3:0] order;
      logic [1:0] phase;
      order = forward_order(4'(t), log2k);
      phase = index_phase(4'(t));
      owner_expected[t] = 4'(t) < frames &&
          ((order < forward_now && order >= written_forward_reg) ||
           (4'(t) < entered_inverse_reg && 4'(t) >= written_inverse_reg));
      reading[t] = 4'(t) < frames &&
          ((order >= ended_scan_reg && order < issued_scan_reg) ||
           (4'(t) >= entered_inverse_reg && 4'(t) < issued_inverse_reg) ||
           (3'(phase) >= ended_pack_reg && 3'(phase) < issued_pack_reg));
    end
  end

  // ---------------------------------------------------------------------------
  // Stage state against the ports, which the induction of the proof relies on
  // Counters of the stage equal the events seen at its ports
  a_count_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   forward_reg == forward_now && forward_written_reg == written_forward_reg);
  a_count_scan :
  assert property (@(posedge clk) disable iff (!rst_n)
                   scan_issued_reg == issued_scan_reg &&
                   (!active || scan_done_reg == ended_scan_reg));
  a_count_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   inverse_issued_reg == issued_inverse_reg &&
                   inverse_end_reg == entered_inverse_reg &&
                   inverse_written_reg == written_inverse_reg);
  a_count_pack :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pack_issued_reg == issued_pack_reg &&
                   (!active || pack_done_reg == ended_pack_reg));
  a_count_flying :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fly_reg == issued_forward_reg - entered_forward_reg + issued_inverse_reg -
                   entered_inverse_reg &&
                   unwritten_reg == issued_forward_reg - written_forward_reg + issued_inverse_reg -
                   written_inverse_reg);
  a_count_next_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active || (inverse_frame_reg <= last_frame && (issued_inverse_reg == frames ||
                   3'(inverse_phase_reg) < phases) && (issued_inverse_reg == frames ||
                   buffer_index(inverse_phase_reg, inverse_frame_reg) == issued_inverse_reg)));

  // Each event follows the one before it for the same frame or pass
  a_count_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   written_forward_reg <= entered_forward_reg &&
                   entered_forward_reg <= issued_forward_reg &&
                   written_inverse_reg <= entered_inverse_reg &&
                   entered_inverse_reg <= issued_inverse_reg && ended_scan_reg <= issued_scan_reg &&
                   ended_pack_reg <= issued_pack_reg);
  a_count_job :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(active || !idle) || (issued_forward_reg <= frames &&
                   issued_scan_reg <= written_forward_reg && issued_inverse_reg <= frames &&
                   (issued_inverse_reg == '0 || ended_scan_reg == frames) &&
                   issued_pack_reg <= phases &&
                   4'(per_phase * 4'(issued_pack_reg)) <= written_inverse_reg));

  // States of the stage
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg <= X_DRAIN);
  a_state_start :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state_reg != X_START || (issued_forward_reg == '0 && issued_scan_reg == '0 &&
                   issued_inverse_reg == '0 && issued_pack_reg == '0 && !prep_sent_reg &&
                   !m_prep_valid && !m_go && !held_reg && fly_reg == '0 && unwritten_reg == '0));
  a_state_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_reg == X_STOP || state_reg == X_DRAIN) == (stopped_reg && active));
  a_state_prep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_reg != X_RUN || !prep_sent_reg || (held_reg && !m_prep_valid)) &&
                   (state_reg != X_RUN || !held_reg || prep_sent_reg || m_go) &&
                   (!m_prep_valid || (!held_reg && (state_reg == X_RUN || state_reg == X_STOP))) &&
                   (!held_reg || (active && issued_forward_reg < frames)) &&
                   (!held_reg || state_reg != X_DRAIN || m_flush));

  // ---------------------------------------------------------------------------
  // Rules of the neighbours
  // Start only with the stage idle, and a legal job size held from the start to the end
  r_start_idle :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n) !start || idle);
  r_size_held :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !live_reg || !run_d1_reg || (log2n == log2n_d1_reg &&
                                                        log2k == log2k_d1_reg &&
                                                        log2p == log2p_d1_reg));
`ifndef FORMAL
  r_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(start || active) || (log2n >= 4'd10 && log2n <= 4'd13 && log2k <= 2'd2 &&
                                          5'(log2n) + 5'(log2k) + 5'(log2p) <= 5'd14 &&
                                          3'(log2k) + 3'(log2p) <= 3'd2 &&
                                          (log2p == 2'd0 || 5'(log2n) + 5'(log2p) <= 5'd13)));
`endif

  // Channel 2 stays captured from its end until the stage is idle again
  r_complete_held :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !live_reg || !complete_d1_reg || cap_complete || (!active && !start));

  // The wipe takes a preparation only when it holds none, and has one ready only when it holds it
  r_prep_ready :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n) !s_prep_ready || !held_reg);
  r_prep_done :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !active || !s_prep_done || held_reg);

  // The engine writes frames in the order they entered it, each after its last input beat
  r_done_order :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !done_excise || (done_inverse ?
                            (written_inverse_reg != entered_inverse_reg &&
                             done_index == written_inverse_reg) :
                            (written_forward_reg != entered_forward_reg &&
                             done_index == order_index(written_forward_reg, log2k))));

  // While the stage is active, a scan and a pack pass end only after they were issued
  r_scan_end :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !active || !s_done[1] || ended_scan_reg != issued_scan_reg);
  r_pack_end :
  `XT_EXCISE_RULE property (@(posedge clk) disable iff (!rst_n)
                            !active || !s_done[3] || ended_pack_reg != issued_pack_reg);

  // ---------------------------------------------------------------------------
  // Buffer owners
  // The writer owns a buffer exactly from the go of its forward frame, or the last input beat of
  // its inverse frame, to the frame's done pulse
  a_owner_exact :
  assert property (@(posedge clk) disable iff (!rst_n) engine_owner == owner_expected);

  // The writer never owns a buffer that a scan, an inverse read or a pack pass is reading
  a_owner_not_read :
  assert property (@(posedge clk) disable iff (!rst_n) (engine_owner & reading) == '0);

  // A scan or an inverse frame is offered for a buffer that the writer does not own
  a_read_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(scan_offer || inverse_offer) || !engine_owner[cmd_index]);

  // A pack pass is offered for 2P + 1 buffers that the writer does not own
  a_pack_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !pack_offer || ((16'(engine_owner) >> pack_first) & ~(16'hFFFF << per_phase)) == '0);

  // Only buffers of the job's frames change owner
  a_owner_in_use :
  assert property (@(posedge clk) disable iff (!rst_n) (16'(engine_owner) >> frames) == '0);

  // The writer owns a buffer only while a frame of it is issued and not yet written
  a_owner_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_owner == '0 || unwritten_reg != '0 || m_go);

  // Owners change only at a go, a last input beat of an inverse frame, a done pulse or a start
  a_owner_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_reg || (engine_owner & ~owner_d1_reg) == '0 || m_go ||
                   inverse_beat_d1_reg);
  a_owner_fall :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_reg || (~engine_owner & owner_d1_reg) == '0 || done_d1_reg ||
                   start_d1_reg);

  // ---------------------------------------------------------------------------
  // Order of frames and passes
  // Forward frames prepared in the order (0..K-1, 0), (0..K-1, 1), (0..K-1, 2), each sent after its
  // preparation was taken
  a_forward_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_prep_valid || (forward_now < frames &&
                   desc_ok(m_prep_desc, order_index(forward_now, log2k), 1'b0, log2n, log2k)));
  a_go_prepared :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_go || (held_reg && issued_forward_reg < frames));

  // A scan offered for a written forward frame, in the order the frames were written
  a_scan_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !scan_offer || (cmd_index < frames && m_cmd_frame <= last_frame &&
                                  3'(m_cmd_phase) < phases &&
                                  forward_order(cmd_index, log2k) < written_forward_reg));
  a_scan_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !scan_offer || (issued_scan_reg < frames &&
                                   cmd_index == order_index(issued_scan_reg, log2k) &&
                                  m_cmd_base0 == buffer_base(cmd_index, wide)));

  // Inverse frames offered after every scan has ended, in the order (i, 0) to (i, 2P)
  a_inverse_scanned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !inverse_offer || ended_scan_reg == frames);
  a_inverse_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !inverse_offer || (m_cmd_frame <= last_frame && 3'(m_cmd_phase) < phases &&
                                     cmd_index == issued_inverse_reg &&
                                     issued_inverse_reg < frames &&
                                     m_cmd_base0 == buffer_base(cmd_index, wide) &&
                                     desc_ok(m_cmd_desc, cmd_index, 1'b1, log2n, log2k)));

  // The pack pass of phase i offered after its 2P + 1 inverse frames were written, one per phase
  // in order
  a_pack_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !pack_offer || (5'(written_inverse_reg) >= 5'(pack_first) + 5'(per_phase) &&
                                  3'(m_cmd_phase) == issued_pack_reg && issued_pack_reg < phases));
  a_pack_buffers :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !pack_offer || m_cmd_base0 == buffer_base(pack_first, wide));

  // The start command first, in the start state, and no frame or pass before it
  a_start_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_cmd_valid || (m_cmd_pass == PASS_START) == (issued_forward_reg == '0 &&
                   !m_go && issued_scan_reg == '0 && issued_inverse_reg == '0 &&
                   issued_pack_reg == '0 && !held_reg && !m_prep_valid &&
                   state_reg == X_START));

  // The stage is done only after every pack pass has ended
  a_done_packed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !done || (ended_pack_reg == phases && !outstanding));

  // ---------------------------------------------------------------------------
  // Capture banks
  // The capture passes to the ingress port only after every forward frame has passed the engine
  // input, and stays there until the stage is idle
  a_ingress_entered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !capture_ingress || entered_forward_reg == frames);
  a_ingress_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_reg || !ingress_d1_reg || !active || start_d1_reg || capture_ingress);
  a_ingress_active :
  assert property (@(posedge clk) disable iff (!rst_n) !capture_ingress || active);

  // No forward frame or preparation while the ingress port holds the capture
  a_ingress_no_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !capture_ingress || (!m_go && !m_prep_valid && !held_reg));

  // The capture passes to the ingress only after every forward frame has been written
  a_capture_ingress :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !capture_ingress || (forward_written_reg == frames && scan_done_reg == frames));

  // ---------------------------------------------------------------------------
  // Channel 2 of the capture
  // Only the frames 0 to P - 1 before channel 2 is captured, requests, preparations and starts
  // alike
  a_prep_channel2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !m_prep_valid || m_prep_desc[`XT_DESC_STEP] < (16'd1 << log2p) || cap_complete);
  a_go_channel2 :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(m_go || held_reg) || cap_complete ||
                   issued_forward_reg < (4'(phases) << log2p));

  // ---------------------------------------------------------------------------
  // Stop
  // No frame, command or new preparation after a stop, and idle with every owner clear soon after
  // the last frame is written
  a_stop_no_go :
  assert property (@(posedge clk) disable iff (!rst_n) !stopped_reg || !m_go);
  a_stop_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) !stopped_reg || !m_cmd_valid);
  a_stop_no_prep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !stopped_reg || !m_prep_valid || prep_valid_d1_reg);

  // A preparation that waits stays offered and unchanged until the wipe takes it, unless the
  // stage has stopped
  a_prep_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_reg || !prep_wait_d1_reg || stopped_reg ||
                   (m_prep_valid && m_prep_desc == prep_desc_d1_reg));
  a_stop_settles :
  assert property (@(posedge clk) disable iff (!rst_n) settle_reg < 3'(SETTLE_CYCLES));
  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   active || (engine_owner == '0 && !capture_ingress));
  a_idle_drained :
  assert property (@(posedge clk) disable iff (!rst_n) (active || idle) && (!idle || !outstanding));

  // Forward frames within the job, and no frame or command while idle
  a_forward_count :
  assert property (@(posedge clk) disable iff (!rst_n) !active || forward_reg <= frames);
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   active || (!m_prep_valid && !m_cmd_valid && !m_go));

  // A waiting command is withdrawn only when the activation stops
  a_command_withdrawn :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !live_reg || !cmd_wait_d1_reg || (m_cmd_valid && m_cmd_pass == cmd_pass_d1_reg));

  // Done only with every frame written and none in the engine input
  a_done_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !done || (fly_reg == '0 && unwritten_reg == '0));

  // A flush only with no frame half way into the engine
  a_flush_between :
  assert property (@(posedge clk) disable iff (!rst_n) !live_reg || !m_flush || fly_d1_reg == '0);

endmodule

`undef XT_EXCISE_RULE
