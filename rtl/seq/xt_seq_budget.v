// Activation cycle budget
module xt_seq_budget (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        restart,
    input  wire [31:0] budget,
    output reg  [31:0] cycles,
    output reg         spent
);

  // Count the cycles since activation
  always @(posedge clk) begin
    if (!rst_n) begin
      cycles <= 32'd0;
      spent  <= 1'b0;
    end else begin
      if (restart) cycles <= 32'd1;
      else if (cycles != 32'hFFFF_FFFF) cycles <= cycles + 1'b1;
      spent <= !restart && (budget != 32'd0) && (cycles >= budget);
    end
  end

endmodule
