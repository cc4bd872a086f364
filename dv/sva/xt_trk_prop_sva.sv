// Propagator checker
`include "xt_defs.vh"

module xt_trk_prop_sva (
    input wire                             clk,
    input wire                             rst_n,
    input wire                             s_valid,
    input wire                             s_ready,
    input wire        [    `XT_CODE_W-1:0] s_chip,
    input wire        [              31:0] s_frac,
    input wire        [`XT_TRK_RATE_W-1:0] s_rate,
    input wire        [              31:0] s_cphase,
    input wire        [              31:0] s_fcw,
    input wire        [              47:0] s_time,
    input wire        [    `XT_CODE_W-1:0] s_length,
    input wire        [              47:0] s_target,
    input wire        [               3:0] s_tag,
    input wire                             m_valid,
    input wire        [    `XT_CODE_W-1:0] m_chip,
    input wire        [              31:0] m_frac,
    input wire        [              31:0] m_cphase,
    input wire        [               3:0] m_tag,
    input wire                             total_ready_reg,
    input wire signed [              37:0] acc_reg
);

  localparam LATENCY = `XT_TRK_PROP_LATENCY;

  // Track the request in flight
  reg outstanding_reg;
  reg [7:0] age_reg;
  reg [3:0] tag_reg;
  reg [`XT_CODE_W-1:0] length_reg;
  wire accept = s_valid && s_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 1'b0;
      age_reg <= 8'd0;
    end else begin
      if (accept) begin
        outstanding_reg <= 1'b1;
        age_reg <= 8'd1;
      end else if (m_valid) begin
        outstanding_reg <= 1'b0;
        age_reg <= 8'd0;
      end else if (outstanding_reg && age_reg != 8'hff) begin
        age_reg <= age_reg + 8'd1;
      end
    end
    if (accept) begin
      tag_reg <= s_tag;
      length_reg <= s_length;
    end
  end

  // Hold a request until it is taken
  a_request_hold :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && !s_ready |=> s_valid && $stable(
      {s_chip, s_frac, s_rate, s_cphase, s_fcw, s_time, s_length, s_target, s_tag}
  ));

  // Answer every request once, in time
  a_answer_requested :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> outstanding_reg);

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !outstanding_reg || m_valid);

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg |-> age_reg <= LATENCY);

  a_answer_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(
      {m_chip, m_frac, m_cphase, m_tag}
  ));

  a_answer_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_tag == tag_reg);

  // Keep the chip below the length
  a_chip_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_chip < length_reg);

  a_length_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> s_length != 0);

  // Keep the whole chips within the reduction width
  a_total_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      total_ready_reg |-> acc_reg >= -38'sd2147483648 && acc_reg <= 38'sd2147483647);

endmodule
