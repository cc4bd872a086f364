// Shared memory testbench
`include "xt_defs.vh"

module tb_xt_mem;
  localparam CH = `XT_MEM_CHANNELS;
  localparam BANKS = `XT_BANKS;
  localparam AW = `XT_MEM_AW;
  localparam DW = `XT_WORD_W;
  localparam PW = `XT_PORT_W;
  localparam DEPTH = `XT_BANK_DEPTH;

  localparam MODE_PARTITION = 0;
  localparam MODE_RANDOM = 1;
  localparam MODE_CONFLICT = 2;
  localparam MODE_RESET = 3;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [CH-1:0] ch_req = '0;
  reg [CH-1:0] ch_we = '0;
  reg [CH*AW-1:0] ch_addr = '0;
  reg [CH*DW-1:0] ch_wdata = '0;
  wire [CH*DW-1:0] ch_rdata;
  reg [BANKS*PW-1:0] bank_owner = '0;
  wire [5:0] err_pulse;

  always #1 clk = ~clk;

  xt_mem dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ch_req    (ch_req),
      .ch_we     (ch_we),
      .ch_addr   (ch_addr),
      .ch_wdata  (ch_wdata),
      .ch_rdata  (ch_rdata),
      .bank_owner(bank_owner),
      .err_pulse (err_pulse)
  );

  // Reference memory
  reg [DW-1:0] model_data[0:BANKS-1][0:DEPTH-1];
  bit model_known[0:BANKS-1][0:DEPTH-1];

  // Requests in flight, by request cycle modulo 4
  bit op_valid[0:3][0:BANKS-1];
  bit op_we[0:3][0:BANKS-1];
  int op_row[0:3][0:BANKS-1];
  reg [DW-1:0] op_data[0:3][0:BANKS-1];
  int op_chan[0:3][0:BANKS-1];
  reg [5:0] op_err[0:3];

  // Expected outputs, by cycle modulo 4
  reg [DW-1:0] exp_rdata[0:3][0:CH-1];
  bit exp_known[0:3][0:CH-1];
  reg [5:0] exp_err[0:3];

  int mode;
  int cycles;
  int rows;
  int seed;
  longint cycle = 0;
  longint checks = 0;
  longint reads_checked = 0;
  longint writes_done = 0;
  longint blocked = 0;
  longint served = 0;
  int errors = 0;
  bit watchdog_armed = 1'b1;

  function automatic [PW-1:0] port_of(input int channel);
    if (channel == 0) return `XT_PORT_INGRESS;
    if (channel <= 2) return `XT_PORT_WIPE;
    if (channel <= 4) return `XT_PORT_ENGINE;
    if (channel <= 14) return `XT_PORT_PRODUCT;
    return `XT_PORT_TRACKER;
  endfunction

  function automatic int bank_of(input [AW-1:0] address);
    if (address[15:12] >= 14) return -1;
    return 14 * address[16] + address[15:12];
  endfunction

  function automatic [AW-1:0] address_of(input int bank, input int row);
    reg [AW-1:0] address;
    address[16] = (bank >= 14);
    address[15:12] = bank % 14;
    address[11:0] = row;
    return address;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  // Advance the model by one cycle with the inputs now on the ports
  task automatic model_cycle();
    int slot;
    int prev;
    int older;
    int next;
    int b;
    int c;
    int winner;
    int bank;
    bit [CH-1:0] hit;
    slot  = cycle % 4;
    prev  = (cycle + 3) % 4;
    older = (cycle + 2) % 4;
    next  = (cycle + 1) % 4;

    // Clear what the reset drops
    if (!rst_n) begin
      for (b = 0; b < BANKS; b++) op_valid[prev][b] = 0;
      op_err[prev] = '0;
    end

    // Access the banks for requests two cycles old
    for (c = 0; c < CH; c++) begin
      exp_rdata[next][c] = '0;
      exp_known[next][c] = 1;
    end
    for (b = 0; b < BANKS; b++) begin
      if (op_valid[older][b]) begin
        if (op_we[older][b]) begin
          model_data[b][op_row[older][b]]  = op_data[older][b];
          model_known[b][op_row[older][b]] = 1;
          writes_done++;
        end else if (rst_n) begin
          exp_rdata[next][op_chan[older][b]] = model_data[b][op_row[older][b]];
          exp_known[next][op_chan[older][b]] = model_known[b][op_row[older][b]];
        end
      end
      op_valid[older][b] = 0;
    end

    // Report errors of requests one cycle old
    exp_err[next] = rst_n ? op_err[prev] : 6'd0;
    op_err[prev]  = '0;

    // Arbitrate this cycle's requests
    for (b = 0; b < BANKS; b++) op_valid[slot][b] = 0;
    op_err[slot] = '0;
    if (rst_n) begin
      for (b = 0; b < BANKS; b++) begin
        winner = -1;
        for (c = 0; c < CH; c++) begin
          if (ch_req[c] && bank_of(
                  ch_addr[c*AW+:AW]
              ) == b && port_of(
                  c
              ) == bank_owner[b*PW+:PW] && winner < 0)
            winner = c;
        end
        if (winner >= 0) begin
          op_valid[slot][b] = 1;
          op_we[slot][b] = ch_we[winner];
          op_row[slot][b] = ch_addr[winner*AW+:12];
          op_data[slot][b] = ch_wdata[winner*DW+:DW];
          op_chan[slot][b] = winner;
        end
      end
      for (c = 0; c < CH; c++) begin
        if (ch_req[c]) begin
          bank = bank_of(ch_addr[c*AW+:AW]);
          if (bank < 0 || !op_valid[slot][bank] || op_chan[slot][bank] != c) begin
            op_err[slot][port_of(c)] = 1'b1;
            blocked++;
            if (mode == MODE_PARTITION && blocked < 4)
              $display("blocked channel %0d address %h cycle %0d", c, ch_addr[c*AW+:AW], cycle);
          end else begin
            served++;
          end
        end
      end
    end
  endtask

  // Compare the outputs of this cycle
  task automatic check_cycle();
    int slot;
    int c;
    slot = cycle % 4;
    for (c = 0; c < CH; c++) begin
      if (exp_known[slot][c]) begin
        checks++;
        if (exp_rdata[slot][c] != 0) reads_checked++;
        if (ch_rdata[c*DW+:DW] !== exp_rdata[slot][c])
          fail($sformatf(
               "channel %0d read %h, expected %h", c, ch_rdata[c*DW+:DW], exp_rdata[slot][c]));
      end
    end
    checks++;
    if (err_pulse !== exp_err[slot])
      fail($sformatf("err_pulse %b, expected %b", err_pulse, exp_err[slot]));
  endtask

  // Pick a random bank owned by a port, or any bank
  function automatic int owned_bank(input [PW-1:0] port);
    int list[$];
    for (int b = 0; b < BANKS; b++) if (bank_owner[b*PW+:PW] == port) list.push_back(b);
    if (list.size() == 0) return $urandom_range(BANKS - 1);
    return list[$urandom_range(list.size()-1)];
  endfunction

  // Drive one cycle of traffic
  task automatic drive_traffic(input int kind, input int load);
    int c;
    int b;
    int row;
    reg [AW-1:0] address;
    for (c = 0; c < CH; c++) begin
      ch_req[c] = ($urandom_range(99) < load);
      ch_we[c] = $urandom_range(1);
      ch_wdata[c*DW+:DW] = $urandom();
      row = $urandom_range(rows - 1);
      case (kind)
        MODE_PARTITION: b = c;
        MODE_CONFLICT: b = $urandom_range(1) ? 5 : owned_bank(port_of(c));
        default: b = ($urandom_range(3) != 0) ? owned_bank(port_of(c)) : $urandom_range(BANKS - 1);
      endcase
      address = address_of(b, row);
      // Reach past the last bank now and then
      if (kind != MODE_PARTITION && $urandom_range(63) == 0)
        address[15:12] = 14 + $urandom_range(1);
      ch_addr[c*AW+:AW] = address;
    end
  endtask

  task automatic step();
    @(negedge clk);
    check_cycle();
  endtask

  task automatic commit_cycle();
    model_cycle();
    cycle++;
  endtask

  task automatic set_owners(input int kind);
    for (int b = 0; b < BANKS; b++) begin
      if (kind == MODE_PARTITION) bank_owner[b*PW+:PW] = (b < CH) ? port_of(b) : 3'd4;
      else bank_owner[b*PW+:PW] = $urandom_range(5);
    end
  endtask

  // Read back every known word through the product port
  task automatic sweep();
    int b;
    int row;
    int c;
    step();
    rst_n  = 1'b1;
    ch_req = '0;
    for (b = 0; b < BANKS; b++) bank_owner[b*PW+:PW] = `XT_PORT_PRODUCT;
    commit_cycle();
    for (row = 0; row < rows; row++) begin
      for (b = 0; b < BANKS; b += 10) begin
        step();
        ch_req = '0;
        ch_we  = '0;
        for (c = 5; c <= 14; c++) begin
          if (b + c - 5 < BANKS) begin
            ch_req[c] = 1'b1;
            ch_addr[c*AW+:AW] = address_of(b + c - 5, row);
          end
        end
        commit_cycle();
      end
    end
    for (int n = 0; n < 4; n++) begin
      step();
      ch_req = '0;
      commit_cycle();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = MODE_RANDOM;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("rows=%d", rows)) rows = 256;
    void'($urandom(seed));
    $display("shared memory test, mode %0d, seed %0d, %0d cycles, %0d rows", mode, seed, cycles,
             rows);
    for (int s = 0; s < 4; s++) begin
      exp_err[s] = '0;
      op_err[s]  = '0;
      for (int c = 0; c < CH; c++) begin
        exp_rdata[s][c] = '0;
        exp_known[s][c] = 0;
      end
      for (int b = 0; b < BANKS; b++) op_valid[s][b] = 0;
    end
    for (int b = 0; b < BANKS; b++) for (int r = 0; r < DEPTH; r++) model_known[b][r] = 0;

    // Hold reset for a few cycles
    rst_n = 1'b0;
    set_owners(mode);
    repeat (4) begin
      step();
      drive_traffic(mode, 50);
      commit_cycle();
    end

    // Run traffic
    for (int n = 0; n < cycles; n++) begin
      step();
      rst_n = 1'b1;
      if (mode == MODE_RESET && n % 500 >= 497) rst_n = 1'b0;
      if (mode == MODE_RESET && n % 1500 == 700) rst_n = 1'b0;
      if ((mode == MODE_RANDOM || mode == MODE_RESET) && $urandom_range(7) == 0)
        bank_owner[$urandom_range(BANKS-1)*PW+:PW] = $urandom_range(5);
      if (mode == MODE_CONFLICT && n % 64 == 0) begin
        set_owners(mode);
        bank_owner[5*PW+:PW] = (n / 64) % 6;
      end
      if (mode == MODE_CONFLICT && n % 64 < 8) begin
        ch_req = '1;
        for (int c = 0; c < CH; c++) begin
          ch_we[c] = $urandom_range(1);
          ch_wdata[c*DW+:DW] = $urandom();
          ch_addr[c*AW+:AW] = address_of(5, n % 4);
        end
      end else begin
        drive_traffic(mode, (mode == MODE_PARTITION) ? 100 : 70);
      end
      commit_cycle();
    end

    // Drain and read back
    sweep();

    $display("%0d served, %0d blocked, %0d writes, %0d non-zero reads checked, %0d checks", served,
             blocked, writes_done, reads_checked, checks);
    if (mode == MODE_PARTITION && blocked != 0) fail("blocked access in a conflict-free run");
    if (mode != MODE_PARTITION && blocked == 0) fail("no blocked access exercised");
    if (reads_checked < 100) fail("too few reads with data checked");
    watchdog_armed = 1'b0;
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 2000000);
    if (watchdog_armed) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
