// RAM wrapper test
module tb_ram_case #(
    parameter DEPTH = 8192,
    parameter WIDTH = 64
) (
    input wire clk,
    output reg done,
    output integer errors,
    output integer checks
);
  localparam AW = $clog2(DEPTH);

  reg en;
  reg we;
  reg [AW-1:0] addr;
  reg [WIDTH-1:0] wdata;
  wire [WIDTH-1:0] rdata;
  reg [WIDTH-1:0] model[0:DEPTH-1];
  reg [WIDTH-1:0] expected;
  integer n;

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

  function automatic [WIDTH-1:0] random_word();
    reg [127:0] bits;
    bits = {$urandom(), $urandom(), $urandom(), $urandom()};
    return bits[WIDTH-1:0];
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    // Fill every word
    for (n = 0; n < DEPTH; n = n + 1) begin
      @(negedge clk);
      en = 1'b1;
      we = 1'b1;
      addr = n[AW-1:0];
      wdata = random_word();
      model[n] = wdata;
    end
    // Mix reads and writes at random addresses
    for (n = 0; n < 20000; n = n + 1) begin
      @(negedge clk);
      en = 1'b1;
      we = ($urandom() % 3) == 0;
      addr = AW'($urandom() % DEPTH);
      wdata = random_word();
      expected = model[addr];
      if (we) model[addr] = wdata;
      @(negedge clk);
      en = 1'b0;
      if (!we) begin
        checks = checks + 1;
        if (rdata !== expected) begin
          errors = errors + 1;
          if (errors < 10)
            $display(
                "%0dx%0d: mismatch at %0d, expected %h got %h", DEPTH, WIDTH, addr, expected, rdata
            );
        end
      end
    end
    $display("%0dx%0d: %0d reads checked, %0d mismatches", DEPTH, WIDTH, checks, errors);
    done = 1'b1;
  end
endmodule

module tb_ram_sp;
  reg clk = 1'b0;
  wire [2:0] done;
  integer errors[0:2];
  integer checks[0:2];
  integer seed;

  always #1 clk = ~clk;

  tb_ram_case #(
      .DEPTH(8192),
      .WIDTH(64)
  ) u_large (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0]),
      .checks(checks[0])
  );

  tb_ram_case #(
      .DEPTH(1000),
      .WIDTH(40)
  ) u_stacked (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1]),
      .checks(checks[1])
  );

  tb_ram_case #(
      .DEPTH(64),
      .WIDTH(48)
  ) u_flops (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2]),
      .checks(checks[2])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("RAM wrapper test, seed %0d", seed);
    fork
      wait (&done);
      begin
        repeat (500000) @(posedge clk);
        $display("TEST FAILED: cycle watchdog");
        $finish;
      end
    join_any
    if (errors[0] + errors[1] + errors[2] == 0 && checks[0] > 0 && checks[1] > 0 && checks[2] > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors[0] + errors[1] + errors[2]);
    $finish;
  end
endmodule
