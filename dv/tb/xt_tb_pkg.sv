// Top-level testbench classes
package xt_tb_pkg;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;

  // Register offsets
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_STATUS = 12'h004;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h008;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h00C;
  localparam bit [11:0] REG_REQUANT = 12'h010;
  localparam bit [11:0] REG_SAT_COUNT = 12'h014;
  localparam bit [11:0] REG_TIME_LO = 12'h018;
  localparam bit [11:0] REG_TIME_HI = 12'h01C;
  localparam bit [11:0] REG_BANK_ERROR = 12'h020;
  localparam bit [11:0] REG_RECORD_DROPS = 12'h024;
  localparam bit [11:0] REG_CAPTURE_DROPS = 12'h028;
  localparam bit [11:0] REG_CODE_BASE = 12'h100;
  localparam bit [11:0] REG_JOB_CTRL = 12'h200;
  localparam bit [11:0] REG_JOB_STEP = 12'h204;
  localparam bit [11:0] REG_JOB_WIN_START = 12'h208;
  localparam bit [11:0] REG_JOB_WIN_SPAN = 12'h20C;
  localparam bit [11:0] REG_JOB_REF_TIME_LO = 12'h210;
  localparam bit [11:0] REG_JOB_REF_TIME_HI = 12'h214;
  localparam bit [11:0] REG_JOB_CENTER_FCW = 12'h218;
  localparam bit [11:0] REG_JOB_STEP_FCW = 12'h21C;
  localparam bit [11:0] REG_JOB_BINS = 12'h220;
  localparam bit [11:0] REG_JOB_EXCL = 12'h224;
  localparam bit [11:0] REG_JOB_PEAK_THR = 12'h228;
  localparam bit [11:0] REG_JOB_CONF_THR = 12'h22C;
  localparam bit [11:0] REG_JOB_BUDGET = 12'h230;
  localparam bit [11:0] REG_JOB_CMD = 12'h234;
  localparam bit [11:0] REG_JOB_RESULT = 12'h238;
  localparam bit [11:0] REG_JOB_EXCISE = 12'h23C;
  localparam bit [11:0] REG_RES_EXCISE_BASE = 12'h500;
  localparam bit [11:0] REG_RES_BASE = 12'h400;
  localparam bit [11:0] REG_TRK_DROPS = 12'h02C;
  localparam bit [11:0] REG_TRK_OVERLAPS = 12'h030;
  localparam bit [11:0] REG_TRK_CMD = 12'h034;
  localparam bit [11:0] REG_TRK_TRACKED = 12'h038;
  localparam bit [11:0] REG_TRK_BASE = 12'h600;

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_RC,
    ACC_WO
  } access_e;

  typedef struct packed {
    bit [15:0] tdata;
    bit [3:0]  tuser;
    bit        tlast;
  } beat_t;

  // Count checks and failures
  class xt_scoreboard;
    int checks;
    int errors;
    string test_name;

    function new(string name);
      test_name = name;
    endfunction

    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors <= 30) $display("[%0t] ERROR %s", $time, what);
      end
    endfunction

    function void check_eq(longint got, longint expected, string what);
      check(got == expected, $sformatf("%s: expected 0x%0h got 0x%0h", what, expected, got));
    endfunction

    function void report();
      $display("%s: %0d checks, %0d errors", test_name, checks, errors);
      if (errors != 0) $display("TEST FAILED: %0d of %0d checks failed", errors, checks);
      else if (checks == 0) $display("TEST FAILED: no check was made");
      else $display("TEST PASSED");
    endfunction
  endclass

  // Register map with reset values, masks and access types
  class xt_reg_model;
    bit mapped[1024];
    access_e access[1024];
    bit [31:0] mask[1024];
    bit [31:0] reset_value[1024];
    bit [31:0] value[1024];
    bit live[1024];
    string name[1024];

    function void add(bit [11:0] addr, string reg_name, access_e acc, bit [31:0] field_mask,
                      bit [31:0] rst, bit is_live = 0);
      int w = addr >> 2;
      mapped[w] = 1;
      name[w] = reg_name;
      access[w] = acc;
      mask[w] = field_mask;
      reset_value[w] = rst;
      live[w] = is_live;
    endfunction

    function new();
      add(REG_ID, "ID", ACC_RO, 32'hFFFF_FFFF, 32'h5854_0105);
      add(REG_STATUS, "STATUS", ACC_RO, 32'h0000_01FF, 0, 1);
      add(REG_IRQ_STATUS, "IRQ_STATUS", ACC_W1C, 32'h0000_01FF, 0, 1);
      add(REG_IRQ_ENABLE, "IRQ_ENABLE", ACC_RW, 32'h0000_01FF, 0);
      add(REG_REQUANT, "REQUANT", ACC_RW, 32'h0000_0007, 0);
      add(REG_SAT_COUNT, "SAT_COUNT", ACC_RC, 32'hFFFF_FFFF, 0, 1);
      add(REG_TIME_LO, "TIME_LO", ACC_RO, 32'hFFFF_FFFF, 0, 1);
      add(REG_TIME_HI, "TIME_HI", ACC_RO, 32'h0000_FFFF, 0, 1);
      add(REG_BANK_ERROR, "BANK_ERROR", ACC_W1C, 32'h0000_003E, 0, 1);
      add(REG_RECORD_DROPS, "RECORD_DROPS", ACC_RC, 32'hFFFF_FFFF, 0, 1);
      add(REG_CAPTURE_DROPS, "CAPTURE_DROPS", ACC_RC, 32'hFFFF_FFFF, 0, 1);
      add(REG_TRK_DROPS, "TRK_DROPS", ACC_RC, 32'hFFFF_FFFF, 0, 1);
      add(REG_TRK_OVERLAPS, "TRK_OVERLAPS", ACC_RC, 32'hFFFF_FFFF, 0, 1);
      add(REG_TRK_CMD, "TRK_CMD", ACC_WO, 32'h0000_0073, 0);
      add(REG_TRK_TRACKED, "TRK_TRACKED", ACC_RO, 32'h0000_00FF, 0, 1);
      for (int link = 0; link < 8; link++) begin
        bit [11:0] base = REG_TRK_BASE + 12'(link * 32);
        add(base + 0, $sformatf("TRK_PERIODS%0d", link), ACC_RW, 32'h000F_0F0F, 32'h0002_0A0A);
        add(base + 4, $sformatf("TRK_GAINS%0d", link), ACC_RW, 32'hFFFF_0F0F, 32'h1234_0202);
        add(base + 8, $sformatf("TRK_AID%0d", link), ACC_RW, 32'hFFFF_FFFF, 0);
        add(base + 12, $sformatf("TRK_PLL_THR%0d", link), ACC_RW, 32'h0000_FFFF, 32'h0000_1000);
        add(base + 16, $sformatf("TRK_CN0_THR%0d", link), ACC_RW, 32'hFFFF_FFFF, 32'hFFA8_FFA0);
        add(base + 20, $sformatf("TRK_LOCK_COUNT%0d", link), ACC_RW, 32'h0000_FFFF, 32'h0000_3308);
        add(base + 24, $sformatf("TRK_STATUS%0d", link), ACC_RO, 32'hFFFF_FF77, 0, 1);
        add(base + 28, $sformatf("TRK_FREQ_THR%0d", link), ACC_RW, 32'hFFFF_FFFF, 32'hF600_7482);
      end
      for (int link = 0; link < 8; link++) begin
        bit [11:0] base = REG_CODE_BASE + 12'(link * 16);
        add(base + 0, $sformatf("CODE_TAPS%0d", link), ACC_RW, 32'h01FF_FFFF, 32'h0001_0004);
        add(base + 4, $sformatf("CODE_DEGREE%0d", link), ACC_RW, 32'h0000_001F, 17);
        add(base + 8, $sformatf("CODE_INIT%0d", link), ACC_RW, 32'h01FF_FFFF, 32'h0001_FFFF);
        add(base + 12, $sformatf("CODE_LENGTH%0d", link), ACC_RW, 32'h01FF_FFFF, 131071);
      end
      add(REG_JOB_CTRL, "JOB_CTRL", ACC_RW, 32'h0F73_3FF7, 0);
      add(REG_JOB_STEP, "JOB_STEP", ACC_RW, 32'h01FF_FFFF, 0);
      add(REG_JOB_WIN_START, "JOB_WIN_START", ACC_RW, 32'h01FF_FFFF, 0);
      add(REG_JOB_WIN_SPAN, "JOB_WIN_SPAN", ACC_RW, 32'h01FF_FFFF, 0);
      add(REG_JOB_REF_TIME_LO, "JOB_REF_TIME_LO", ACC_RW, 32'hFFFF_FFFF, 0);
      add(REG_JOB_REF_TIME_HI, "JOB_REF_TIME_HI", ACC_RW, 32'h0000_FFFF, 0);
      add(REG_JOB_CENTER_FCW, "JOB_CENTER_FCW", ACC_RW, 32'hFFFF_FFFF, 0);
      add(REG_JOB_STEP_FCW, "JOB_STEP_FCW", ACC_RW, 32'hFFFF_FFFF, 0);
      add(REG_JOB_BINS, "JOB_BINS", ACC_RW, 32'h0000_00FF, 0);
      add(REG_JOB_EXCL, "JOB_EXCL", ACC_RW, 32'h0000_3FFF, 0);
      add(REG_JOB_PEAK_THR, "JOB_PEAK_THR", ACC_RW, 32'h0000_FFFF, 0);
      add(REG_JOB_CONF_THR, "JOB_CONF_THR", ACC_RW, 32'hFFFF_FFFF, 0);
      add(REG_JOB_BUDGET, "JOB_BUDGET", ACC_RW, 32'hFFFF_FFFF, 0);
      add(REG_JOB_CMD, "JOB_CMD", ACC_WO, 32'h0000_0073, 0);
      add(REG_JOB_RESULT, "JOB_RESULT", ACC_RO, 32'h0000_03F3, 0, 1);
      add(REG_JOB_EXCISE, "JOB_EXCISE", ACC_RW, 32'h0000_FF01, 0);
      for (int link = 0; link < 8; link++) begin
        bit [11:0] base = REG_RES_BASE + 12'(link * 32);
        add(base + 0, $sformatf("RES_STATE%0d", link), ACC_RO, 32'hF0FF_0707, 0, 1);
        add(base + 4, $sformatf("RES_CHIPS%0d", link), ACC_RO, 32'h01FF_FFFF, 0, 1);
        add(base + 8, $sformatf("RES_FRAC%0d", link), ACC_RO, 32'h0000_00FF, 0, 1);
        add(base + 12, $sformatf("RES_FCW%0d", link), ACC_RO, 32'hFFFF_FFFF, 0, 1);
        add(base + 16, $sformatf("RES_BIN%0d", link), ACC_RO, 32'h0000_00FF, 0, 1);
        add(base + 20, $sformatf("RES_TIME_LO%0d", link), ACC_RO, 32'hFFFF_FFFF, 0, 1);
        add(base + 24, $sformatf("RES_TIME_HI%0d", link), ACC_RO, 32'h0000_FFFF, 0, 1);
        add(base + 28, $sformatf("RES_CYCLES%0d", link), ACC_RO, 32'hFFFF_FFFF, 0, 1);
        add(REG_RES_EXCISE_BASE + 12'(link * 4), $sformatf("RES_EXCISE%0d", link), ACC_RO,
            32'h7FFF_1F01, 0, 1);
      end
      reset();
    endfunction

    function void reset();
      for (int w = 0; w < 1024; w++) value[w] = reset_value[w];
    endfunction

    function bit is_mapped(bit [11:0] addr);
      return mapped[addr>>2] && addr[1:0] == 2'b00;
    endfunction

    function string reg_name(bit [11:0] addr);
      if (!is_mapped(addr)) return $sformatf("unmapped 0x%03h", addr);
      return name[addr>>2];
    endfunction

    // Apply a completed write; returns the expected response
    function bit [1:0] write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
      int w = addr >> 2;
      if (!is_mapped(addr)) return RESP_SLVERR;
      if (strb != 4'hF) return RESP_OKAY;
      case (access[w])
        ACC_RW:  value[w] = data & mask[w];
        ACC_W1C: value[w] = value[w] & ~(data & mask[w]);
        ACC_RC:  value[w] = 0;
        default: ;
      endcase
      return RESP_OKAY;
    endfunction

    function bit [31:0] read(bit [11:0] addr);
      if (!is_mapped(addr)) return 0;
      if (access[addr>>2] == ACC_WO) return 0;
      return value[addr>>2];
    endfunction

    function void set(bit [11:0] addr, bit [31:0] data);
      value[addr>>2] = data;
    endfunction

    // Pick a random mapped address
    function bit [11:0] random_mapped();
      int w;
      do w = $urandom_range(1023, 0); while (!mapped[w]);
      return 12'(w << 2);
    endfunction

    // Pick a random aligned address outside the map
    function bit [11:0] random_unmapped();
      int w;
      do w = $urandom_range(1023, 0); while (mapped[w]);
      return 12'(w << 2);
    endfunction
  endclass

  // One register access
  class xt_axil_txn;
    rand bit        is_write;
    rand bit [11:0] addr;
    rand bit [31:0] data;
    rand bit [ 3:0] strb;
    bit      [ 1:0] resp;
    longint         cycle;

    constraint c_strb {
      strb dist {
        4'hF := 8,
        [4'h0 : 4'hE] := 2
      };
    }
    constraint c_align {addr[1:0] == 2'b00;}
  endclass

  // AXI4-Lite master with random delays
  class xt_axil_driver;
    virtual xt_tb_if vif;
    xt_scoreboard sb;
    int valid_delay_max;
    int ready_delay_max;
    int accesses;
    bit aborted;

    function new(virtual xt_tb_if vif, xt_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
    endfunction

    task idle();
      vif.awvalid <= 0;
      vif.awaddr  <= 0;
      vif.awprot  <= 0;
      vif.wvalid  <= 0;
      vif.wdata   <= 0;
      vif.wstrb   <= 0;
      vif.bready  <= 0;
      vif.arvalid <= 0;
      vif.araddr  <= 0;
      vif.arprot  <= 0;
      vif.rready  <= 0;
    endtask

    task automatic delay(int max);
      int n = (max > 0) ? $urandom_range(max, 0) : 0;
      repeat (n) @(posedge vif.clk);
    endtask

    task automatic send_aw(bit [11:0] addr, output longint cycle);
      delay(valid_delay_max);
      vif.awvalid <= 1;
      vif.awaddr  <= addr;
      vif.awprot  <= 3'($urandom);
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
        sb.check(vif.awaddr == addr, "awaddr held while awvalid");
      end while (!vif.awready);
      cycle = vif.cycle;
      vif.awvalid <= 0;
      vif.awaddr  <= 12'($urandom);
    endtask

    task automatic send_w(bit [31:0] data, bit [3:0] strb, output longint cycle);
      delay(valid_delay_max);
      vif.wvalid <= 1;
      vif.wdata  <= data;
      vif.wstrb  <= strb;
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
      end while (!vif.wready);
      cycle = vif.cycle;
      vif.wvalid <= 0;
      vif.wdata  <= $urandom;
      vif.wstrb  <= 4'($urandom);
    endtask

    // Issue one write; cycle returns the cycle of its later handshake
    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb, output bit [1:0] resp,
                         output longint cycle);
      longint aw_cycle, w_cycle;
      int n;
      bit seen;
      bit [1:0] held;
      aborted = 0;
      fork
        send_aw(addr, aw_cycle);
        send_w(data, strb, w_cycle);
      join
      cycle = (aw_cycle > w_cycle) ? aw_cycle : w_cycle;
      resp  = 2'bxx;
      if (aborted) return;
      n = (ready_delay_max > 0) ? $urandom_range(ready_delay_max, 0) : 0;
      vif.bready <= (n == 0);
      seen = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
        if (seen) sb.check(vif.bvalid && vif.bresp == held, "bvalid and bresp held until bready");
        if (vif.bvalid && vif.bready) begin
          resp = vif.bresp;
          break;
        end
        if (vif.bvalid) begin
          seen = 1;
          held = vif.bresp;
          if (n > 0) n--;
          if (n == 0) vif.bready <= 1;
        end
      end
      vif.bready <= 0;
      accesses++;
    endtask

    // Issue one read; cycle returns the cycle of its address handshake
    task automatic read(bit [11:0] addr, output bit [31:0] data, output bit [1:0] resp,
                        output longint cycle);
      int n;
      bit seen;
      bit [33:0] held;
      aborted = 0;
      data = 'x;
      resp = 2'bxx;
      delay(valid_delay_max);
      vif.arvalid <= 1;
      vif.araddr  <= addr;
      vif.arprot  <= 3'($urandom);
      do begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
      end while (!vif.arready);
      cycle = vif.cycle;
      vif.arvalid <= 0;
      vif.araddr  <= 12'($urandom);
      if (aborted) return;
      n = (ready_delay_max > 0) ? $urandom_range(ready_delay_max, 0) : 0;
      vif.rready <= (n == 0);
      seen = 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          aborted = 1;
          break;
        end
        if (seen)
          sb.check(vif.rvalid && {vif.rresp, vif.rdata} == held,
                   "rvalid and rdata held until rready");
        if (vif.rvalid && vif.rready) begin
          data = vif.rdata;
          resp = vif.rresp;
          break;
        end
        if (vif.rvalid) begin
          seen = 1;
          held = {vif.rresp, vif.rdata};
          if (n > 0) n--;
          if (n == 0) vif.rready <= 1;
        end
      end
      vif.rready <= 0;
      accesses++;
    endtask
  endclass

  // Sample stream driver with random gaps
  class xt_sample_driver;
    virtual xt_tb_if vif;
    beat_t beats[$];
    int gap_percent;
    bit stop;

    function new(virtual xt_tb_if vif);
      this.vif = vif;
    endfunction

    task idle();
      vif.sample_tvalid <= 0;
      vif.sample_tdata  <= 0;
      vif.sample_tuser  <= 0;
      vif.sample_tlast  <= 0;
    endtask

    // Drive every queued beat; a beat is accepted whenever tvalid is high out of reset
    task automatic run();
      beat_t beat;
      stop = 0;
      while (beats.size() > 0 && !stop) begin
        if (gap_percent > 0 && $urandom_range(99, 0) < gap_percent) begin
          vif.sample_tvalid <= 0;
          vif.sample_tdata  <= 16'($urandom);
          @(posedge vif.clk);
          continue;
        end
        beat = beats[0];
        vif.sample_tvalid <= 1;
        vif.sample_tdata  <= beat.tdata;
        vif.sample_tuser  <= beat.tuser;
        vif.sample_tlast  <= beat.tlast;
        @(posedge vif.clk);
        if (vif.sample_tready) void'(beats.pop_front());
      end
      vif.sample_tvalid <= 0;
    endtask

    // Append random beats as slots of random links separated by idle runs
    function void add_random_slots(int slots, int max_len, int amplitude);
      for (int s = 0; s < slots; s++) begin
        int len = $urandom_range(max_len, 1);
        int idle_len = $urandom_range(max_len / 2, 0);
        bit [2:0] link = 3'($urandom);
        bit with_last = $urandom_range(3, 0) != 0;
        for (int n = 0; n < idle_len; n++) begin
          beat_t b;
          b.tdata = {
            8'($signed($urandom_range(2 * amplitude, 0)) - amplitude),
            8'($signed($urandom_range(2 * amplitude, 0)) - amplitude)
          };
          b.tuser = {1'b0, 3'($urandom)};
          b.tlast = $urandom_range(7, 0) == 0;
          beats.push_back(b);
        end
        for (int n = 0; n < len; n++) begin
          beat_t b;
          b.tdata = {
            8'($signed($urandom_range(2 * amplitude, 0)) - amplitude),
            8'($signed($urandom_range(2 * amplitude, 0)) - amplitude)
          };
          b.tuser = {1'b1, link};
          b.tlast = with_last && (n == len - 1);
          beats.push_back(b);
        end
      end
    endfunction
  endclass

  // Requantization of one component per the interface rules
  function automatic bit saturates(bit [7:0] x, int shift);
    int s = (shift > 4) ? 4 : shift;
    int v = $signed(x);
    int r = (s == 0) ? v : ((v + (1 << (s - 1))) >>> s);
    return (r < -7) || (r > 7);
  endfunction

  // Sample stream monitor: accepted beats, slots and saturated samples
  class xt_sample_monitor;
    virtual xt_tb_if vif;
    xt_scoreboard sb;
    longint accepted;
    longint sat_count;
    longint slot_starts;
    int shift;
    int requant;
    bit prev_active;
    bit [2:0] prev_link;
    bit prev_last;
    bit first;

    function new(virtual xt_tb_if vif, xt_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
      clear();
    endfunction

    function void clear();
      accepted = 0;
      sat_count = 0;
      shift = 0;
      prev_active = 0;
      prev_last = 0;
      prev_link = 0;
    endfunction

    task automatic run();
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          sb.check(!vif.sample_tready, "tready low in reset");
          clear();
          continue;
        end
        sb.check(vif.sample_tready === 1'b1, "tready high out of reset");
        if (vif.sample_tvalid && vif.sample_tready) begin
          bit active = vif.sample_tuser[3];
          bit [2:0] link = vif.sample_tuser[2:0];
          if (active && (!prev_active || prev_link != link || prev_last)) begin
            shift = requant;
            slot_starts++;
          end
          if (active && (saturates(
                  vif.sample_tdata[7:0], shift
              ) || saturates(
                  vif.sample_tdata[15:8], shift
              )))
            sat_count++;
          accepted++;
          prev_active = active;
          prev_link   = link;
          prev_last   = vif.sample_tlast;
        end
      end
    endtask
  endclass

  // Record stream monitor with random backpressure
  class xt_record_monitor;
    virtual xt_tb_if vif;
    xt_scoreboard sb;
    int ready_percent;
    bit [63:0] records[$][4];
    bit [63:0] current[$];

    function new(virtual xt_tb_if vif, xt_scoreboard sb);
      this.vif = vif;
      this.sb = sb;
      ready_percent = 100;
    endfunction

    task automatic run();
      bit pending;
      bit [64:0] held;
      vif.meas_tready <= 0;
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) begin
          sb.check(!vif.meas_tvalid, "meas tvalid low in reset");
          current.delete();
          pending = 0;
          vif.meas_tready <= 0;
          continue;
        end
        if (!vif.meas_tvalid) begin
          sb.check(vif.meas_tdata == 0 && !vif.meas_tlast,
                   "meas tdata and tlast zero when not valid");
          sb.check(!pending, "meas tvalid held until tready");
          sb.check(current.size() == 0, "no gap inside a record");
        end else begin
          if (pending)
            sb.check({vif.meas_tlast, vif.meas_tdata} == held, "meas payload stable until tready");
          if (vif.meas_tready) begin
            bit [63:0] rec[4];
            current.push_back(vif.meas_tdata);
            sb.check(vif.meas_tlast == (current.size() == 4), "tlast exactly on the fourth beat");
            pending = 0;
            if (vif.meas_tlast || current.size() == 4) begin
              for (int i = 0; i < 4; i++) rec[i] = (i < current.size()) ? current[i] : 64'h0;
              records.push_back(rec);
              current.delete();
            end
          end else begin
            pending = 1;
            held = {vif.meas_tlast, vif.meas_tdata};
          end
        end
        vif.meas_tready <= ($urandom_range(99, 0) < ready_percent);
      end
    endtask
  endclass

  // Functional coverage of register accesses
  class xt_coverage;
    bit [3:0] region;
    bit is_write;
    bit full_strobe;
    bit [1:0] resp;

    covergroup cg_access;
      cp_region: coverpoint region {
        bins global_regs = {0};
        bins code = {1};
        bins job = {2};
        bins result = {3};
        bins unmapped = {4};
      }
      cp_kind: coverpoint is_write;
      cp_strobe: coverpoint full_strobe;
      cp_resp: coverpoint resp {bins okay = {0}; bins slverr = {2};}
      x_region_kind: cross cp_region, cp_kind;
    endgroup

    function new();
      cg_access = new;
    endfunction

    function void sample (xt_reg_model regs, bit [11:0] addr, bit write, bit [3:0] strb,
                          bit [1:0] r);
      if (!regs.is_mapped(addr)) region = 4;
      else if (addr < 12'h100) region = 0;
      else if (addr < 12'h200) region = 1;
      else if (addr < 12'h400) region = 2;
      else region = 3;
      is_write = write;
      full_strobe = (strb == 4'hF);
      resp = r;
      cg_access.sample();
    endfunction
  endclass

  // Environment: drivers, monitors, model and scoreboard
  class xt_env;
    virtual xt_tb_if vif;
    xt_scoreboard sb;
    xt_reg_model regs;
    xt_axil_driver axil;
    xt_sample_driver samples;
    xt_sample_monitor sample_mon;
    xt_record_monitor records;
    xt_coverage cov;

    function new(virtual xt_tb_if vif, string test_name);
      this.vif = vif;
      sb = new(test_name);
      regs = new();
      axil = new(vif, sb);
      samples = new(vif);
      sample_mon = new(vif, sb);
      records = new(vif, sb);
      cov = new();
    endfunction

    task start();
      axil.idle();
      samples.idle();
      fork
        sample_mon.run();
        records.run();
      join_none
    endtask

    // Write and check the response against the map
    task automatic write(bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [1:0] resp;
      bit [1:0] expected;
      longint cycle;
      axil.write(addr, data, strb, resp, cycle);
      if (axil.aborted) return;
      expected = regs.write(addr, data, strb);
      if (addr == REG_REQUANT && strb == 4'hF) sample_mon.requant = data[2:0];
      cov.sample(regs, addr, 1, strb, resp);
      sb.check(resp == expected, $sformatf(
               "write %s resp: expected %0d got %0d", regs.reg_name(addr), expected, resp));
    endtask

    // Read and return the data; the response is checked against the map
    task automatic read(bit [11:0] addr, output bit [31:0] data);
      bit [1:0] resp;
      longint cycle;
      axil.read(addr, data, resp, cycle);
      if (axil.aborted) return;
      cov.sample(regs, addr, 0, 4'hF, resp);
      sb.check(resp == (regs.is_mapped(addr) ? RESP_OKAY : RESP_SLVERR), $sformatf(
               "read %s resp: got %0d", regs.reg_name(addr), resp));
    endtask

    // Read and compare with the model
    task automatic read_check(bit [11:0] addr);
      bit [31:0] data;
      read(addr, data);
      if (axil.aborted) return;
      sb.check_eq(data, regs.read(addr), $sformatf("read %s", regs.reg_name(addr)));
    endtask

    task automatic wait_cycles(int n);
      repeat (n) @(posedge vif.clk);
    endtask
  endclass

endpackage
