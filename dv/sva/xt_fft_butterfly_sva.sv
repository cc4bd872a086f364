// Transform engine stage growth checks
module xt_fft_butterfly_sva #(
    parameter STAGE = 1,
    parameter OUT_W = STAGE + 17
) (
    input logic               clk,
    input logic               rst_n,
    input logic               m_valid,
    input logic [2*OUT_W-1:0] m_upper,
    input logic [2*OUT_W-1:0] m_lower
);

  // After stage p a point is at most 2^p times the largest input magnitude
  // (32768 * sqrt(2)), plus the rounding growth, which stays below 2^p.
  localparam longint LIMIT = longint'(46342) << STAGE;

  function automatic logic within_limit(input logic [OUT_W-1:0] value);
    longint wide = longint'($signed(value));
    return wide <= LIMIT && wide >= -LIMIT;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> within_limit(
      m_upper[2*OUT_W-1:OUT_W]
  ) && within_limit(
      m_upper[OUT_W-1:0]
  ) && within_limit(
      m_lower[2*OUT_W-1:OUT_W]
  ) && within_limit(
      m_lower[OUT_W-1:0]
  ))
  else $error("stage %0d output outside its growth bound", STAGE);

endmodule
