// RAM wrapper test
module tb_ram_sp;
  localparam DEPTH = 8192;
  localparam WIDTH = 64;

  reg clk = 1'b0;
  reg en = 1'b0;
  reg we = 1'b0;
  reg [12:0] addr = '0;
  reg [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;
  reg [WIDTH-1:0] model[0:DEPTH-1];
  reg [WIDTH-1:0] expected;
  integer errors = 0;
  integer seed;
  integer n;

  always #1 clk = ~clk;

  xt_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .en(en),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("ram wrapper test, seed %0d", seed);
    // Fill every word
    for (n = 0; n < DEPTH; n = n + 1) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = n[12:0];
      wdata = {$urandom(), $urandom()};
      model[n] = wdata;
    end
    // Read back in random order
    for (n = 0; n < 20000; n = n + 1) begin
      @(negedge clk);
      en = 1'b1;
      we = ($urandom() % 3) == 0;
      addr = $urandom() % DEPTH;
      wdata = {$urandom(), $urandom()};
      expected = model[addr];
      if (we) model[addr] = wdata;
      @(negedge clk);
      en = 1'b0;
      if (!we && rdata !== expected) begin
        errors = errors + 1;
        if (errors < 10) $display("mismatch at %0d: expected %h got %h", addr, expected, rdata);
      end
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end
endmodule
