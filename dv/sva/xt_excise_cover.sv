// Test plan cover points of interference excision
`include "xt_defs.vh"

module xt_excise_cover (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_cmd_valid,
    input logic                   s_cmd_ready,
    input logic [            1:0] s_cmd_pass,
    input logic [`XT_LOG2N_W-1:0] s_cmd_log2n,
    input logic [`XT_LOG2K_W-1:0] s_cmd_log2k,
    input logic                   flush,
    input logic [            3:0] m_done,
    input logic [            4:0] res_shift,
    input logic [           14:0] res_zeroed
);

  // Passes of the excision page
  localparam int P_FORWARD = 0;
  localparam int P_SCAN = 1;
  localparam int P_INVERSE = 2;
  localparam int P_PACK = 3;

  logic [3:0] busy_reg;
  logic [3:0] busy_next;
  logic [2:0] inverse_ended_reg;
  logic       taken;

  assign taken = s_cmd_valid && s_cmd_ready;

  // Track each pass from its command to its done pulse
  always_comb begin
    busy_next = busy_reg & ~m_done;
    if (taken) busy_next[s_cmd_pass] = 1'b1;
    if (flush) busy_next = 4'd0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) busy_reg <= 4'd0;
    else busy_reg <= busy_next;
  end

  // Count the cycles since an inverse read ended, up to 7
  always_ff @(posedge clk) begin
    if (!rst_n) inverse_ended_reg <= 3'd7;
    else if (m_done[P_INVERSE]) inverse_ended_reg <= 3'd0;
    else if (inverse_ended_reg != 3'd7) inverse_ended_reg <= inverse_ended_reg + 3'd1;
  end

  // Every pass, and every K and the smallest and largest N of a forward frame
  c_exc_forward :
  cover property (@(posedge clk) disable iff (!rst_n) taken && s_cmd_pass == P_FORWARD);
  c_exc_scan :
  cover property (@(posedge clk) disable iff (!rst_n) taken && s_cmd_pass == P_SCAN);
  c_exc_inverse :
  cover property (@(posedge clk) disable iff (!rst_n) taken && s_cmd_pass == P_INVERSE);
  c_exc_pack :
  cover property (@(posedge clk) disable iff (!rst_n) taken && s_cmd_pass == P_PACK);
  c_exc_pack_done :
  cover property (@(posedge clk) disable iff (!rst_n) m_done[P_PACK]);
  c_exc_k1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && s_cmd_pass == P_FORWARD && s_cmd_log2k == 0);
  c_exc_k2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && s_cmd_pass == P_FORWARD && s_cmd_log2k == 1);
  c_exc_k4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && s_cmd_pass == P_FORWARD && s_cmd_log2k == 2);
  c_exc_n1024 :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && s_cmd_pass == P_FORWARD && s_cmd_log2n == 10);
  c_exc_n8192 :
  cover property (@(posedge clk) disable iff (!rst_n)
      taken && s_cmd_pass == P_FORWARD && s_cmd_log2n == 13);

  // Zeroed count and shift when the last pack pass of an activation ends
  c_exc_zeroed_none :
  cover property (@(posedge clk) disable iff (!rst_n) m_done[P_PACK] && res_zeroed == 0);
  c_exc_zeroed_some :
  cover property (@(posedge clk) disable iff (!rst_n) m_done[P_PACK] && res_zeroed != 0);
  c_exc_shift_low :
  cover property (@(posedge clk) disable iff (!rst_n) m_done[P_PACK] && res_shift == 0);
  c_exc_shift_high :
  cover property (@(posedge clk) disable iff (!rst_n) m_done[P_PACK] && res_shift == 15);

  // A flush (abort, memory error or slot end) inside each pass
  c_exc_flush_forward :
  cover property (@(posedge clk) disable iff (!rst_n) flush && busy_reg[P_FORWARD]);
  c_exc_flush_scan :
  cover property (@(posedge clk) disable iff (!rst_n) flush && busy_reg[P_SCAN]);
  // Count a flush just after an inverse read too, because an abort during the read arrives then
  c_exc_flush_inverse :
  cover property (@(posedge clk) disable iff (!rst_n)
      flush && (busy_reg[P_INVERSE] || inverse_ended_reg < 3'd4));
  c_exc_flush_pack :
  cover property (@(posedge clk) disable iff (!rst_n) flush && busy_reg[P_PACK]);

endmodule

bind xt_excise xt_excise_cover u_excise_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_cmd_valid(s_cmd_valid),
    .s_cmd_ready(s_cmd_ready),
    .s_cmd_pass (s_cmd_pass),
    .s_cmd_log2n(s_cmd_log2n),
    .s_cmd_log2k(s_cmd_log2k),
    .flush      (flush),
    .m_done     (m_done),
    .res_shift  (res_shift),
    .res_zeroed (res_zeroed)
);
