// Spectrum writer testbench
`include "xt_defs.vh"

module tb_xt_specwr;
  localparam FRAMES = 24;
  localparam WATCHDOG = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg s_eng_valid = 1'b0;
  reg s_eng_first = 1'b0;
  reg s_eng_last = 1'b0;
  reg [31:0] s_eng_data0 = '0;
  reg [31:0] s_eng_data1 = '0;
  reg [12:0] s_eng_index = '0;
  reg [127:0] s_eng_desc = '0;
  wire [1:0] m_mem_req;
  wire [1:0] m_mem_we;
  wire [33:0] m_mem_addr;
  wire [63:0] m_mem_wdata;
  wire m_done_valid;
  wire [127:0] m_done_desc;

  xt_specwr dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .s_eng_valid(s_eng_valid),
      .s_eng_first(s_eng_first),
      .s_eng_last(s_eng_last),
      .s_eng_data0(s_eng_data0),
      .s_eng_data1(s_eng_data1),
      .s_eng_index(s_eng_index),
      .s_eng_desc(s_eng_desc),
      .m_mem_req(m_mem_req),
      .m_mem_we(m_mem_we),
      .m_mem_addr(m_mem_addr),
      .m_mem_wdata(m_mem_wdata),
      .m_done_valid(m_done_valid),
      .m_done_desc(m_done_desc)
  );

  always #1 clk = ~clk;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;
  integer seed;
  reg do_flush;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Expected writes and done pulses, keyed by cycle
  reg [98:0] expect_write[int];
  reg [127:0] expect_done[int];
  integer writes_seen = 0;
  integer dones_seen = 0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (expect_write.exists(cycle)) begin
        if (m_mem_req !== 2'b11 || m_mem_we !== 2'b11) fail("write missing");
        else if ({m_mem_addr[33:17], m_mem_addr[16:0], m_mem_wdata} !==
                 {1'b1, expect_write[cycle][98:83], 1'b0, expect_write[cycle][98:83],
                  expect_write[cycle][63:0]})
          fail(
              $sformatf(
              "write %h %h expected address %h", m_mem_addr, m_mem_wdata, expect_write[cycle][98:83]
              ));
        writes_seen = writes_seen + 1;
        checks = checks + 1;
      end else if (m_mem_req != 0 || m_mem_we != 0) begin
        fail("unexpected write");
      end
      if (expect_done.exists(cycle)) begin
        if (!m_done_valid || m_done_desc !== expect_done[cycle]) fail("done pulse missing");
        dones_seen = dones_seen + 1;
        checks = checks + 1;
      end else if (m_done_valid) begin
        fail("unexpected done pulse");
      end
    end
  end

  function automatic [12:0] bit_reverse(input [12:0] value, input integer bits);
    integer b;
    bit_reverse = 0;
    for (b = 0; b < bits; b = b + 1) bit_reverse[b] = value[bits-1-b];
  endfunction

  // Stimulus: X, H and Y frames in the engine's bit-reversed order
  integer f, j, log2n, n_points, flush_at, expected_dones, expected_writes;
  reg [  1:0] kind;
  reg [ 15:0] wbase;
  reg [127:0] desc;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    do_flush = $test$plusargs("FLUSH");
    void'($urandom(seed));
    $display("spectrum writer test, seed %0d%s", seed, do_flush ? ", with flush" : "");
    expected_dones  = 0;
    expected_writes = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (f = 0; f < FRAMES; f = f + 1) begin
      log2n = 7 + $urandom_range(0, 3);
      n_points = 1 << log2n;
      kind = f % 3 == 2 ? `XT_KIND_Y : (f % 3 == 1 ? `XT_KIND_H : `XT_KIND_X);
      wbase = 16'h2000 + 16'($urandom_range(0, 11)) * 16'h1000;
      desc = {$urandom(), $urandom(), $urandom(), $urandom()};
      desc[`XT_DESC_KIND] = kind;
      desc[`XT_DESC_WBASE] = wbase;
      flush_at = (do_flush && f % 4 == 3) ? $urandom_range(1, n_points - 2) : -1;
      for (j = 0; j < n_points; j = j + 1) begin
        s_eng_valid = 1'b1;
        s_eng_first = (j == 0);
        s_eng_last = (j == n_points - 1);
        s_eng_index = bit_reverse(13'(j), log2n);
        s_eng_data0 = $urandom();
        s_eng_data1 = $urandom();
        s_eng_desc = (j == 0) ? desc : {$urandom(), $urandom(), $urandom(), $urandom()};
        flush = (j == flush_at);
        if (kind != `XT_KIND_Y && (flush_at < 0 || j < flush_at)) begin
          expect_write[cycle+1] = {wbase + {3'b0, s_eng_index}, 19'd0, s_eng_data1, s_eng_data0};
          expected_writes = expected_writes + 1;
          if (j == n_points - 1) begin
            expect_done[cycle+2] = desc;
            expected_dones = expected_dones + 1;
          end
        end
        @(negedge clk);
      end
      s_eng_valid = 1'b0;
      s_eng_first = 1'b0;
      s_eng_last = 1'b0;
      s_eng_desc = '0;
      flush = 1'b0;
      repeat ((f % 2 == 0) ? 0 : $urandom_range(1, 5)) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    if (writes_seen != expected_writes || dones_seen != expected_dones)
      fail($sformatf(
           "%0d writes and %0d done pulses, expected %0d and %0d",
           writes_seen,
           dones_seen,
           expected_writes,
           expected_dones
           ));
    $display("%0d writes, %0d done pulses, %0d checks", writes_seen, dones_seen, checks);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog");
    $finish;
  end
endmodule
