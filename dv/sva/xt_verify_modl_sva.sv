// Modulo reducer checker
`include "xt_defs.vh"

module xt_verify_modl_sva (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire busy,
    input wire done
);

  localparam int STEPS = 28;

  // Track the reduction in flight
  logic pending_reg;
  int   age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      age_reg <= 0;
    end else if (start) begin
      pending_reg <= 1'b1;
      age_reg <= 0;
    end else if (done) begin
      pending_reg <= 1'b0;
    end else if (pending_reg) begin
      age_reg <= age_reg + 1;
    end
  end

  // Start raises busy
  property p_busy_rises;
    @(posedge clk) disable iff (!rst_n) start |=> busy;
  endproperty
  assert property (p_busy_rises);

  // Done answers exactly one start
  property p_done_once;
    @(posedge clk) disable iff (!rst_n) done |-> pending_reg;
  endproperty
  assert property (p_done_once);

  // Busy falls with done
  property p_busy_falls;
    @(posedge clk) disable iff (!rst_n) done |-> !busy;
  endproperty
  assert property (p_busy_falls);

  // Busy only while a reduction is in flight
  property p_busy_pending;
    @(posedge clk) disable iff (!rst_n) busy |-> pending_reg;
  endproperty
  assert property (p_busy_pending);

  // Done after exactly one step per bit
  property p_done_due;
    @(posedge clk) disable iff (!rst_n) pending_reg && !start && age_reg == STEPS |-> done;
  endproperty
  assert property (p_done_due);

  property p_done_timing;
    @(posedge clk) disable iff (!rst_n) done |-> age_reg == STEPS;
  endproperty
  assert property (p_done_timing);

endmodule
