// Tracker context generation proof harness
`include "xt_defs.vh"

module trk_gen_formal (
    input logic                 clk,
    input logic                 rst_in,
    input logic                 ho_valid,
    input logic                 ho_first,
    input logic [          2:0] ho_link,
    input logic [`XT_CTX_W-1:0] ho_ctx,
    input logic                 stop_valid,
    input logic [          2:0] stop_link,
    input logic                 wr_valid,
    input logic [          2:0] wr_link,
    input logic [`XT_CTX_W-1:0] wr_data,
    input logic [          2:0] rd_link_a,
    input logic [          2:0] rd_link_b
);

  logic                          rst_n;
  logic                          wr_taken;
  logic [         `XT_CTX_W-1:0] rd_data_a;
  logic [         `XT_CTX_W-1:0] rd_data_b;
  logic [    8*`XT_TSTATE_W-1:0] link_state;
  logic [8*`XT_TRK_STATUS_W-1:0] link_status;
  logic [   8*`XT_TRK_GEN_W-1:0] link_gen;

  // Start in reset, then reset at will
  logic                          init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_trk_ctx dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .ho_valid   (ho_valid),
      .ho_first   (ho_first),
      .ho_link    (ho_link),
      .ho_ctx     (ho_ctx),
      .stop_valid (stop_valid),
      .stop_link  (stop_link),
      .wr_valid   (wr_valid),
      .wr_link    (wr_link),
      .wr_data    (wr_data),
      .wr_taken   (wr_taken),
      .rd_link_a  (rd_link_a),
      .rd_data_a  (rd_data_a),
      .rd_link_b  (rd_link_b),
      .rd_data_b  (rd_data_b),
      .link_state (link_state),
      .link_status(link_status),
      .link_gen   (link_gen)
  );

  xt_trk_gen_formal_sva u_check (
      .clk       (clk),
      .rst_n     (rst_n),
      .ho_valid  (ho_valid),
      .ho_first  (ho_first),
      .ho_link   (ho_link),
      .ho_ctx    (ho_ctx),
      .stop_valid(stop_valid),
      .stop_link (stop_link),
      .wr_valid  (wr_valid),
      .wr_link   (wr_link),
      .wr_data   (wr_data),
      .wr_taken  (wr_taken),
      .link_state(link_state),
      .link_gen  (link_gen),
      .ctx_reg   (dut.ctx_reg)
  );

endmodule
