// Jump engine proof harness
`include "xt_defs.vh"

module jump_formal (
    input logic                                       clk,
    input logic                                       rst_in,
    input logic [               `XT_JUMP_CLIENTS-1:0] s_jreq_valid,
    input logic [`XT_JUMP_CLIENTS*`XT_CODE_CFG_W-1:0] s_jreq_cfg,
    input logic [    `XT_JUMP_CLIENTS*`XT_CODE_W-1:0] s_jreq_phase
);

  localparam int C = `XT_JUMP_CLIENTS;
  localparam int CFG_W = `XT_CODE_CFG_W;
  localparam int W = `XT_CODE_W;

  logic rst_n;
  logic [C-1:0] s_jreq_ready;
  logic [C-1:0] m_jresp_valid;
  logic [W-1:0] m_jresp_state;
  logic [W-1:0] m_jresp_phase;

  // Start in reset, then reset at will
  logic init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_codegen_jump dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_jreq_valid (s_jreq_valid),
      .s_jreq_ready (s_jreq_ready),
      .s_jreq_cfg   (s_jreq_cfg),
      .s_jreq_phase (s_jreq_phase),
      .m_jresp_valid(m_jresp_valid),
      .m_jresp_state(m_jresp_state),
      .m_jresp_phase(m_jresp_phase)
  );

  xt_codegen_jump_formal_sva u_check (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_jreq_valid (s_jreq_valid),
      .s_jreq_ready (s_jreq_ready),
      .m_jresp_valid(m_jresp_valid)
  );

  // Clients keep one request outstanding and hold it until granted
  logic [C-1:0] waiting_reg;
  logic [C-1:0] busy_reg;
  logic [C*CFG_W-1:0] cfg_reg;
  logic [C*W-1:0] phase_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg <= '0;
      busy_reg <= '0;
    end else begin
      waiting_reg <= s_jreq_valid & ~s_jreq_ready;
      busy_reg <= (busy_reg | (s_jreq_valid & s_jreq_ready)) & ~m_jresp_valid;
    end
    cfg_reg   <= s_jreq_cfg;
    phase_reg <= s_jreq_phase;
  end

  genvar client;
  generate
    for (client = 0; client < C; client = client + 1) begin : g_client
      m_single :
      assume property (@(posedge clk) !rst_n || !busy_reg[client] || !s_jreq_valid[client]);
      m_hold :
      assume property (@(posedge clk) !rst_n || !waiting_reg[client] || (s_jreq_valid[client] &&
                       s_jreq_cfg[client*CFG_W+:CFG_W] == cfg_reg[client*CFG_W+:CFG_W] &&
                       s_jreq_phase[client*W+:W] == phase_reg[client*W+:W]));
    end
  endgenerate

endmodule
