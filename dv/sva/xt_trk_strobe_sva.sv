// Strobe measurement checker
`include "xt_defs.vh"

module xt_trk_strobe_sva #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input wire                      clk,
    input wire                      rst_n,
    input wire                      time_strobe,
    input wire [              47:0] sample_count,
    input wire [LINKS*`XT_TSTATE_W-1:0] link_state,
    input wire                      ctx_req,
    input wire                      ctx_gnt,
    input wire [          LINK_W-1:0] ctx_rd_link,
    input wire [     `XT_CTX_W-1:0] ctx_rd_data,
    input wire                      prop_req_valid,
    input wire                      prop_req_ready,
    input wire [    `XT_CODE_W-1:0] prop_req_chip,
    input wire [              31:0] prop_req_frac,
    input wire [`XT_TRK_RATE_W-1:0] prop_req_rate,
    input wire [              31:0] prop_req_cphase,
    input wire [              31:0] prop_req_fcw,
    input wire [              47:0] prop_req_time,
    input wire [    `XT_CODE_W-1:0] prop_req_length,
    input wire [              47:0] prop_req_target,
    input wire [               3:0] prop_req_tag,
    input wire                      m_rec_valid,
    input wire                      m_rec_ready,
    input wire [             255:0] m_rec_data,
    input wire                      overlap_pulse,
    input wire                      busy,
    input wire                      form
);


  // Follow each measured strobe
  wire measured = time_strobe && !busy;
  wire overlapped = time_strobe && busy;
  wire sent = m_rec_valid && m_rec_ready;
  wire [2:0] rec_link = m_rec_data[55:53];
  wire [2:0] rec_state = m_rec_data[52:50];
  reg [47:0] strobe_time_reg;
  reg [LINKS-1:0] held_reg;
  reg [LINKS-1:0] sent_reg;
  reg any_sent_reg;
  reg [2:0] last_link_reg;
  reg pending_overlap_reg;
  reg [LINKS-1:0] served_now;

  integer link;
  always @(*) begin
    for (link = 0; link < LINKS; link = link + 1)
    served_now[link] = link_state[link*3+:3] == `XT_TSTATE_PULL ||
          link_state[link*3+:3] == `XT_TSTATE_TRACK;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg <= {LINKS{1'b0}};
      sent_reg <= {LINKS{1'b0}};
      any_sent_reg <= 1'b0;
      pending_overlap_reg <= 1'b0;
    end else begin
      if (measured) begin
        strobe_time_reg <= sample_count;
        held_reg <= served_now;
        sent_reg <= {LINKS{1'b0}};
        any_sent_reg <= 1'b0;
      end else begin
        held_reg <= held_reg & served_now;
        if (sent) begin
          sent_reg[rec_link] <= 1'b1;
          any_sent_reg <= 1'b1;
          last_link_reg <= rec_link;
        end
      end
      if (form) pending_overlap_reg <= overlapped;
      else if (overlapped) pending_overlap_reg <= 1'b1;
    end
  end

  // Keep the context of the last granted read
  reg read_due_reg;
  reg [`XT_CTX_W-1:0] read_ctx_reg;

  always @(posedge clk) begin
    if (!rst_n) read_due_reg <= 1'b0;
    else read_due_reg <= ctx_req && ctx_gnt;
    if (read_due_reg) read_ctx_reg <= ctx_rd_data;
  end

  // Measure with the steady rates and report them
  a_prop_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_req_valid |-> prop_req_rate == read_ctx_reg[`XT_CTX_RATE0] &&
      prop_req_fcw == read_ctx_reg[`XT_CTX_PLL_INT] &&
      prop_req_chip == read_ctx_reg[`XT_CTX_CHIP] &&
      prop_req_frac == read_ctx_reg[`XT_CTX_FRAC] &&
      prop_req_cphase == read_ctx_reg[`XT_CTX_CPHASE] &&
      prop_req_time == read_ctx_reg[`XT_CTX_TIME]);

  a_record_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent |-> m_rec_data[159:128] == read_ctx_reg[`XT_CTX_PLL_INT] &&
      m_rec_data[255:222] == read_ctx_reg[`XT_CTX_RATE0] &&
      m_rec_data[207:192] == read_ctx_reg[`XT_CTX_CN0]);

  // Hold requests and records until taken
  a_ctx_hold :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_req && !ctx_gnt |=> ctx_req && $stable(
      ctx_rd_link
  ));

  a_prop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_req_valid && !prop_req_ready |=> prop_req_valid && $stable(
      {
        prop_req_chip,
        prop_req_frac,
        prop_req_rate,
        prop_req_cphase,
        prop_req_fcw,
        prop_req_time,
        prop_req_length,
        prop_req_target,
        prop_req_tag
      }
  ));

  a_rec_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_rec_valid && !m_rec_ready |=> m_rec_valid && $stable(
      m_rec_data
  ));

  // Ask only while a strobe runs
  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !ctx_req && !prop_req_valid && !m_rec_valid);

  // Send records of served links in link order, one per link
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent && any_sent_reg |-> rec_link > last_link_reg);

  a_record_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent |-> m_rec_data[63:56] == `XT_REC_TRK && m_rec_data[47:0] == strobe_time_reg &&
      (rec_state == `XT_TSTATE_PULL || rec_state == `XT_TSTATE_TRACK) &&
      m_rec_data[127:121] == 7'd0 && m_rec_data[221:210] == 12'd0);

  a_record_target :
  assert property (@(posedge clk) disable iff (!rst_n)
      prop_req_valid |-> prop_req_target == strobe_time_reg);

  a_every_served_link :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      busy
  ) |-> (held_reg & ~sent_reg) == {LINKS{1'b0}});

  // Flag overlaps on the pulse and on the next record formed
  a_overlap_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overlap_pulse == $past(overlapped));

  a_overlap_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      form |=> m_rec_valid && m_rec_data[49] == $past(
      pending_overlap_reg
  ));

endmodule
