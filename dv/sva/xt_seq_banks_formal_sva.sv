// Sequencer bank ownership checker
`include "xt_defs.vh"

// Rules that the sequencer places on the bank map's inputs: assumed by the
// proof, asserted wherever the checker is bound to the sequencer
`ifdef FORMAL
`define XT_BANKS_RULE assume
`else
`define XT_BANKS_RULE assert
`endif

module xt_seq_banks_formal_sva (
    input logic                            clk,
    input logic                            rst_n,
    input logic [         `XT_LOG2N_W-1:0] log2n,
    input logic [         `XT_LOG2K_W-1:0] log2k,
    input logic [         `XT_LOG2P_W-1:0] log2p,
    input logic                            kept,
    input logic [                     3:0] slots,
    input logic [                     1:0] capture_use0,
    input logic [                     1:0] capture_use1,
    input logic                            buffers_on,
    input logic                            clear,
    input logic                            go_valid,
    input logic [          `XT_KIND_W-1:0] go_kind,
    input logic                            go_chan,
    input logic [                     1:0] go_term,
    input logic [                     2:0] go_slot,
    input logic                            end_valid,
    input logic [          `XT_KIND_W-1:0] end_kind,
    input logic                            end_chan,
    input logic [                     2:0] end_slot,
    input logic                            s_done_valid,
    input logic [          `XT_DESC_W-1:0] s_done_desc,
    input logic [                     7:0] x_ready,
    input logic [                     7:0] slot_ready,
    input logic [                8*16-1:0] slot_tag,
    input logic [`XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input logic                            excise_on,
    input logic [                    11:0] excise_engine
);

  localparam int XBUF = 8;
  localparam int EXCISE_FRAMES = 12;
  localparam int NBUF = 16;
  localparam int LANE_BANKS = `XT_LANE_BANKS;
  localparam int PW = `XT_PORT_W;
  localparam logic [1:0] USE_NONE = 2'd0;
  localparam logic [1:0] USE_INGRESS = 2'd1;
  localparam logic [1:0] USE_WIPE = 2'd2;
  localparam logic [1:0] USE_TRACKER = 2'd3;

  // Job size and the buffers in use: K*P spectra per channel
  logic wide;
  logic [2:0] term_count;
  logic [3:0] slots_used;
  logic [3:0] buffer_banks;

  assign wide = (log2n == 4'd13);
  assign term_count = 3'd1 << (log2k + log2p);
  assign slots_used = kept ? slots : 4'd2;
  assign buffer_banks = wide ? 4'd2 : 4'd1;

  // First bank of each buffer from the frame base addresses: X(c, i) at P = 1, X(c, u) packed at
  // max(N, 4096) words above P = 1, replica slots down from the top
  function automatic logic [3:0] first_bank(input int index, input logic [1:0] k_log2,
                                            input logic [1:0] p_log2, input logic is_wide);
    logic [15:0] base;
    if (index < XBUF && p_log2 == 2'd0)
      base = 16'h2000 + (16'(index % 4) << (5'd15 - 5'(k_log2))) +
          (16'(index / 4) << (5'd14 - 5'(k_log2)));
    else if (index < XBUF)
      base = 16'h2000 + (((16'(index / 4) << (k_log2 + p_log2)) + 16'(index % 4)) <<
                         (is_wide ? 4'd13 : 4'd12));
    else base = 16'hE000 - (16'(index - XBUF + 1) << (is_wide ? 4'd13 : 4'd12));
    return base[15:12];
  endfunction

  function automatic logic [PW-1:0] port_of(input logic [1:0] use_code);
    case (use_code)
      USE_INGRESS: return `XT_PORT_INGRESS;
      USE_WIPE: return `XT_PORT_WIPE;
      USE_TRACKER: return `XT_PORT_TRACKER;
      default: return `XT_PORT_NONE;
    endcase
  endfunction

  // Excision frame buffers of a job: 2P + 1 frames per phase
  function automatic logic [4:0] excise_count(input logic [1:0] k_log2, input logic [1:0] p_log2);
    logic [4:0] frames;
    frames = (p_log2 == 2'd0) ? 5'd3 : (p_log2 == 2'd1) ? 5'd5 : 5'd9;
    return frames << k_log2;
  endfunction

  // Capture bank moves: armed, passed to the wipe, back to the ingress for the pack writes, to the
  // tracker for a handoff, and released from any owner
  function automatic logic legal_move(input logic [PW-1:0] from, input logic [PW-1:0] to);
    return from == to || to == `XT_PORT_NONE ||
        (from == `XT_PORT_NONE && to == `XT_PORT_INGRESS) ||
        (from == `XT_PORT_INGRESS && to == `XT_PORT_WIPE) ||
        (from == `XT_PORT_WIPE && to == `XT_PORT_INGRESS) ||
        (from == `XT_PORT_WIPE && to == `XT_PORT_TRACKER);
  endfunction

  // Channel 1 may be ahead of channel 2 by one move only: at the wipe while channel 2 is captured
  function automatic logic legal_split(input logic [PW-1:0] first, input logic [PW-1:0] second);
    return first == second || (first == `XT_PORT_WIPE && second == `XT_PORT_INGRESS);
  endfunction

  function automatic logic in_use(input int index, input logic [2:0] terms, input logic [3:0] used);
    if (index < XBUF) return 3'(index % 4) < terms;
    return 4'(index - XBUF) < used;
  endfunction

  // Decode the buffer of every event
  logic [NBUF-1:0] go_write;
  logic [NBUF-1:0] go_read;
  logic [NBUF-1:0] end_read;
  logic [NBUF-1:0] done_write;
  logic [`XT_KIND_W-1:0] done_kind;
  logic [15:0] done_step;
  logic [2:0] done_slot;
  logic [1:0] done_term;

  assign done_kind = s_done_desc[`XT_DESC_KIND];
  assign done_term = s_done_desc[`XT_DESC_PHASE] + 2'(s_done_desc[`XT_DESC_WINDOW] << log2k);
  assign done_step = s_done_desc[`XT_DESC_STEP];
  assign done_slot = kept ? done_step[2:0] : {2'd0, done_step[0]};

  always_comb begin
    for (int i = 0; i < NBUF; i++) begin
      if (i < XBUF) begin
        go_write[i] = go_valid && go_kind == `XT_KIND_X && go_chan == (i / 4) && go_term == 2'(i % 4);
        go_read[i] = go_valid && go_kind == `XT_KIND_Y && go_chan == (i / 4) && 3'(i % 4) < term_count;
        end_read[i] = end_valid && end_kind == `XT_KIND_Y && end_chan == (i / 4) &&
            3'(i % 4) < term_count;
        done_write[i] = s_done_valid && done_kind == `XT_KIND_X &&
            s_done_desc[`XT_DESC_CHAN] == (i / 4) && done_term == 2'(i % 4);
      end else begin
        go_write[i] = go_valid && go_kind == `XT_KIND_H && go_slot == 3'(i - XBUF);
        go_read[i] = go_valid && go_kind == `XT_KIND_Y && go_slot == 3'(i - XBUF);
        end_read[i] = end_valid && end_kind == `XT_KIND_Y && end_slot == 3'(i - XBUF);
        done_write[i] = s_done_valid && done_kind == `XT_KIND_H && done_slot == 3'(i - XBUF);
      end
    end
  end

  // Follow each buffer: its write, its readers, and its last written step
  logic [NBUF-1:0] open_reg;
  logic [NBUF-1:0] written_reg;
  logic [NBUF-1:0][2:0] readers_reg;
  logic [NBUF-1:0][15:0] step_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      open_reg <= '0;
      written_reg <= '0;
      readers_reg <= '0;
    end else begin
      for (int i = 0; i < NBUF; i++) begin
        if (go_write[i]) begin
          open_reg[i] <= 1'b1;
          written_reg[i] <= 1'b0;
        end else if (done_write[i]) begin
          open_reg[i] <= 1'b0;
          written_reg[i] <= 1'b1;
        end
        readers_reg[i] <= readers_reg[i] + 3'(go_read[i]) - 3'(end_read[i]);
      end
    end
    for (int i = 0; i < NBUF; i++) if (done_write[i]) step_reg[i] <= done_step;
  end

  // Delay the job size and the owner inputs to the registered owners
  logic [`XT_LOG2N_W-1:0] log2n_reg;
  logic [`XT_LOG2K_W-1:0] log2k_reg;
  logic [`XT_LOG2P_W-1:0] log2p_reg;
  logic kept_reg;
  logic [3:0] slots_reg;
  logic [1:0] use0_reg;
  logic [1:0] use1_reg;
  logic on_reg;
  logic live_reg;
  logic excise_reg;
  logic [EXCISE_FRAMES-1:0] excise_engine_reg;

  always_ff @(posedge clk) begin
    excise_reg <= excise_on;
    excise_engine_reg <= excise_engine;
    log2n_reg <= log2n;
    log2k_reg <= log2k;
    log2p_reg <= log2p;
    kept_reg  <= kept;
    slots_reg <= slots;
    use0_reg  <= capture_use0;
    use1_reg  <= capture_use1;
    on_reg    <= buffers_on;
    live_reg  <= rst_n;
  end

  // Expected kind of each bank: capture, a buffer in use, or none
  logic [LANE_BANKS-1:0] capture_bank;
  logic [LANE_BANKS-1:0] buffer_bank;
  logic [LANE_BANKS-1:0][3:0] bank_buffer;
  logic [LANE_BANKS-1:0] bank_shared;
  logic buffer_outside;
  logic [1:0][PW-1:0] capture_port;
  logic [2:0] term_count_reg;
  logic [3:0] slots_used_reg;

  assign term_count_reg = 3'd1 << (log2k_reg + log2p_reg);
  assign slots_used_reg = kept_reg ? slots_reg : 4'd2;

  always_comb begin
    capture_bank = '0;
    buffer_bank  = '0;
    bank_buffer  = '0;
    bank_shared  = '0;
    capture_bank[0] = 1'b1;
    capture_bank[1] = 1'b1;
    for (int i = 0; i < NBUF; i++) begin
      if (in_use(i, term_count_reg, slots_used_reg)) begin
        for (int m = 0; m < LANE_BANKS; m++) begin
          if (4'(m) >= first_bank(i, log2k_reg, log2p_reg, log2n_reg == 4'd13) &&
              4'(m) < first_bank(i, log2k_reg, log2p_reg, log2n_reg == 4'd13) +
              ((log2n_reg == 4'd13) ? 4'd2 : 4'd1)) begin
            if (buffer_bank[m] || capture_bank[m]) bank_shared[m] = 1'b1;
            buffer_bank[m] = 1'b1;
            bank_buffer[m] = 4'(i);
          end
        end
      end
    end
    buffer_outside = 1'b0;
    for (int i = 0; i < NBUF; i++) begin
      if (in_use(i, term_count_reg, slots_used_reg) &&
          (first_bank(i, log2k_reg, log2p_reg, log2n_reg == 4'd13) < 4'd2 ||
           5'(first_bank(i, log2k_reg, log2p_reg, log2n_reg == 4'd13)) +
           ((log2n_reg == 4'd13) ? 5'd2 : 5'd1) > 5'(LANE_BANKS)))
        buffer_outside = 1'b1;
    end
    capture_port[0] = port_of(use0_reg);
    capture_port[1] = port_of(use1_reg);
  end

  // Keep the owners of the last cycle and the buffer state two cycles back
  logic [`XT_BANKS*PW-1:0] owner_reg;
  logic [NBUF-1:0] open_d1_reg;
  logic [NBUF-1:0] open_d2_reg;
  logic [NBUF-1:0] written_d1_reg;
  logic [NBUF-1:0] idle_d1_reg;
  logic [NBUF-1:0] idle_d2_reg;
  logic clear_d1_reg;
  logic clear_d2_reg;
  logic excise_d2_reg;
  logic [2:0] since_go_reg;

  always_ff @(posedge clk) begin
    owner_reg    <= bank_owner;
    excise_d2_reg <= excise_reg;
    clear_d1_reg <= clear;
    clear_d2_reg <= clear_d1_reg;
    if (!rst_n) begin
      open_d1_reg <= '0;
      open_d2_reg <= '0;
      written_d1_reg <= '0;
      idle_d1_reg <= '0;
      idle_d2_reg <= '0;
    end else begin
      open_d1_reg <= open_reg;
      open_d2_reg <= open_d1_reg;
      written_d1_reg <= written_reg;
      idle_d2_reg <= idle_d1_reg;
      for (int i = 0; i < NBUF; i++) idle_d1_reg[i] <= open_reg[i] && readers_reg[i] == '0;
    end
    if (!rst_n || go_valid) since_go_reg <= '0;
    else if (since_go_reg != 3'd7) since_go_reg <= since_go_reg + 1'b1;
  end

  // Readiness offered to the readers
  logic [NBUF-1:0] ready_now;
  assign ready_now = {slot_ready, x_ready};

  // Buffer state of each bank
  logic [LANE_BANKS-1:0] bank_open_d2;
  logic [LANE_BANKS-1:0] bank_idle_d2;
  logic [LANE_BANKS-1:0] bank_no_reader;
  logic settled;

  always_comb begin
    for (int b = 0; b < LANE_BANKS; b++) begin
      bank_open_d2[b]   = open_d2_reg[bank_buffer[b]];
      bank_idle_d2[b]   = idle_d2_reg[bank_buffer[b]];
      bank_no_reader[b] = readers_reg[bank_buffer[b]] == '0;
    end
  end

  assign settled = rst_n && live_reg && !clear && !clear_d1_reg && !clear_d2_reg;

  // ---------------------------------------------------------------------------
  // Rules of the sequencer
  genvar i;
  genvar m;
  generate
    for (i = 0; i < NBUF; i = i + 1) begin : g_rule
      // Frames only for buffers of the job, one write at a time, readers only of a written buffer
      r_write_in_use :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || !go_write[i] ||
                               in_use(i, term_count, slots_used));
      r_write_single :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || clear || !go_write[i] || !open_reg[i]);
      r_done_open :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || clear || !done_write[i] || open_reg[i]);
      r_read_ready :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || !go_read[i] ||
                               ready_now[i]);
      r_read_count :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || clear || !go_read[i] || readers_reg[i] < 3'd3);
      r_end_count :
      `XT_BANKS_RULE property (@(posedge clk) !rst_n || clear || !end_read[i] || readers_reg[i] != '0);
    end
  endgenerate

  // A written spectrum names its phase below K and its window below P
  r_done_term :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !s_done_valid || done_kind != `XT_KIND_X ||
                           (3'(s_done_desc[`XT_DESC_PHASE]) < (3'd1 << log2k) &&
                            3'(s_done_desc[`XT_DESC_WINDOW]) < (3'd1 << log2p)));

  // Job size fixed while the buffers are on
  r_size_fixed :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !on_reg || !buffers_on || (log2n == log2n_reg &&
                           log2k == log2k_reg && log2p == log2p_reg && kept == kept_reg &&
                           slots == slots_reg));
  r_size_legal :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !buffers_on || (log2n >= 4'd10 && log2n <= 4'd13 &&
                           log2k <= 2'd2 && 5'(log2n) + 5'(log2k) <= 5'd14 &&
                           log2p <= 2'd2 && 3'(log2k) + 3'(log2p) <= 3'd2 &&
                           5'(log2n) + 5'(log2k) + 5'(log2p) <= 5'd14 &&
                           slots <= ((log2p != 2'd0) ? (term_count == 3'd2 ? (wide ? 4'd2 : 4'd8) : 4'd4) :
                                     (log2k == 2'd0) ? (wide ? 4'd3 : 4'd7) :
                                     (log2k == 2'd1) ? (wide ? 4'd2 : 4'd5) : 4'd4)));
  r_events_on :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || buffers_on || !(go_valid || end_valid || s_done_valid));
  r_kinds :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || ((!go_valid || go_kind != 2'd3) &&
                           (!end_valid || end_kind != 2'd3)));

  // Excision frames only while the excision map is on, with the buffers on and no search frame
  r_excise_done :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !s_done_valid || done_kind != 2'd3 || excise_on);
  r_excise_buffers :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !excise_on || buffers_on);
  r_excise_quiet :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !excise_on ||
                           (!go_valid && !end_valid && (!s_done_valid || done_kind == 2'd3) &&
                            open_reg == '0 && readers_reg == '0));
  r_excise_frames :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n ||
                           (excise_on ? (16'(excise_engine) >> excise_count(log2k, log2p)) == '0 :
                            excise_engine == '0));
  r_go_spacing :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !go_valid || since_go_reg >= 3'd3);
  r_off_idle :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || buffers_on || !on_reg ||
                           (open_reg == '0 && readers_reg == '0));
  r_clear_off :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || !clear || !buffers_on);

  // Capture banks move one step at a time, channel 1 first
  r_capture_split :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n ||
                           legal_split(port_of(capture_use0), port_of(capture_use1)));
  r_capture0_move :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || (live_reg ?
                           legal_move(port_of(use0_reg), port_of(capture_use0)) :
                           capture_use0 == USE_NONE));
  r_capture1_move :
  `XT_BANKS_RULE property (@(posedge clk) !rst_n || (live_reg ?
                           legal_move(port_of(use1_reg), port_of(capture_use1)) :
                           capture_use1 == USE_NONE));

  // ---------------------------------------------------------------------------
  // Owners of the capture banks, the buffer banks and the rest
  generate
    for (m = 0; m < LANE_BANKS; m = m + 1) begin : g_bank
      a_lanes_agree :
      assert property (@(posedge clk) !rst_n || bank_owner[m*PW+:PW] ==
                       bank_owner[(m+LANE_BANKS)*PW+:PW]);
      if (m < 2) begin : g_capture
        a_capture_owner :
        assert property (@(posedge clk) !rst_n || !live_reg ||
                         bank_owner[m*PW+:PW] == capture_port[m]);
        a_capture_move :
        assert property (@(posedge clk) !rst_n || !live_reg ||
                         legal_move(owner_reg[m*PW+:PW], bank_owner[m*PW+:PW]));
      end
      a_buffer_owner :
      assert property (@(posedge clk) !rst_n || !live_reg || excise_reg || capture_bank[m] ||
                       !buffer_bank[m] ||
                       (on_reg ? (bank_owner[m*PW+:PW] == `XT_PORT_ENGINE ||
                                  bank_owner[m*PW+:PW] == `XT_PORT_PRODUCT) :
                        bank_owner[m*PW+:PW] == `XT_PORT_NONE));
      a_free_owner :
      assert property (@(posedge clk) !rst_n || !live_reg || excise_reg || capture_bank[m] ||
                       buffer_bank[m] ||
                       bank_owner[m*PW+:PW] == `XT_PORT_NONE);

      // The writer takes a bank only with no reader left, and keeps it until its frame is written
      a_engine_no_reader :
      assert property (@(posedge clk) !settled || excise_reg || !buffer_bank[m] ||
                       bank_owner[m*PW+:PW] != `XT_PORT_ENGINE || bank_no_reader[m]);
      a_engine_writing :
      assert property (@(posedge clk) !settled || excise_reg || !buffer_bank[m] ||
                       bank_owner[m*PW+:PW] != `XT_PORT_ENGINE || bank_open_d2[m]);
      a_engine_held :
      assert property (@(posedge clk) !settled || excise_reg || excise_d2_reg || !buffer_bank[m] ||
                       !on_reg ||
                       owner_reg[m*PW+:PW] != `XT_PORT_ENGINE ||
                       bank_owner[m*PW+:PW] == `XT_PORT_ENGINE || !bank_open_d2[m]);

      // The writer gets the bank two cycles after the last reader has left
      a_engine_granted :
      assert property (@(posedge clk) !settled || excise_reg || excise_d2_reg || !buffer_bank[m] ||
                       !on_reg || !bank_idle_d2[m] ||
                       bank_owner[m*PW+:PW] == `XT_PORT_ENGINE);
    end
  endgenerate

  // Excision map: frame buffer t in bank 2 + t, or banks 2 + 2t and 3 + 2t at N = 8,192, owned by
  // the writer while the excision stage hands it the buffer and by the product port otherwise
  generate
    for (m = 2; m < LANE_BANKS; m = m + 1) begin : g_excise
      logic [3:0] frame;
      logic in_use;
      assign frame = (log2n_reg == 4'd13) ? 4'((m - 2) / 2) : 4'(m - 2);
      assign in_use = 5'(frame) < excise_count(log2k_reg, log2p_reg);
      a_excise_owner :
      assert property (@(posedge clk) !rst_n || !live_reg || !excise_reg ||
                       bank_owner[m*PW+:PW] == (!in_use ? `XT_PORT_NONE :
                                                excise_engine_reg[frame] ? `XT_PORT_ENGINE :
                                                `XT_PORT_PRODUCT));
    end
  endgenerate

  // No two buffers of a job share a bank, and none is in the capture or past the last bank
  generate
    for (m = 0; m < LANE_BANKS; m = m + 1) begin : g_disjoint
      a_buffers_disjoint :
      assert property (@(posedge clk) !rst_n || !live_reg || !on_reg || !bank_shared[m]);
    end
  endgenerate

  a_buffers_inside :
  assert property (@(posedge clk) !rst_n || !live_reg || !on_reg || !buffer_outside);

  // Channel 2 never passes to a reader ahead of channel 1, in both lanes
  a_capture_split :
  assert property (@(posedge clk) !rst_n || !live_reg ||
                   legal_split(bank_owner[0+:PW], bank_owner[PW+:PW]));

  // Every frame buffer of every legal job size fits the banks above the capture
  a_excise_fit :
  assert property (@(posedge clk) !rst_n || !live_reg || !excise_reg ||
                   ((log2n_reg == 4'd13) ? 6'(excise_count(log2k_reg, log2p_reg)) << 1 :
                    6'(excise_count(log2k_reg, log2p_reg))) <= 6'd12);

  // A buffer is offered to readers only when written, not being rewritten, and owned by the product
  generate
    for (i = 0; i < NBUF; i = i + 1) begin : g_ready
      logic [3:0] bank;
      assign bank = first_bank(i, log2k_reg, log2p_reg, log2n_reg == 4'd13);
      a_ready_written :
      assert property (@(posedge clk) !rst_n || !ready_now[i] || (written_d1_reg[i] && !open_d1_reg[i]));
      a_ready_product :
      assert property (@(posedge clk) !settled || excise_reg || !ready_now[i] || !on_reg ||
                       !in_use(i, term_count_reg, slots_used_reg) ||
                       bank_owner[bank*PW+:PW] == `XT_PORT_PRODUCT);
      if (i >= XBUF) begin : g_tag
        a_slot_tag :
        assert property (@(posedge clk) !rst_n || !ready_now[i] ||
                         slot_tag[(i-XBUF)*16+:16] == step_reg[i]);
      end
    end
  endgenerate

endmodule

`undef XT_BANKS_RULE

`ifndef FORMAL
bind xt_seq_banks xt_seq_banks_formal_sva u_formal_sva (.*);
`endif
