// Reset from unknown state
module tb_xt_reset_x;
  import xt_tb_pkg::*;

  `include "xt_tb_dut.svh"

  localparam int PORTS = 12;

  // Control outputs, the response fields sampled only with their valid
  localparam string PORT_NAME[PORTS] = '{
      "s_axis_sample_tready",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_bresp",
      "s_axil_arready",
      "s_axil_rvalid",
      "s_axil_rresp",
      "s_axil_rdata",
      "m_axis_meas_tvalid",
      "m_axis_meas_tlast",
      "irq"
  };

  xt_scoreboard sb;
  xt_axil_driver axil;
  int reset_cycles;
  int idle_cycles;
  int checked[PORTS];
  int unknown[PORTS];
  bit watching = 0;
  bit responses_okay = 1;

  // Stop a run that hangs
  initial begin
    longint max_cycles;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 20000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  // Count one sample of a port and report it when unknown
  function automatic void sample_port(int port, logic [31:0] value, int width);
    logic [31:0] mask = (width == 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
    checked[port]++;
    if ($isunknown(value & mask)) begin
      unknown[port]++;
      sb.check(0, $sformatf(
               "%s unknown (%0b) in cycle %0d", PORT_NAME[port], value & mask, vif.cycle));
    end else sb.check(1, PORT_NAME[port]);
  endfunction

  // Sample every control output mid-cycle, away from the clock edge
  always @(negedge clk) begin
    if (watching) begin
      sample_port(0, 32'(vif.sample_tready), 1);
      sample_port(1, 32'(vif.awready), 1);
      sample_port(2, 32'(vif.wready), 1);
      sample_port(3, 32'(vif.bvalid), 1);
      if (vif.bvalid === 1'b1) begin
        sample_port(4, 32'(vif.bresp), 2);
        if (vif.bresp !== RESP_OKAY) responses_okay = 0;
      end
      sample_port(5, 32'(vif.arready), 1);
      sample_port(6, 32'(vif.rvalid), 1);
      if (vif.rvalid === 1'b1) begin
        sample_port(7, 32'(vif.rresp), 2);
        sample_port(8, vif.rdata, 32);
        if (vif.rresp !== RESP_OKAY) responses_okay = 0;
      end
      sample_port(9, 32'(vif.meas_tvalid), 1);
      sample_port(10, 32'(vif.meas_tlast), 1);
      sample_port(11, 32'(vif.irq), 1);
    end
  end

  // Check the outputs that reset holds low
  task automatic check_reset_values();
    @(negedge clk);
    sb.check(
        vif.sample_tready === 1'b0 && vif.awready === 1'b0 && vif.wready === 1'b0 &&
                 vif.arready === 1'b0 && vif.bvalid === 1'b0 && vif.rvalid === 1'b0 &&
                 vif.meas_tvalid === 1'b0 && vif.irq === 1'b0,
        $sformatf(
        "readies, valids and irq low in reset: tready %b awready %b wready %b arready %b bvalid %b rvalid %b meas_tvalid %b irq %b",
        vif.sample_tready,
        vif.awready,
        vif.wready,
        vif.arready,
        vif.bvalid,
        vif.rvalid,
        vif.meas_tvalid,
        vif.irq
        ));
  endtask

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    longint cycle;
    axil.write(addr, data, 4'hF, resp, cycle);
    sb.check(resp == RESP_OKAY, $sformatf("write 0x%03h answered OKAY", addr));
    $display("[%0d] write 0x%03h = 0x%08h, response %0d", vif.cycle, addr, data, resp);
  endtask

  task automatic reg_read_check(bit [11:0] addr, bit [31:0] expected);
    bit [31:0] data;
    bit [1:0] resp;
    longint cycle;
    axil.read(addr, data, resp, cycle);
    sb.check(resp == RESP_OKAY, $sformatf("read 0x%03h answered OKAY", addr));
    sb.check_eq(data, expected, $sformatf("read 0x%03h", addr));
    $display("[%0d] read 0x%03h = 0x%08h, response %0d", vif.cycle, addr, data, resp);
  endtask

  // Drive idle beats outside any slot
  task automatic stream_idle(int beats);
    vif.sample_tvalid <= 1'b1;
    vif.sample_tdata  <= 16'h0000;
    vif.sample_tuser  <= 4'h0;
    repeat (beats) @(posedge clk);
    vif.sample_tvalid <= 1'b0;
    @(posedge clk);
  endtask

  initial begin
    automatic int missing = 0;
    sb   = new("reset_x");
    axil = new(vif, sb);
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 10;
    if (!$value$plusargs("idle_cycles=%d", idle_cycles)) idle_cycles = 200;

    // Drive every input known from the start
    vif.rst_n = 1'b0;
    vif.sample_tvalid = 1'b0;
    vif.sample_tdata = 16'h0000;
    vif.sample_tuser = 4'h0;
    vif.sample_tlast = 1'b0;
    vif.meas_tready = 1'b1;
    vif.time_strobe = 1'b0;
    axil.idle();
    axil.valid_delay_max = 0;
    axil.ready_delay_max = 2;
    $display("reset held for %0d cycles from unknown state, outputs sampled at the falling edge",
             reset_cycles);
    $write("ports checked after reset:");
    foreach (PORT_NAME[port]) $write(" %s", PORT_NAME[port]);
    $display("");

    // Apply reset for exactly reset_cycles rising edges, then release it mid-cycle
    if (reset_cycles > 0) begin
      repeat (reset_cycles) @(posedge clk);
      check_reset_values();
    end
    vif.rst_n = 1'b1;
    watching  = 1;

    // Watch the idle block
    repeat (idle_cycles) @(posedge clk);
    $display("[%0d] %0d idle cycles after reset", vif.cycle, idle_cycles);

    // Write, read back and read a constant
    reg_write(REG_IRQ_ENABLE, 32'h0000_01FF);
    reg_read_check(REG_IRQ_ENABLE, 32'h0000_01FF);
    reg_read_check(REG_ID, 32'h5854_0105);
    reg_read_check(REG_IRQ_STATUS, 32'h0000_0000);

    // Count idle beats and strobe with no tracked link
    stream_idle(32);
    reg_read_check(REG_TIME_LO, 32);
    vif.time_strobe <= 1'b1;
    @(posedge clk);
    vif.time_strobe <= 1'b0;
    repeat (100) @(posedge clk);
    reg_read_check(REG_TRK_TRACKED, 32'h0000_0000);
    @(negedge clk);
    watching = 0;

    // Every port seen and known
    foreach (PORT_NAME[port]) begin
      $display("  %s: %0d samples, %0d unknown", PORT_NAME[port], checked[port], unknown[port]);
      if (checked[port] == 0) missing++;
    end
    sb.check(missing == 0, $sformatf("%0d ports never sampled", missing));
    sb.check(responses_okay, "every response OKAY");
    sb.report();
    $finish;
  end
endmodule
