// Bank model with free read data
module xt_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // Leave the low read data bits undriven so that the solver chooses them each cycle
  localparam FREE_BITS = 4;
  wire [FREE_BITS-1:0] free_data;
  assign rdata = {{(WIDTH - FREE_BITS) {1'b0}}, free_data};

endmodule
