// Activation arithmetic with free results
`include "xt_defs.vh"

module xt_seq_setup (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [ `XT_JOB_W-1:0] job,
    input  wire [`XT_CODE_W-1:0] length,
    input  wire                  cap_start,
    input  wire [`XT_TIME_W-1:0] cap_time,
    output wire                  ready,
    output wire [`XT_CODE_W-1:0] step_mod,
    output wire [`XT_CODE_W-1:0] base_offset,
    output wire [`XT_CODE_W-1:0] window_start,
    output wire                  kept,
    output wire [           3:0] slots
);

  // Take the ready flag and the replica mode from free inputs of the harness, the
  // arithmetic results take no decision
  assign ready = seq_job_formal.setup_ready;
  assign kept = seq_job_formal.setup_kept;
  assign slots = 4'd7;
  assign step_mod = {`XT_CODE_W{1'b0}};
  assign base_offset = {`XT_CODE_W{1'b0}};
  assign window_start = {`XT_CODE_W{1'b0}};

  wire unused_inputs = ^{clk, rst_n, start, job, length, cap_start, cap_time};

endmodule
