// Excision stage of the sequencer
`include "xt_defs.vh"

module xt_seq_excise #(
    parameter FRAMES = 12
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       start,
    input  wire                       stop,
    input  wire                       cap_complete,
    input  wire [    `XT_LOG2N_W-1:0] log2n,
    input  wire [    `XT_LOG2K_W-1:0] log2k,
    input  wire [    `XT_LOG2P_W-1:0] log2p,
    // wipe
    output reg                        m_prep_valid,
    input  wire                       s_prep_ready,
    output wire [     `XT_DESC_W-1:0] m_prep_desc,
    input  wire                       s_prep_done,
    output reg                        m_go,
    output reg                        m_flush,
    // excision unit
    output reg                        m_cmd_valid,
    input  wire                       s_cmd_ready,
    output reg  [                1:0] m_cmd_pass,
    output reg  [`XT_EXC_FRAME_W-1:0] m_cmd_frame,
    output reg  [                1:0] m_cmd_phase,
    output reg  [    `XT_LANE_AW-1:0] m_cmd_base0,
    output reg  [     `XT_DESC_W-1:0] m_cmd_desc,
    input  wire [                3:0] s_done,
    // engine input and writer
    input  wire                       s_fr_valid,
    input  wire                       s_fr_last,
    input  wire                       s_done_valid,
    input  wire [     `XT_DESC_W-1:0] s_done_desc,
    // owners and status
    output wire                       capture_ingress,
    output reg  [         FRAMES-1:0] engine_owner,
    output wire                       active,
    output wire                       idle,
    output reg                        done
);

  localparam [1:0] PASS_START = 2'd0;
  localparam [1:0] PASS_SCAN = 2'd1;
  localparam [1:0] PASS_INVERSE = 2'd2;
  localparam [1:0] PASS_PACK = 2'd3;

  localparam [2:0] X_IDLE = 3'd0;
  localparam [2:0] X_START = 3'd1;
  localparam [2:0] X_RUN = 3'd2;
  localparam [2:0] X_STOP = 3'd3;
  localparam [2:0] X_DRAIN = 3'd4;

  localparam COUNT_W = 4;
  localparam FRAME_W = `XT_EXC_FRAME_W;
  localparam GAP_W = `XT_LOG2N_MAX + 1;

  reg [2:0] state_reg;
  reg [COUNT_W-1:0] forward_reg;
  reg prep_sent_reg;
  reg [GAP_W-1:0] gap_reg;
  reg [COUNT_W-1:0] forward_written_reg;
  reg [COUNT_W-1:0] scan_issued_reg;
  reg [COUNT_W-1:0] scan_done_reg;
  reg [1:0] inverse_phase_reg;
  reg [FRAME_W-1:0] inverse_frame_reg;
  reg [COUNT_W-1:0] inverse_issued_reg;
  reg [COUNT_W-1:0] inverse_end_reg;
  reg [COUNT_W-1:0] inverse_written_reg;
  reg [2:0] pack_issued_reg;
  reg [2:0] pack_done_reg;
  reg [COUNT_W-1:0] fly_reg;
  reg [COUNT_W-1:0] unwritten_reg;

  // Frame counts of the job: 2P + 1 frames for each of the K phases
  wire [FRAME_W-1:0] last_frame = {{(FRAME_W - 2) {1'b0}}, 2'd2} << log2p;
  wire [COUNT_W-1:0] frames = ({{(COUNT_W - 2) {1'b0}}, 2'd2} << (log2k + log2p)) +
      ({{(COUNT_W - 1) {1'b0}}, 1'b1} << log2k);
  wire [2:0] phases = 3'd1 << log2k;
  wire [1:0] phase_mask = ~(2'b11 << log2k);

  // Frame buffer of frame (i, f): one bank each, two at N = 8,192
  wire wide = (log2n == 4'd13);

  function automatic [3:0] buffer_index(input [1:0] phase, input [FRAME_W-1:0] frame,
                                        input [`XT_LOG2P_W-1:0] fold_log2p);
    reg [3:0] wide_phase;
    begin
      wide_phase   = {2'b00, phase};
      buffer_index = (wide_phase << (fold_log2p + 2'd1)) + wide_phase + frame;
    end
  endfunction

  function automatic [`XT_LANE_AW-1:0] buffer_base(input [1:0] phase, input [FRAME_W-1:0] frame,
                                                   input [`XT_LOG2P_W-1:0] fold_log2p,
                                                   input two_banks);
    reg [3:0] index;
    begin
      index = buffer_index(phase, frame, fold_log2p);
      buffer_base = `XT_SPECTRA_BASE + ({12'd0, index} << (two_banks ? 4'd13 : 4'd12));
    end
  endfunction

  function automatic [`XT_DESC_W-1:0] frame_desc(input [1:0] phase, input [FRAME_W-1:0] frame,
                                                 input inverse, input [`XT_LOG2N_W-1:0] size_log2n,
                                                 input [`XT_LOG2K_W-1:0] size_log2k,
                                                 input [`XT_LOG2P_W-1:0] fold_log2p);
    begin
      frame_desc = {`XT_DESC_W{1'b0}};
      frame_desc[`XT_DESC_KIND] = `XT_KIND_E;
      frame_desc[`XT_DESC_PHASE] = phase;
      frame_desc[`XT_DESC_LOG2N] = size_log2n;
      frame_desc[`XT_DESC_LOG2K] = size_log2k;
      frame_desc[`XT_DESC_INVERSE] = inverse;
      frame_desc[`XT_DESC_FRAME] = frame;
      frame_desc[`XT_DESC_WBASE] = buffer_base(phase, frame, fold_log2p, size_log2n == 4'd13);
    end
  endfunction

  // Forward and scan order: phases inside frames
  wire [COUNT_W-1:0] forward_high = forward_reg >> log2k;
  wire [COUNT_W-1:0] scan_high = scan_issued_reg >> log2k;
  wire [1:0] forward_phase = forward_reg[1:0] & phase_mask;
  wire [FRAME_W-1:0] forward_frame = forward_high;
  wire [1:0] scan_phase = scan_issued_reg[1:0] & phase_mask;
  wire [FRAME_W-1:0] scan_frame = scan_high;

  // Frame index of a written excision frame
  wire done_excise = s_done_valid && (s_done_desc[`XT_DESC_KIND] == `XT_KIND_E);
  wire done_inverse = s_done_desc[`XT_DESC_INVERSE];
  wire [1:0] done_phase = s_done_desc[`XT_DESC_PHASE];
  wire [3:0] done_index = buffer_index(done_phase, s_done_desc[`XT_DESC_FRAME], log2p);
  wire [3:0] end_index = inverse_end_reg;

  // Pass issue decisions: frames 0 to P - 1 lie in channel 1
  wire running = (state_reg == X_RUN);
  wire forward_left = (forward_reg != frames);
  wire forward_open = cap_complete || (forward_frame < ({{(FRAME_W - 1) {1'b0}}, 1'b1} << log2p));
  wire go_fire = running && forward_left && prep_sent_reg && s_prep_done && (gap_reg == 0);
  wire scans_left = (scan_issued_reg != frames);
  wire scan_ready = scans_left && (forward_written_reg > scan_issued_reg);
  wire inverse_ready = (scan_done_reg == frames) && (inverse_issued_reg != frames);
  wire [COUNT_W-1:0] packs_next = {1'b0, pack_issued_reg} + 4'd1;
  wire pack_ready = (pack_issued_reg != phases) &&
      (inverse_written_reg >= (packs_next << (log2p + 2'd1)) + packs_next);
  wire cmd_fire = m_cmd_valid && s_cmd_ready;
  wire inverse_fire = cmd_fire && (m_cmd_pass == PASS_INVERSE);
  wire end_fire = s_fr_valid && s_fr_last && (fly_reg != 0);
  wire inverse_end = end_fire && (inverse_issued_reg != 0);

  // Stage state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= X_IDLE;
      done <= 1'b0;
      m_flush <= 1'b0;
    end else begin
      done <= 1'b0;
      m_flush <= 1'b0;
      case (state_reg)
        X_IDLE:  if (start) state_reg <= X_START;
        X_START: begin
          if (stop) state_reg <= X_STOP;
          else if (cmd_fire) state_reg <= X_RUN;
        end
        X_RUN: begin
          if (stop) begin
            state_reg <= X_STOP;
          end else if (pack_done_reg == phases) begin
            done <= 1'b1;
            state_reg <= X_IDLE;
          end
        end
        X_STOP: begin
          // Flush once no frame is half way into the engine
          if (fly_reg == 0 && !m_go) begin
            m_flush   <= 1'b1;
            state_reg <= X_DRAIN;
          end
        end
        X_DRAIN: begin
          if (unwritten_reg == 0 && !m_flush) state_reg <= X_IDLE;
        end
        default: state_reg <= X_IDLE;
      endcase
    end
  end

  // Forward frames through the wipe
  always @(posedge clk) begin
    if (!rst_n || start) begin
      forward_reg <= {COUNT_W{1'b0}};
      prep_sent_reg <= 1'b0;
      m_prep_valid <= 1'b0;
      m_go <= 1'b0;
      gap_reg <= {GAP_W{1'b0}};
    end else begin
      m_go <= 1'b0;
      if (gap_reg != 0) gap_reg <= gap_reg - 1'b1;
      if (m_prep_valid && (s_prep_ready || !running)) begin
        m_prep_valid  <= 1'b0;
        prep_sent_reg <= running;
      end else if (running && !stop && forward_left && forward_open && !prep_sent_reg &&
                   !m_prep_valid) begin
        m_prep_valid <= 1'b1;
      end
      if (go_fire && !stop) begin
        m_go <= 1'b1;
        prep_sent_reg <= 1'b0;
        forward_reg <= forward_reg + 1'b1;
        gap_reg <= ({{(GAP_W - 1) {1'b0}}, 1'b1} << log2n) - 1'b1;
      end
    end
  end

  assign m_prep_desc = m_prep_valid ? frame_desc(
      forward_phase, forward_frame, 1'b0, log2n, log2k, log2p
  ) : {`XT_DESC_W{1'b0}};

  // Commands: the start, then pack passes first, inverse frames, then scans
  always @(posedge clk) begin
    if (!rst_n || start) begin
      m_cmd_valid <= 1'b0;
      m_cmd_pass  <= PASS_START;
      m_cmd_frame <= {FRAME_W{1'b0}};
      m_cmd_phase <= 2'd0;
      m_cmd_base0 <= {`XT_LANE_AW{1'b0}};
      m_cmd_desc  <= {`XT_DESC_W{1'b0}};
    end else if (cmd_fire || stop) begin
      m_cmd_valid <= 1'b0;
    end else if (!m_cmd_valid && state_reg == X_START) begin
      m_cmd_valid <= 1'b1;
      m_cmd_pass  <= PASS_START;
    end else if (!m_cmd_valid && running) begin
      if (pack_ready) begin
        m_cmd_valid <= 1'b1;
        m_cmd_pass  <= PASS_PACK;
        m_cmd_frame <= {FRAME_W{1'b0}};
        m_cmd_phase <= pack_issued_reg[1:0];
        m_cmd_base0 <= buffer_base(pack_issued_reg[1:0], {FRAME_W{1'b0}}, log2p, wide);
        m_cmd_desc  <= {`XT_DESC_W{1'b0}};
      end else if (inverse_ready) begin
        m_cmd_valid <= 1'b1;
        m_cmd_pass  <= PASS_INVERSE;
        m_cmd_frame <= inverse_frame_reg;
        m_cmd_phase <= inverse_phase_reg;
        m_cmd_base0 <= buffer_base(inverse_phase_reg, inverse_frame_reg, log2p, wide);
        m_cmd_desc  <= frame_desc(inverse_phase_reg, inverse_frame_reg, 1'b1, log2n, log2k, log2p);
      end else if (scan_ready) begin
        m_cmd_valid <= 1'b1;
        m_cmd_pass  <= PASS_SCAN;
        m_cmd_frame <= scan_frame;
        m_cmd_phase <= scan_phase;
        m_cmd_base0 <= buffer_base(scan_phase, scan_frame, log2p, wide);
        m_cmd_desc  <= {`XT_DESC_W{1'b0}};
      end
    end
  end

  // Pass counters
  always @(posedge clk) begin
    if (!rst_n || start) begin
      forward_written_reg <= {COUNT_W{1'b0}};
      scan_issued_reg <= {COUNT_W{1'b0}};
      scan_done_reg <= {COUNT_W{1'b0}};
      inverse_phase_reg <= 2'd0;
      inverse_frame_reg <= {FRAME_W{1'b0}};
      inverse_issued_reg <= {COUNT_W{1'b0}};
      inverse_end_reg <= {COUNT_W{1'b0}};
      inverse_written_reg <= {COUNT_W{1'b0}};
      pack_issued_reg <= 3'd0;
      pack_done_reg <= 3'd0;
    end else begin
      if (done_excise && !done_inverse) forward_written_reg <= forward_written_reg + 1'b1;
      if (done_excise && done_inverse) inverse_written_reg <= inverse_written_reg + 1'b1;
      if (cmd_fire && m_cmd_pass == PASS_SCAN) scan_issued_reg <= scan_issued_reg + 1'b1;
      if (s_done[1]) scan_done_reg <= scan_done_reg + 1'b1;
      if (s_done[3]) pack_done_reg <= pack_done_reg + 1'b1;
      if (cmd_fire && m_cmd_pass == PASS_PACK) pack_issued_reg <= pack_issued_reg + 1'b1;
      if (inverse_end) inverse_end_reg <= inverse_end_reg + 1'b1;
      if (inverse_fire) begin
        inverse_issued_reg <= inverse_issued_reg + 1'b1;
        inverse_frame_reg <= (inverse_frame_reg == last_frame) ? {FRAME_W{1'b0}} :
            inverse_frame_reg + 1'b1;
        if (inverse_frame_reg == last_frame) inverse_phase_reg <= inverse_phase_reg + 2'd1;
      end
    end
  end

  // Frames between issue and their last input beat, and between issue and their write
  always @(posedge clk) begin
    if (!rst_n) begin
      fly_reg <= {COUNT_W{1'b0}};
      unwritten_reg <= {COUNT_W{1'b0}};
    end else begin
      fly_reg <= fly_reg + {3'd0, m_go || inverse_fire} - {3'd0, end_fire};
      unwritten_reg <= unwritten_reg + {3'd0, m_go || inverse_fire} - {3'd0, done_excise};
    end
  end

  // Frame buffer owners: the writer from the go of a forward frame or the last input beat of an
  // inverse frame until the frame is written, the product port otherwise
  wire [3:0] forward_go_index = buffer_index(forward_phase, forward_frame, log2p);
  integer t;
  always @(posedge clk) begin
    if (!rst_n || start) begin
      engine_owner <= {FRAMES{1'b0}};
    end else begin
      for (t = 0; t < FRAMES; t = t + 1) begin
        if (done_excise && done_index == t[3:0]) engine_owner[t] <= 1'b0;
        else if (go_fire && !stop && forward_go_index == t[3:0]) engine_owner[t] <= 1'b1;
        else if (inverse_end && end_index == t[3:0]) engine_owner[t] <= 1'b1;
      end
    end
  end

  // Hand the capture to the ingress write channel once every forward frame has been read
  assign capture_ingress = (scan_done_reg == frames) && (state_reg != X_IDLE);
  assign active = (state_reg != X_IDLE);
  assign idle = (state_reg == X_IDLE) && (fly_reg == 0) && (unwritten_reg == 0);

  wire unused_done = s_done[0] ^ s_done[2] ^ ^s_done_desc[`XT_DESC_W-1:16] ^
      ^s_done_desc[10:5] ^ s_done_desc[2];

endmodule
