// Lock detector update
module xt_trk_lock (
    input  wire       lock,
    input  wire [7:0] count,
    input  wire       in_lock,
    input  wire [7:0] limit,
    output wire       lock_next,
    output wire [7:0] count_next,
    output wire       fell
);

  localparam COUNT_W = 8;

  // Count disagreeing dumps and flip once the limit is reached
  wire agree = (in_lock == lock);
  wire [COUNT_W:0] raised = {1'b0, count} + 1'b1;
  wire [COUNT_W-1:0] effective_limit = (limit == {COUNT_W{1'b0}}) ? 8'd1 : limit;
  wire flip = !agree && (raised >= {1'b0, effective_limit});

  assign lock_next = flip ? !lock : lock;
  assign count_next = (agree || flip) ? {COUNT_W{1'b0}} : raised[COUNT_W-1:0];
  assign fell = flip && lock;

endmodule
