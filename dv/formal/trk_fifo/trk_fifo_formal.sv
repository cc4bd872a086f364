// Tracker sample FIFO proof harness
`include "xt_defs.vh"

module trk_fifo_formal (
    input logic        clk,
    input logic        rst_in,
    input logic        s_smp_valid,
    input logic [15:0] s_smp_data,
    input logic [ 2:0] s_smp_link,
    input logic        s_smp_active,
    input logic        s_smp_first,
    input logic        s_smp_last,
    input logic [47:0] s_smp_time,
    input logic        m_ready,
    input logic        pick
);

  // Prove at four entries, where the unbounded proof closes
  localparam int DEPTH = 4;

  logic        rst_n;
  logic        m_valid;
  logic [15:0] m_data;
  logic [ 2:0] m_link;
  logic        m_first;
  logic        m_last;
  logic        m_marker;
  logic [47:0] m_time;
  logic        drop_pulse;

  // Start in reset, then reset at will
  logic        init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_trk_fifo #(
      .DEPTH(DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_smp_valid (s_smp_valid),
      .s_smp_data  (s_smp_data),
      .s_smp_link  (s_smp_link),
      .s_smp_active(s_smp_active),
      .s_smp_first (s_smp_first),
      .s_smp_last  (s_smp_last),
      .s_smp_time  (s_smp_time),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_data      (m_data),
      .m_link      (m_link),
      .m_first     (m_first),
      .m_last      (m_last),
      .m_marker    (m_marker),
      .m_time      (m_time),
      .drop_pulse  (drop_pulse)
  );

  xt_trk_fifo_formal_sva #(
      .DEPTH(DEPTH)
  ) u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_smp_valid (s_smp_valid),
      .s_smp_data  (s_smp_data),
      .s_smp_link  (s_smp_link),
      .s_smp_active(s_smp_active),
      .s_smp_first (s_smp_first),
      .s_smp_last  (s_smp_last),
      .s_smp_time  (s_smp_time),
      .m_valid     (m_valid),
      .m_ready     (m_ready),
      .m_data      (m_data),
      .m_link      (m_link),
      .m_first     (m_first),
      .m_last      (m_last),
      .m_marker    (m_marker),
      .m_time      (m_time),
      .drop_pulse  (drop_pulse),
      .pick_free   (pick)
  );

endmodule
