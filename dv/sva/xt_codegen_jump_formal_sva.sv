// Jump engine grant and response checker
`include "xt_defs.vh"

module xt_codegen_jump_formal_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [`XT_JUMP_CLIENTS-1:0] s_jreq_valid,
    input logic [`XT_JUMP_CLIENTS-1:0] s_jreq_ready,
    input logic [`XT_JUMP_CLIENTS-1:0] m_jresp_valid
);

  localparam int C = `XT_JUMP_CLIENTS;
  localparam int LIMIT = `XT_JUMP_LATENCY;
  localparam int AGE_W = $clog2(LIMIT + 2);

  // Track the request outstanding at each client and its age
  logic [C-1:0] outstanding_reg;
  logic [C-1:0][AGE_W-1:0] age_reg;

  always_ff @(posedge clk) begin
    for (int i = 0; i < C; i++) begin
      if (!rst_n) begin
        outstanding_reg[i] <= 1'b0;
        age_reg[i] <= '0;
      end else if (s_jreq_valid[i] && s_jreq_ready[i]) begin
        outstanding_reg[i] <= 1'b1;
        age_reg[i] <= AGE_W'(1);
      end else if (m_jresp_valid[i]) begin
        outstanding_reg[i] <= 1'b0;
        age_reg[i] <= '0;
      end else if (outstanding_reg[i] && age_reg[i] != AGE_W'(LIMIT + 1)) begin
        age_reg[i] <= age_reg[i] + 1'b1;
      end
    end
  end

  // At most one grant and one response, grant only a valid request
  a_grant_onehot :
  assert property (@(posedge clk) !rst_n || (s_jreq_ready & (s_jreq_ready - 1'b1)) == '0);
  a_response_onehot :
  assert property (@(posedge clk) !rst_n || (m_jresp_valid & (m_jresp_valid - 1'b1)) == '0);
  a_grant_valid :
  assert property (@(posedge clk) !rst_n || (s_jreq_ready & ~s_jreq_valid) == '0);

  genvar client;
  generate
    for (client = 0; client < C; client = client + 1) begin : g_client
      // Lower index wins
      a_priority :
      assert property (@(posedge clk) !rst_n || !s_jreq_ready[client] ||
                       (s_jreq_valid & C'((1 << client) - 1)) == '0);

      // Exactly one response per grant, within the latency limit
      a_response_owed :
      assert property (@(posedge clk) !rst_n || !m_jresp_valid[client] || outstanding_reg[client]);
      a_response_in_time :
      assert property (@(posedge clk) !rst_n || !outstanding_reg[client] ||
                       age_reg[client] <= AGE_W'(LIMIT));
    end
  endgenerate

endmodule

`ifndef FORMAL
bind xt_codegen_jump xt_codegen_jump_formal_sva u_formal_sva (.*);
`endif
