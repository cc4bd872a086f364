// Context store checker
`include "xt_defs.vh"

module xt_trk_ctx_sva (
    input wire                          clk,
    input wire                          rst_n,
    input wire                          ho_valid,
    input wire [                   2:0] ho_link,
    input wire [         `XT_CTX_W-1:0] ho_ctx,
    input wire                          stop_valid,
    input wire [                   2:0] stop_link,
    input wire                          wr_valid,
    input wire [                   2:0] wr_link,
    input wire [         `XT_CTX_W-1:0] wr_data,
    input wire [                   2:0] rd_link_a,
    input wire [         `XT_CTX_W-1:0] rd_data_a,
    input wire [                   2:0] rd_link_b,
    input wire [         `XT_CTX_W-1:0] rd_data_b,
    input wire [    8*`XT_TSTATE_W-1:0] link_state,
    input wire [8*`XT_TRK_STATUS_W-1:0] link_status,
    input wire [         `XT_CTX_W-1:0] ctx_reg    [0:7]
);

  localparam [`XT_TSTATE_W-1:0] STATE_OFF = `XT_TSTATE_OFF;
  localparam [`XT_TSTATE_W-1:0] STATE_HANDOFF = `XT_TSTATE_HANDOFF;

  function automatic [`XT_CTX_W-1:0] with_state(input [`XT_CTX_W-1:0] value,
                                                input [`XT_TSTATE_W-1:0] state);
    with_state = value;
    with_state[`XT_CTX_STATE] = state;
  endfunction

  // Read one cycle after the address
  reg [2:0] rd_link_a_reg;
  reg [2:0] rd_link_b_reg;
  reg read_live_reg;

  always @(posedge clk) begin
    rd_link_a_reg <= rd_link_a;
    rd_link_b_reg <= rd_link_b;
    read_live_reg <= rst_n;
  end

  a_read_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_live_reg |-> rd_data_a === ctx_reg[rd_link_a_reg]);

  a_read_b :
  assert property (@(posedge clk) disable iff (!rst_n) read_live_reg |-> rd_data_b === ctx_reg[rd_link_b_reg]);

  // Write only legal states
  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_data[`XT_CTX_STATE] <= `XT_TSTATE_LOST);

  genvar link;
  generate
    for (link = 0; link < 8; link = link + 1) begin : g_link
      wire [`XT_CTX_W-1:0] ctx = ctx_reg[link];
      wire [`XT_TSTATE_W-1:0] state = ctx[`XT_CTX_STATE];
      wire stop_here = stop_valid && stop_link == link;
      wire ho_here = ho_valid && ho_link == link && !stop_here;
      wire wr_here = wr_valid && wr_link == link && !stop_here && !ho_here;
      wire closed = state == `XT_TSTATE_OFF || state == `XT_TSTATE_LOST;

      // Remember the last cycle's access and context
      reg stop_reg;
      reg ho_reg;
      reg discard_reg;
      reg land_reg;
      reg untouched_reg;
      reg [`XT_CTX_W-1:0] ctx_past_reg;
      reg [`XT_CTX_W-1:0] ho_expect_reg;
      reg [`XT_CTX_W-1:0] wr_data_reg;

      always @(posedge clk) begin
        stop_reg <= stop_here;
        ho_reg <= ho_here;
        discard_reg <= wr_here && closed;
        land_reg <= wr_here && !closed;
        untouched_reg <= !stop_here && !ho_here && !wr_here;
        ctx_past_reg <= ctx;
        ho_expect_reg <= with_state(ho_ctx, STATE_HANDOFF);
        wr_data_reg <= wr_data;
      end

      // Keep the state codes legal
      a_state_code :
      assert property (@(posedge clk) disable iff (!rst_n) state <= `XT_TSTATE_LOST);

      // Stop clears the state and keeps the rest
      a_stop_clears :
      assert property (@(posedge clk) disable iff (!rst_n) stop_reg |-> state == `XT_TSTATE_OFF);

      a_stop_keeps :
      assert property (@(posedge clk) disable iff (!rst_n) stop_reg |-> with_state(
          ctx, STATE_OFF
      ) === with_state(
          ctx_past_reg, STATE_OFF
      ));

      // Handoff writes the pass context in state 1
      a_handoff_writes :
      assert property (@(posedge clk) disable iff (!rst_n) ho_reg |-> ctx === ho_expect_reg);

      // Loop writes land unless the link is off or lost
      a_write_discarded :
      assert property (@(posedge clk) disable iff (!rst_n) discard_reg |-> ctx === ctx_past_reg);

      a_write_lands :
      assert property (@(posedge clk) disable iff (!rst_n) land_reg |-> ctx === wr_data_reg);

      a_untouched :
      assert property (@(posedge clk) disable iff (!rst_n) untouched_reg |-> ctx === ctx_past_reg);

      // Export state and status
      a_state_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_state[link*`XT_TSTATE_W+:`XT_TSTATE_W] === state);

      a_status_out :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_status[link*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W] ===
          {ctx[`XT_CTX_CN0], ctx[`XT_CTX_COARSE], ctx[`XT_CTX_KLOCK], ctx[`XT_CTX_CLOCK]});

      // Leave reset with every link off
      a_reset_off :
      assert property (@(posedge clk) !rst_n |=> state == `XT_TSTATE_OFF);
    end
  endgenerate

endmodule
