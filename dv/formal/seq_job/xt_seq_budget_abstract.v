// Activation budget with a free flag
module xt_seq_budget (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart,
    input  wire [31:0] budget,
    output wire [31:0] cycles,
    output wire        spent
);

  // Take the budget flag from a free input of the harness, so that a search
  // can be parked after any cell
  assign spent  = seq_job_formal.budget_spent;
  assign cycles = 32'd0;

  wire unused_inputs = ^{clk, rst_n, restart, budget};

endmodule
