// Setup, read and drain steps of a pass
`include "xt_defs.vh"

module xt_excise_pass #(
    parameter BEAT_W  = `XT_LOG2N_MAX + 1,
    parameter SETUP_W = 3
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire              start,
    input wire [BEAT_W-1:0] beats,
    input wire              drained,

    output wire               busy,
    output wire               load,
    output wire               setup,
    output wire [SETUP_W-1:0] setup_count,
    output wire               read,
    output wire               read_last,
    output wire [ BEAT_W-1:0] beat
);

  localparam [SETUP_W-1:0] READ_START = 4;

  // Steps of a pass
  localparam [1:0] STEP_IDLE = 2'd0;
  localparam [1:0] STEP_SETUP = 2'd1;
  localparam [1:0] STEP_READ = 2'd2;
  localparam [1:0] STEP_DRAIN = 2'd3;

  reg [1:0] step_reg;
  reg [SETUP_W-1:0] setup_reg;
  reg [BEAT_W-1:0] beat_reg;

  assign busy = step_reg != STEP_IDLE;
  assign load = start && step_reg == STEP_IDLE;
  assign setup = step_reg == STEP_SETUP;
  assign setup_count = setup_reg;
  assign read = step_reg == STEP_READ;
  assign read_last = read && beat_reg == beats - 1'b1;
  assign beat = beat_reg;

  // Sequence the pass
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      step_reg  <= STEP_IDLE;
      setup_reg <= {SETUP_W{1'b0}};
      beat_reg  <= {BEAT_W{1'b0}};
    end else begin
      case (step_reg)
        STEP_IDLE: begin
          setup_reg <= {SETUP_W{1'b0}};
          beat_reg  <= {BEAT_W{1'b0}};
          if (start) step_reg <= STEP_SETUP;
        end
        STEP_SETUP: begin
          setup_reg <= setup_reg + 1'b1;
          if (setup_reg == READ_START) step_reg <= STEP_READ;
        end
        STEP_READ: begin
          beat_reg <= beat_reg + 1'b1;
          if (read_last) step_reg <= STEP_DRAIN;
        end
        default: begin
          if (drained) step_reg <= STEP_IDLE;
        end
      endcase
    end
  end

endmodule
