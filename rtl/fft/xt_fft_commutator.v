// Transform engine delay commutator
`include "xt_defs.vh"

module xt_fft_commutator #(
    parameter LOG2_MAX       = `XT_FFT_LOG2_MAX,
    parameter FLOP_LINE_BITS = 4096,
    parameter STAGE          = 2,
    parameter DATA_W         = STAGE + 16
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_valid,
    input  wire                s_first,
    input  wire                s_last,
    input  wire [2*DATA_W-1:0] s_upper,
    input  wire [2*DATA_W-1:0] s_lower,
    output wire                m_valid,
    output wire                m_first,
    output wire                m_last,
    output wire [2*DATA_W-1:0] m_upper,
    output wire [2*DATA_W-1:0] m_lower
);

  localparam HALF = 1 << (LOG2_MAX - STAGE);
  localparam COUNT_W = LOG2_MAX + 1 - STAGE;
  localparam MARK_W = 3;
  localparam LINE_W = 2 * DATA_W + MARK_W;

  reg  [ COUNT_W-1:0] count_reg;
  wire [ COUNT_W-1:0] count_now = (s_valid && s_first) ? {COUNT_W{1'b0}} : count_reg;
  wire                swap = count_now[COUNT_W-1];
  wire [  LINE_W-1:0] lower_line;
  wire                lower_filled;
  wire                upper_filled;
  wire [2*DATA_W-1:0] lower_delayed = lower_line[2*DATA_W-1:0];
  wire [  MARK_W-1:0] marks = lower_line[LINE_W-1:2*DATA_W] & {MARK_W{lower_filled & upper_filled}};

  // Count cycles from the frame's first beat
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_now + 1'b1;
    end
  end

  // Delay the lower path with the beat marks
  xt_fft_delay #(
      .FLOP_BITS(FLOP_LINE_BITS),
      .DEPTH(HALF),
      .WIDTH(LINE_W)
  ) u_lower_line (
      .clk(clk),
      .rst_n(rst_n),
      .s_data({s_valid, s_valid && s_first, s_valid && s_last, s_lower}),
      .m_data(lower_line),
      .m_filled(lower_filled)
  );

  // Swap the paths, then delay the upper path
  xt_fft_delay #(
      .FLOP_BITS(FLOP_LINE_BITS),
      .DEPTH(HALF),
      .WIDTH(2 * DATA_W)
  ) u_upper_line (
      .clk(clk),
      .rst_n(rst_n),
      .s_data(swap ? lower_delayed : s_upper),
      .m_data(m_upper),
      .m_filled(upper_filled)
  );

  assign m_lower = swap ? s_upper : lower_delayed;
  assign m_valid = marks[2];
  assign m_first = marks[1];
  assign m_last  = marks[0];

endmodule
