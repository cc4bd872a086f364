// Activation arithmetic
`include "xt_defs.vh"

module xt_seq_setup (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [ `XT_JOB_W-1:0] job,
    input  wire [`XT_CODE_W-1:0] length,
    input  wire                  cap_start,
    input  wire [`XT_TIME_W-1:0] cap_time,
    output wire                  ready,
    output reg  [`XT_CODE_W-1:0] step_mod,
    output reg  [`XT_CODE_W-1:0] base_offset,
    output reg  [`XT_CODE_W-1:0] window_start,
    output reg                   kept,
    output reg  [           3:0] slots
);

  localparam TW = `XT_TIME_W;
  localparam CW = `XT_CODE_W;

  localparam ST_IDLE = 4'd0;
  localparam ST_STEP = 4'd1;
  localparam ST_OFFSET = 4'd2;
  localparam ST_WINDOW = 4'd3;
  localparam ST_WAIT = 4'd4;
  localparam ST_LOW = 4'd5;
  localparam ST_HIGH = 4'd6;
  localparam ST_ABS_LOW = 4'd7;
  localparam ST_ABS_HIGH = 4'd8;
  localparam ST_ELAPSED = 4'd9;
  localparam ST_MOVE = 4'd10;
  localparam ST_WRAP = 4'd11;
  localparam ST_DONE = 4'd12;

  wire [`XT_LOG2N_W-1:0] log2n = job[`XT_JOB_LOG2N];
  wire [`XT_LOG2K_W-1:0] log2k = job[`XT_JOB_LOG2K];
  wire [`XT_LOG2P_W-1:0] log2p = job[`XT_JOB_LOG2P];
  wire [2:0] log2kp = {1'b0, log2k} + {1'b0, log2p};
  wire [`XT_NTH_W-1:0] nth = job[`XT_JOB_NTH];
  wire [CW-1:0] step = job[`XT_JOB_STEP];
  wire [CW-1:0] span = job[`XT_JOB_WIN_SPAN];
  wire [CW-1:0] win_start = job[`XT_JOB_WIN_START];
  wire [TW-1:0] ref_time = job[`XT_JOB_REF_TIME];

  reg [3:0] state_reg;
  reg [TW-1:0] operand_reg;
  reg [CW-1:0] remainder_reg;
  reg [5:0] count_reg;
  reg cap_seen_reg;
  reg [TW-1:0] cap_time_reg;
  reg [24:0] diff_low_reg;
  reg [TW-1:0] diff_reg;
  reg negative_reg;
  reg [24:0] abs_low_reg;
  reg [CW-1:0] window_mod_reg;
  reg [CW:0] move_reg;
  reg [27:0] reach_reg;
  reg [3:0] reach_count_reg;

  // Restoring reduction, one bit per cycle
  wire [CW:0] shifted = {remainder_reg, operand_reg[TW-1]};
  wire [CW+1:0] trial = {1'b0, shifted} - {2'b0, length};
  wire [CW:0] reduced_full = trial[CW+1] ? shifted : trial[CW:0];
  wire [CW-1:0] reduced = reduced_full[CW-1:0];
  wire reduce_last = (count_reg == 6'd0);

  // Replica slots above the spectra, which a folded job packs from bank 2
  reg [3:0] slots_next;
  always @(*) begin
    if (log2p == 2'd0) begin
      case (log2k)
        2'd0: slots_next = (log2n == 4'd13) ? 4'd3 : 4'd7;
        2'd1: slots_next = (log2n == 4'd13) ? 4'd2 : 4'd5;
        default: slots_next = 4'd4;
      endcase
    end else if (log2kp == 3'd1) begin
      slots_next = (log2n == 4'd13) ? 4'd2 : 4'd8;
    end else begin
      slots_next = 4'd4;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      operand_reg <= {TW{1'b0}};
      remainder_reg <= {CW{1'b0}};
      count_reg <= 6'd0;
      cap_seen_reg <= 1'b0;
      cap_time_reg <= {TW{1'b0}};
      diff_low_reg <= 25'd0;
      diff_reg <= {TW{1'b0}};
      negative_reg <= 1'b0;
      abs_low_reg <= 25'd0;
      window_mod_reg <= {CW{1'b0}};
      move_reg <= {(CW + 1) {1'b0}};
      step_mod <= {CW{1'b0}};
      base_offset <= {CW{1'b0}};
      window_start <= {CW{1'b0}};
      kept <= 1'b0;
      slots <= 4'd0;
      reach_reg <= 28'd0;
      reach_count_reg <= 4'd0;
    end else begin
      // Latch the capture time
      if (start) cap_seen_reg <= 1'b0;
      else if (cap_start) begin
        cap_seen_reg <= 1'b1;
        cap_time_reg <= cap_time;
      end

      // Count the slots that the window needs
      if (start) begin
        slots <= slots_next;
        reach_reg <= 28'd0;
        reach_count_reg <= slots_next;
        kept <= 1'b0;
      end else if (reach_count_reg != 4'd0) begin
        reach_reg <= reach_reg + {3'd0, step};
        reach_count_reg <= reach_count_reg - 1'b1;
      end else begin
        kept <= (reach_reg >= {3'd0, span});
      end

      if (count_reg != 6'd0) count_reg <= count_reg - 1'b1;
      if (start) begin
        state_reg <= ST_STEP;
        operand_reg <= {{(TW - CW) {1'b0}}, step};
        remainder_reg <= {CW{1'b0}};
        count_reg <= 6'd47;
      end else begin
        case (state_reg)
          ST_STEP, ST_OFFSET, ST_WINDOW, ST_ELAPSED: begin
            operand_reg   <= {operand_reg[TW-2:0], 1'b0};
            remainder_reg <= reduced;
            if (reduce_last) begin
              remainder_reg <= {CW{1'b0}};
              count_reg <= 6'd47;
              case (state_reg)
                ST_STEP: begin
                  step_mod <= reduced;
                  operand_reg <= (nth == 3'd4) ? {TW{1'b0}} : ({{(TW - 1) {1'b0}}, 1'b1} << log2n);
                  state_reg <= ST_OFFSET;
                end
                ST_OFFSET: begin
                  base_offset <= reduced;
                  operand_reg <= {{(TW - CW) {1'b0}}, win_start};
                  state_reg   <= ST_WINDOW;
                end
                ST_WINDOW: begin
                  window_mod_reg <= reduced;
                  state_reg <= ST_WAIT;
                end
                default: begin
                  move_reg  <= {1'b0, reduced};
                  state_reg <= ST_MOVE;
                end
              endcase
            end
          end
          ST_WAIT: begin
            if (cap_seen_reg) state_reg <= ST_LOW;
          end
          ST_LOW: begin
            diff_low_reg <= {1'b0, cap_time_reg[23:0]} - {1'b0, ref_time[23:0]};
            state_reg <= ST_HIGH;
          end
          ST_HIGH: begin
            diff_reg <= {
              cap_time_reg[TW-1:24] - ref_time[TW-1:24] - {23'd0, diff_low_reg[24]},
              diff_low_reg[23:0]
            };
            state_reg <= ST_ABS_LOW;
          end
          ST_ABS_LOW: begin
            negative_reg <= diff_reg[TW-1];
            abs_low_reg <= diff_reg[TW-1] ? ({1'b0, ~diff_reg[23:0]} + 25'd1) :
                {1'b0, diff_reg[23:0]};
            state_reg <= ST_ABS_HIGH;
          end
          ST_ABS_HIGH: begin
            operand_reg <= ({negative_reg ? (~diff_reg[TW-1:24] + {23'd0, abs_low_reg[24]}) :
                diff_reg[TW-1:24], abs_low_reg[23:0]}) >> log2k;
            remainder_reg <= {CW{1'b0}};
            count_reg <= 6'd47;
            state_reg <= ST_ELAPSED;
          end
          ST_MOVE: begin
            move_reg <= negative_reg ? ({1'b0, window_mod_reg} - move_reg) :
                ({1'b0, window_mod_reg} + move_reg);
            state_reg <= ST_WRAP;
          end
          ST_WRAP: begin
            if (negative_reg) begin
              window_start <= move_reg[CW] ? (move_reg[CW-1:0] + length) : move_reg[CW-1:0];
            end else begin
              window_start <= (move_reg >= {1'b0, length}) ? (move_reg[CW-1:0] - length) :
                  move_reg[CW-1:0];
            end
            state_reg <= ST_DONE;
          end
          default: ;
        endcase
      end
    end
  end

  wire unused_setup = ^{job, reduced_full[CW]};

  assign ready = (state_reg == ST_DONE) && (reach_count_reg == 4'd0);

endmodule
