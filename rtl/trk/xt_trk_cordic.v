// Vectoring CORDIC
module xt_trk_cordic (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        start,
    input  wire [31:0] s_x,
    input  wire [31:0] s_y,
    output reg         done,
    output wire [34:0] m_magnitude,
    output wire [15:0] m_angle
);

  localparam IN_W = 32;
  localparam REG_W = 35;
  localparam ANGLE_W = 16;
  localparam ITER_W = 4;
  localparam [ITER_W-1:0] LAST_ITER = 4'd15;
  localparam [ANGLE_W-1:0] HALF_TURN = 16'd32768;

  localparam PHASE_IDLE = 2'd0;
  localparam PHASE_FOLD = 2'd1;
  localparam PHASE_ITERATE = 2'd2;

  reg [1:0] phase_reg;
  reg [ITER_W-1:0] iter_reg;
  reg signed [IN_W-1:0] in_x_reg;
  reg signed [IN_W-1:0] in_y_reg;
  reg signed [REG_W-1:0] x_reg;
  reg signed [REG_W-1:0] y_reg;
  reg [ANGLE_W-1:0] z_reg;

  // Arctangent table
  reg [ANGLE_W-1:0] step_angle;
  always @(*) begin
    case (iter_reg)
      4'd0: step_angle = 16'd8192;
      4'd1: step_angle = 16'd4836;
      4'd2: step_angle = 16'd2555;
      4'd3: step_angle = 16'd1297;
      4'd4: step_angle = 16'd651;
      4'd5: step_angle = 16'd326;
      4'd6: step_angle = 16'd163;
      4'd7: step_angle = 16'd81;
      4'd8: step_angle = 16'd41;
      4'd9: step_angle = 16'd20;
      4'd10: step_angle = 16'd10;
      4'd11: step_angle = 16'd5;
      4'd12: step_angle = 16'd3;
      4'd13: step_angle = 16'd1;
      4'd14: step_angle = 16'd1;
      default: step_angle = 16'd0;
    endcase
  end

  // Sequence the load, fold and sixteen iterations
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
      iter_reg  <= {ITER_W{1'b0}};
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      case (phase_reg)
        PHASE_FOLD: begin
          phase_reg <= PHASE_ITERATE;
          iter_reg  <= {ITER_W{1'b0}};
        end
        PHASE_ITERATE: begin
          iter_reg <= iter_reg + 1'b1;
          if (iter_reg == LAST_ITER) begin
            phase_reg <= PHASE_IDLE;
            done      <= 1'b1;
          end
        end
        default: begin
          if (start) phase_reg <= PHASE_FOLD;
        end
      endcase
    end
  end

  // Capture the vector
  always @(posedge clk) begin
    if (start) begin
      in_x_reg <= s_x;
      in_y_reg <= s_y;
    end
  end

  // Fold the left half plane and rotate
  wire signed [REG_W-1:0] wide_x = {{(REG_W - IN_W) {in_x_reg[IN_W-1]}}, in_x_reg};
  wire signed [REG_W-1:0] wide_y = {{(REG_W - IN_W) {in_y_reg[IN_W-1]}}, in_y_reg};
  wire signed [REG_W-1:0] shifted_x = x_reg >>> iter_reg;
  wire signed [REG_W-1:0] shifted_y = y_reg >>> iter_reg;
  wire rotate_down = !y_reg[REG_W-1];

  // Form both directions and pick by the sign of y afterwards, to keep the select off the adder inputs
  wire signed [REG_W-1:0] x_up = x_reg - shifted_y;
  wire signed [REG_W-1:0] x_down = x_reg + shifted_y;
  wire signed [REG_W-1:0] y_up = y_reg + shifted_x;
  wire signed [REG_W-1:0] y_down = y_reg - shifted_x;

  always @(posedge clk) begin
    if (phase_reg == PHASE_FOLD) begin
      if (in_x_reg[IN_W-1]) begin
        x_reg <= -wide_x;
        y_reg <= -wide_y;
        z_reg <= HALF_TURN;
      end else begin
        x_reg <= wide_x;
        y_reg <= wide_y;
        z_reg <= {ANGLE_W{1'b0}};
      end
    end else if (phase_reg == PHASE_ITERATE) begin
      if (rotate_down) begin
        x_reg <= x_down;
        y_reg <= y_down;
        z_reg <= z_reg + step_angle;
      end else begin
        x_reg <= x_up;
        y_reg <= y_up;
        z_reg <= z_reg - step_angle;
      end
    end
  end

  assign m_magnitude = x_reg;
  assign m_angle = z_reg;

endmodule
