// Record FIFO proof harness
module rec_fifo_formal (
    input logic       clk,
    input logic       rst_in,
    input logic       s_rec_valid,
    input logic [7:0] s_rec_data,
    input logic       m_axis_tready,
    input logic       pick
);

  localparam int RECORDS = 8;
  localparam int BEATS = 4;
  localparam int BEAT_W = 2;

  logic rst_n;
  logic s_rec_ready;
  logic m_axis_tvalid;
  logic [BEAT_W-1:0] m_axis_tdata;
  logic m_axis_tlast;

  // Start in reset, then reset at will
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_csr_rec_fifo #(
      .RECORDS(RECORDS),
      .BEATS  (BEATS),
      .BEAT_W (BEAT_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rec_valid  (s_rec_valid),
      .s_rec_ready  (s_rec_ready),
      .s_rec_data   (s_rec_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast)
  );

  xt_csr_rec_fifo_formal_sva #(
      .RECORDS(RECORDS),
      .BEATS  (BEATS),
      .BEAT_W (BEAT_W)
  ) u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rec_valid  (s_rec_valid),
      .s_rec_ready  (s_rec_ready),
      .s_rec_data   (s_rec_data),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tlast (m_axis_tlast),
      .pick_free    (pick)
  );

endmodule
