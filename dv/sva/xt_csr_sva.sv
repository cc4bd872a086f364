// Register block checker
module xt_csr_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [11:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [11:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        m_axis_meas_tvalid,
    input logic        m_axis_meas_tready,
    input logic [63:0] m_axis_meas_tdata,
    input logic        m_axis_meas_tlast,
    input logic        irq,
    input logic        job_submit,
    input logic        job_answer,
    input logic        job_abort,
    input logic        wait_reg
);

  logic [1:0] beat_reg;
  logic [2:0] answer_age_reg;

  // Count record beats
  always_ff @(posedge clk) begin
    if (!rst_n) beat_reg <= 2'd0;
    else if (m_axis_meas_tvalid && m_axis_meas_tready) beat_reg <= beat_reg + 2'd1;
  end

  // Count cycles since the submission
  always_ff @(posedge clk) begin
    if (!rst_n || !wait_reg) answer_age_reg <= 3'd0;
    else if (answer_age_reg != 3'd7) answer_age_reg <= answer_age_reg + 3'd1;
  end

  // Quiet outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready &&
                   !s_axil_bvalid && !s_axil_rvalid && !m_axis_meas_tvalid && !irq && !job_submit &&
                   !job_abort);

  // Manager side holds requests
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // Subordinate side holds responses
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_resp_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!s_axil_bvalid || s_axil_bresp inside {2'b00, 2'b10}) &&
                   (!s_axil_rvalid || s_axil_rresp inside {2'b00, 2'b10}));

  // Record stream
  a_meas_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_meas_tvalid && !m_axis_meas_tready |=> m_axis_meas_tvalid &&
                   $stable(
      m_axis_meas_tdata
  ) && $stable(
      m_axis_meas_tlast
  ));
  a_meas_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_meas_tvalid && m_axis_meas_tready && !m_axis_meas_tlast |=>
                   m_axis_meas_tvalid);
  a_meas_four_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_meas_tvalid |-> (m_axis_meas_tlast == (beat_reg == 2'd3)));

  // Submission holds the register port
  a_submit_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
                   wait_reg |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);
  a_submit_once :
  assert property (@(posedge clk) disable iff (!rst_n) job_submit |-> wait_reg);
  a_answer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_reg |-> answer_age_reg <= 3'd4);

  c_record_sent :
  cover property (@(posedge clk) disable iff (!rst_n)
                  m_axis_meas_tvalid && m_axis_meas_tready && m_axis_meas_tlast);
  c_write_read_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
                  s_axil_awvalid && s_axil_awready && s_axil_arvalid && s_axil_arready);

endmodule
