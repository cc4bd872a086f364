// Top-level testbench
module tb_xt_top;
  import xt_tb_pkg::*;

  `include "xt_tb_dut.svh"

xt_env env;
  string test_name;
  int seed;
  longint max_cycles;
  string cases;

  // Check every ready and valid output in reset
  always @(posedge clk) begin
    if (env != null && vif.rst_n === 1'b0) begin
      env.sb.check(!vif.awready && !vif.wready && !vif.arready && !vif.bvalid && !vif.rvalid,
                   "register port readies and valids low in reset");
      env.sb.check(!vif.irq, "irq low in reset");
    end
  end

  // Stop a test that runs too long
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  task automatic apply_reset(int cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    vif.rst_n <= 1'b1;
    env.regs.reset();
    env.sample_mon.requant = 0;
  endtask

  // Read every mapped register and compare with the model
  task automatic check_all_registers(bit live_too);
    for (int w = 0; w < 1024; w++) begin
      if (!env.regs.mapped[w]) continue;
      if (env.regs.live[w] && !live_too) continue;
      env.read_check(12'(w << 2));
    end
  endtask

  // Reset values of every register
  task automatic test_reg_reset();
    $display("reading every register after reset");
    check_all_registers(1);
    $display("reading again with random ready delays");
    env.axil.valid_delay_max = 3;
    env.axil.ready_delay_max = 3;
    check_all_registers(1);
  endtask

  // Random accesses against the register model
  task automatic test_reg_access(int count);
    xt_axil_txn txn = new();
    for (int n = 0; n < count; n++) begin
      bit [31:0] data;
      if (!txn.randomize()) env.sb.check(0, "randomize register access");
      txn.addr = env.regs.random_mapped();
      if ($urandom_range(9, 0) == 0) txn.addr = env.regs.random_unmapped();
      // Keep submit and abort for the job tests
      if (txn.addr == REG_JOB_CMD) txn.data[1:0] = 2'b00;
      if (txn.is_write) env.write(txn.addr, txn.data, txn.strb);
      else env.read_check(txn.addr);
      if (n % 200 == 0) $display("access %0d of %0d", n, count);
    end
    check_all_registers(1);
  endtask

  // Unmapped addresses answer SLVERR and change nothing
  task automatic test_reg_slverr(int count);
    bit [11:0] holes[$] = '{12'h02C, 12'h0FC, 12'h180, 12'h1FC, 12'h240, 12'h3FC, 12'h520, 12'hFFC};
    // Fill the RW registers with known values first
    for (int w = 0; w < 1024; w++) begin
      if (env.regs.mapped[w] && env.regs.access[w] == ACC_RW) env.write(12'(w << 2), $urandom);
    end
    foreach (holes[i]) begin
      bit [31:0] data;
      env.write(holes[i], $urandom);
      env.read(holes[i], data);
    end
    for (int n = 0; n < count; n++) begin
      bit [31:0] data;
      bit [11:0] addr = env.regs.random_unmapped();
      if ($urandom_range(1, 0)) env.write(addr, $urandom, 4'($urandom));
      else env.read(addr, data);
    end
    $display("checking that no register changed");
    check_all_registers(1);
  endtask

  // Concurrent reads and writes with random backpressure and handshake ordering
  task automatic test_axil_backpressure(int count);
    bit [11:0] targets[$] = '{
        REG_IRQ_ENABLE,
        REG_REQUANT,
        REG_JOB_STEP,
        REG_JOB_CONF_THR,
        12'h134,
        12'h108
    };
    longint write_cycle[$];
    bit [11:0] write_addr[$];
    bit [31:0] write_data[$];
    longint read_cycle[$];
    bit [11:0] read_addr[$];
    bit [31:0] read_data[$];
    int checked = 0;
    env.axil.valid_delay_max = 4;
    env.axil.ready_delay_max = 6;
    fork
      begin
        for (int n = 0; n < count; n++) begin
          bit [11:0] addr = targets[$urandom_range(targets.size()-1, 0)];
          bit [31:0] data = $urandom;
          bit [1:0] resp;
          longint cycle;
          env.axil.write(addr, data, 4'hF, resp, cycle);
          env.sb.check(resp == RESP_OKAY, "write response OKAY");
          write_cycle.push_back(cycle);
          write_addr.push_back(addr);
          write_data.push_back(data & env.regs.mask[addr>>2]);
        end
      end
      begin
        for (int n = 0; n < count; n++) begin
          bit [11:0] addr = targets[$urandom_range(targets.size()-1, 0)];
          bit [31:0] data;
          bit [1:0] resp;
          longint cycle;
          env.axil.read(addr, data, resp, cycle);
          env.sb.check(resp == RESP_OKAY, "read response OKAY");
          read_cycle.push_back(cycle);
          read_addr.push_back(addr);
          read_data.push_back(data);
          if (n % 100 == 0) $display("concurrent access %0d of %0d", n, count);
        end
      end
    join
    // A read returns the last write whose final handshake is not after its address handshake
    foreach (read_cycle[r]) begin
      bit [31:0] expected = env.regs.reset_value[read_addr[r]>>2];
      foreach (write_cycle[w]) begin
        if (write_addr[w] == read_addr[r] && write_cycle[w] <= read_cycle[r])
          expected = write_data[w];
      end
      env.sb.check_eq(read_data[r], expected, $sformatf(
                      "read of %s at cycle %0d", env.regs.reg_name(read_addr[r]), read_cycle[r]));
      checked++;
    end
    $display("%0d reads ordered against %0d writes", checked, write_cycle.size());
  endtask

  // Start the sample driver in the background
  task automatic start_stream();
    fork
      env.samples.run();
    join_none
  endtask

  task automatic wait_stream_idle();
    while (env.samples.beats.size() > 0) @(posedge clk);
    repeat (2) @(posedge clk);
  endtask

  // Read TIME_LO and TIME_HI and check them against the accepted beat count
  task automatic check_time(bit exact);
    bit [31:0] lo, hi;
    longint earlier = env.sample_mon.accepted;
    env.read(REG_TIME_LO, lo);
    if (exact) env.sb.check_eq(lo, env.sample_mon.accepted, "TIME_LO with the stream stopped");
    else
      env.sb.check(
          lo >= earlier[31:0] && lo <= env.sample_mon.accepted[31:0], $sformatf(
          "TIME_LO %0d within accepted count %0d .. %0d", lo, earlier, env.sample_mon.accepted));
    env.read(REG_TIME_HI, hi);
    env.sb.check_eq(hi, 0, "TIME_HI latched with TIME_LO");
  endtask

  // tready in every cycle and the sample counter
  task automatic test_sample_time(int rounds);
    check_time(1);
    for (int r = 0; r < rounds; r++) begin
      env.samples.gap_percent = $urandom_range(60, 0);
      env.samples.add_random_slots(4, 300, 100);
      start_stream();
      while (env.samples.beats.size() > 0) begin
        env.wait_cycles($urandom_range(50, 1));
        check_time(0);
      end
      wait_stream_idle();
      check_time(1);
      $display("round %0d: %0d beats accepted", r, env.sample_mon.accepted);
    end
  endtask

  // Saturation counter with every requantization shift
  task automatic test_sat_count(int rounds);
    bit [31:0] count;
    for (int r = 0; r < rounds; r++) begin
      int shift = $urandom_range(7, 0);
      env.write(REG_REQUANT, shift);
      if ($urandom_range(1, 0)) begin
        // A partial strobe leaves the counter alone
        env.write(REG_SAT_COUNT, $urandom, 4'h3);
        env.read(REG_SAT_COUNT, count);
        env.sb.check_eq(count, env.sample_mon.sat_count, "SAT_COUNT after a partial-strobe write");
      end
      env.write(REG_SAT_COUNT, $urandom);
      env.sample_mon.sat_count = 0;
      env.read(REG_SAT_COUNT, count);
      env.sb.check_eq(count, 0, "SAT_COUNT cleared by a write");
      env.samples.gap_percent = $urandom_range(30, 0);
      env.samples.add_random_slots(3, 400, 20 + r * 12);
      start_stream();
      // Stop in the middle of the run and change REQUANT; it applies from the next slot start
      env.wait_cycles(200);
      env.samples.stop = 1;
      env.wait_cycles(8);
      env.write(REG_REQUANT, $urandom_range(7, 0));
      start_stream();
      wait_stream_idle();
      env.wait_cycles(8);
      env.read(REG_SAT_COUNT, count);
      env.sb.check_eq(count, env.sample_mon.sat_count, $sformatf("SAT_COUNT after round %0d", r));
      env.read(REG_SAT_COUNT, count);
      env.sb.check_eq(count, env.sample_mon.sat_count, "SAT_COUNT unchanged by a read");
      $display("round %0d: shift %0d, %0d saturated samples", r, shift, count);
    end
  endtask

  // Reset alone while register and sample traffic runs
  task automatic test_reset_mid_traffic(int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit stop = 0;
      env.samples.gap_percent = 20;
      env.samples.add_random_slots(6, 300, 120);
      start_stream();
      env.axil.valid_delay_max = 2;
      env.axil.ready_delay_max = 4;
      fork
        begin
          while (!stop) begin
            bit [11:0] addr = env.regs.random_mapped();
            if (addr == REG_JOB_CMD) continue;
            if ($urandom_range(1, 0)) env.write(addr, $urandom);
            else begin
              bit [31:0] data;
              env.read(addr, data);
            end
          end
        end
        begin
          env.wait_cycles($urandom_range(400, 20));
          $display("round %0d: reset during traffic", r);
          vif.rst_n <= 1'b0;
          stop = 1;
          env.samples.stop = 1;
          env.samples.beats.delete();
          // Hold reset until the drivers have left their loops, so no beat is pending at release
          env.wait_cycles($urandom_range(12, 3));
          env.axil.idle();
          env.samples.idle();
          vif.rst_n <= 1'b1;
          env.regs.reset();
          env.sample_mon.requant = 0;
        end
      join
      @(posedge clk);
      env.axil.idle();
      env.samples.idle();
      env.wait_cycles(2);
      check_all_registers(1);
      check_time(1);
    end
  endtask

  // Accesses and a sample beat in the first cycle after reset
  task automatic test_first_cycle(int rounds);
    for (int r = 0; r < rounds; r++) begin
      bit [31:0] data;
      bit [1:0] resp;
      longint cycle;
      bit [31:0] enable = 32'($urandom_range(255, 0));
      vif.rst_n <= 1'b0;
      env.wait_cycles($urandom_range(6, 1));
      env.axil.valid_delay_max = 0;
      env.axil.ready_delay_max = 0;
      // Release reset and present every request in the same cycle
      vif.rst_n <= 1'b1;
      env.regs.reset();
      env.sample_mon.requant = 0;
      vif.sample_tvalid <= 1'b1;
      vif.sample_tdata  <= 16'($urandom);
      vif.sample_tuser  <= 4'($urandom);
      vif.sample_tlast  <= 1'b0;
      fork
        begin
          env.axil.read(REG_ID, data, resp, cycle);
        end
        begin
          @(posedge clk);
          env.sb.check(vif.arready && vif.awready && vif.wready && vif.sample_tready,
                       "every request channel ready in the first cycle after reset");
          vif.sample_tvalid <= 1'b0;
        end
      join
      env.sb.check_eq(data, 32'h5854_0105, "ID read in the first cycle after reset");
      env.sb.check(resp == RESP_OKAY, "ID read response");
      vif.rst_n <= 1'b0;
      env.wait_cycles(3);
      vif.rst_n <= 1'b1;
      env.regs.reset();
      fork
        env.write(REG_IRQ_ENABLE, enable);
      join
      env.read_check(REG_IRQ_ENABLE);
      env.sb.check(!vif.irq, "irq low with nothing pending");
      check_time(1);
    end
  endtask

  // Shadow registers of one legal job
  typedef struct {
    int link;
    int log2n;
    int f;
    int log2k;
    int nth;
    bit handoff;
    int log2p;
    int step;
    int win_start;
    int win_span;
    longint ref_time;
    bit [31:0] center_fcw;
    bit [31:0] step_fcw;
    int bin_count;
    int excl;
    int peak_thr;
    bit [31:0] conf_thr;
    bit [31:0] budget;
  } job_t;

  function automatic job_t legal_job(int link);
    job_t j;
    j.link = link;
    j.log2n = 12;
    j.f = 10;
    j.log2k = 0;
    j.nth = 2;
    j.handoff = 0;
    j.log2p = 0;
    j.step = 32768;
    j.win_start = 0;
    j.win_span = 131071;
    j.ref_time = 0;
    j.center_fcw = 0;
    j.step_fcw = 32'h0001_0000;
    j.bin_count = 3;
    j.excl = 4;
    j.peak_thr = 0;
    j.conf_thr = 32'h7FFF_FFFF;
    j.budget = 0;
    return j;
  endfunction

  task automatic write_job(job_t j);
    env.write(REG_JOB_CTRL,
              (j.link & 7) | ((j.log2n & 15) << 4) | ((j.f & 63) << 8) |
              ((j.log2k & 3) << 16) | ((j.nth & 7) << 20) | (j.handoff << 24) |
              ((j.log2p & 3) << 25));
    env.write(REG_JOB_STEP, j.step);
    env.write(REG_JOB_WIN_START, j.win_start);
    env.write(REG_JOB_WIN_SPAN, j.win_span);
    env.write(REG_JOB_REF_TIME_LO, j.ref_time[31:0]);
    env.write(REG_JOB_REF_TIME_HI, j.ref_time[47:32]);
    env.write(REG_JOB_CENTER_FCW, j.center_fcw);
    env.write(REG_JOB_STEP_FCW, j.step_fcw);
    env.write(REG_JOB_BINS, j.bin_count);
    env.write(REG_JOB_EXCL, j.excl);
    env.write(REG_JOB_PEAK_THR, j.peak_thr);
    env.write(REG_JOB_CONF_THR, j.conf_thr);
    env.write(REG_JOB_BUDGET, j.budget);
  endtask

  // Submit and return JOB_RESULT
  task automatic submit(output bit [31:0] result);
    env.write(REG_JOB_CMD, 32'h1);
    env.read(REG_JOB_RESULT, result);
  endtask

  // Abort the job of a link and wait for its result state (an armed job takes up to about 64 cycles)
  task automatic abort_link(int link);
    bit [31:0] state;
    int polls = 0;
    env.write(REG_JOB_CMD, 32'h2 | ((link & 7) << 4));
    do begin
      env.read(REG_RES_BASE + 12'((link & 7) * 32), state);
      polls++;
    end while (state[2:0] != 5 && polls < 100);
    env.sb.check_eq(state[2:0], 5, $sformatf("RES_STATE of link %0d aborted", link));
  endtask

  // Every rejection reason, the rejection interrupt and the queued state
  task automatic test_job_reject();
    bit [31:0] result, status, irq_status;
    job_t j;
    env.write(REG_IRQ_ENABLE, 32'hFF);
    for (int reason = 1; reason <= 13; reason++) begin
      for (int variant = 0; variant < 2; variant++) begin
        j = legal_job(reason % 8);
        case (reason)
          1: j.log2n = variant ? 14 : 9;
          2: j.f = variant ? 33 : 0;
          3:
          if (variant) j.log2k = 3;
          else begin
            j.log2n = 13;
            j.log2k = 2;
            j.step  = 8192;
          end
          4: j.nth = variant ? 5 : 0;
          5: begin
            j.nth = variant ? 3 : 4;
            j.f = variant ? 1 : 4;
            j.step = 1;
          end
          6: j.step = 0;
          7: j.step = variant ? (1 << 25) - 1 : 32769;
          8: begin
            j.nth = 1;
            j.peak_thr = 0;
          end
          9: ;
          10: j.bin_count = 0;
          11: j.win_span = variant ? 131072 : 0;
          12: ;
          13: j.excl = variant ? 16383 : 4096;
          default: ;
        endcase
        if (reason == 12) begin
          env.write(REG_CODE_BASE + 12'((j.link & 7) * 16) + 4, variant ? 26 : 4);
        end
        if (reason == 9) begin
          // Queue a legal job on the link first
          write_job(j);
          submit(result);
          env.sb.check_eq(result, 32'h101, "legal job accepted");
          env.read(REG_STATUS, status);
          env.sb.check(status[j.link], "STATUS shows the queued link");
        end
        write_job(j);
        env.write(REG_IRQ_STATUS, 32'hFF);
        submit(result);
        env.sb.check_eq(result, 32'h102 | (reason << 4), $sformatf(
                        "JOB_RESULT for reason %0d variant %0d", reason, variant));
        env.read(REG_IRQ_STATUS, irq_status);
        env.sb.check(irq_status[3], "rejection sets interrupt 3");
        env.sb.check(vif.irq, "irq high with interrupt 3 pending and enabled");
        if (reason == 9) abort_link(j.link);
        if (reason == 12) begin
          env.write(REG_CODE_BASE + 12'((j.link & 7) * 16) + 4, 17);
          env.write(REG_CODE_BASE + 12'((j.link & 7) * 16) + 12, 131071);
        end
        $display("reason %0d variant %0d: JOB_RESULT 0x%0h", reason, variant, result);
      end
    end

    // Reason 15 at and above the handoff step limit, with the shortest and longest pull-in periods
    for (int variant = 0; variant < 3; variant++) begin
      bit [31:0] limit;
      j = legal_job(variant + 1);
      j.log2n = 10 + variant;
      j.log2k = variant;
      j.step = 1 << j.log2n;
      j.handoff = 1;
      limit = 32'h8000_0000 >> (j.log2n + j.log2k);
      env.write(REG_TRK_BASE + 12'(j.link * 32), variant[0] ? 32'h0002_0F0A : 32'h0002_080A);
      env.write(REG_TRK_CMD, 32'h1 | (j.link << 4));
      j.step_fcw = limit + 1;
      write_job(j);
      env.write(REG_IRQ_STATUS, 32'hFF);
      submit(result);
      env.sb.check_eq(result, 32'h102 | (15 << 4), $sformatf(
                      "JOB_RESULT for reason 15 at N %0d K %0d", 1 << j.log2n, 1 << j.log2k));
      env.read(REG_IRQ_STATUS, irq_status);
      env.sb.check(irq_status[3], "reason 15 sets interrupt 3");
      $display("reason 15 at N %0d K %0d, step 0x%08h: JOB_RESULT 0x%0h", 1 << j.log2n,
               1 << j.log2k, j.step_fcw, result);
      j.step_fcw = limit;
      env.write(REG_JOB_STEP_FCW, j.step_fcw);
      submit(result);
      env.sb.check_eq(result, 32'h101, $sformatf(
                      "handoff step limit accepted, N %0d K %0d", 1 << j.log2n, 1 << j.log2k));
      abort_link(j.link);
    end

    // Reason 16, excision with a threshold below 4.0, reported in bit 9 of JOB_RESULT
    for (int variant = 0; variant < 2; variant++) begin
      j = legal_job(variant + 4);
      write_job(j);
      env.write(REG_JOB_EXCISE, 32'h1 | ((variant ? 32'h00 : 32'h3F) << 8));
      env.write(REG_IRQ_STATUS, 32'hFF);
      submit(result);
      env.sb.check_eq(result, 32'h302, $sformatf("JOB_RESULT for reason 16 variant %0d", variant));
      env.read(REG_IRQ_STATUS, irq_status);
      env.sb.check(irq_status[3], "reason 16 sets interrupt 3");
      $display("reason 16 variant %0d: JOB_RESULT 0x%0h", variant, result);
    end

    // Reasons 17 to 20 and 7 with the input folded, each next to a job at its limit that is accepted
    for (int reason = 17; reason <= 21; reason++) begin
      for (int variant = 0; variant < 3; variant++) begin
        int code = reason == 21 ? 7 : reason;
        bit [31:0] excise = 32'h0;
        j = legal_job(variant + 1);
        j.step = 1024;
        j.log2n = 10;
        j.f = 20;
        case (reason)
          // log2 P of 3, K*P of 8, N*K*P of 32,768
          17:
          case (variant)
            0: j.log2p = 3;
            1: begin
              j.log2k = 1;
              j.log2p = 2;
            end
            default: begin
              j.log2n = 13;
              j.log2p = 2;
              j.step  = 8192;
            end
          endcase
          // Nth of 3 and 4 with P of 2 and 4, and Nth of 3 at P = 4 with K = 1
          18: begin
            j.nth = variant == 1 ? 4 : 3;
            j.log2p = variant == 0 ? 1 : 2;
          end
          // F of 2P and less
          19: begin
            j.f = variant == 0 ? 4 : (variant == 1 ? 8 : 5);
            j.log2p = variant == 0 ? 1 : 2;
          end
          // Excision where 2P+1 frames of one phase miss the 24 banks outside the capture
          20: begin
            excise = 32'h1 | (32'h60 << 8);
            j.f = 10;
            case (variant)
              0: begin
                j.log2n = 13;
                j.log2p = 1;
                j.step  = 8192;
              end
              1: begin
                j.log2n = 12;
                j.log2p = 2;
                j.step  = 4096;
              end
              default: begin
                j.log2n = 13;
                j.log2p = 1;
                j.f = 6;
                j.step = 16384;
              end
            endcase
          end
          // Step one chip past C(F, Nth, P) = (F - 2P)*N, inside the coverage at P = 1
          default: begin
            j.f = 10;
            j.log2n = variant == 2 ? 11 : 12;
            j.log2k = variant == 2 ? 1 : 0;
            j.log2p = variant == 1 ? 2 : 1;
            j.step = ((10 - 2 * (1 << j.log2p)) << j.log2n) + 1;
          end
        endcase
        write_job(j);
        env.write(REG_JOB_EXCISE, excise);
        env.write(REG_IRQ_STATUS, 32'hFF);
        submit(result);
        env.sb.check_eq(result, 32'h102 | ((code & 15) << 4) | ((code >> 4) << 9), $sformatf(
                        "JOB_RESULT for reason %0d at P %0d variant %0d", code, 1 << j.log2p, variant));
        env.read(REG_IRQ_STATUS, irq_status);
        env.sb.check(irq_status[3], "rejection of a folded job sets interrupt 3");
        // Free the link of a job taken by mistake, so the next variant is judged alone
        if (result == 32'h101) abort_link(j.link);
        $display("reason %0d at P %0d variant %0d: JOB_RESULT 0x%0h", code, 1 << j.log2p, variant,
                 result);
      end

      // The nearest legal job at the same P is accepted
      j = legal_job(6);
      j.log2n = 10;
      j.f = 20;
      j.step = 1024;
      case (reason)
        17: begin
          j.log2n = 12;
          j.log2k = 0;
          j.log2p = 2;
        end
        18: begin
          j.nth = 2;
          j.log2p = 2;
        end
        19: begin
          j.f = 9;
          j.log2p = 2;
        end
        20: begin
          j.log2n = 12;
          j.log2p = 1;
          j.f = 10;
        end
        default: begin
          j.f = 10;
          j.log2n = 12;
          j.log2p = 2;
          j.step = 2 << 12;
        end
      endcase
      write_job(j);
      env.write(REG_JOB_EXCISE, reason == 20 ? (32'h1 | (32'h60 << 8)) : 32'h0);
      submit(result);
      env.sb.check_eq(result, 32'h101, $sformatf(
                      "JOB_RESULT of the legal folded job next to reason %0d, P %0d",
                      reason == 21 ? 7 : reason, 1 << j.log2p));
      abort_link(j.link);
    end
    env.write(REG_JOB_EXCISE, 32'h0);
    env.write(REG_IRQ_STATUS, 32'hFF);
    env.read(REG_IRQ_STATUS, irq_status);
    env.sb.check_eq(irq_status & 32'h08, 0, "interrupt 3 cleared by W1C");
    env.wait_cycles(2);
    env.sb.check(!vif.irq || irq_status != 0, "irq follows IRQ_STATUS and IRQ_ENABLE");
  endtask

  // Aborted queued jobs give records; hold the record stream to fill the FIFO
  task automatic test_meas_backpressure(int rounds);
    bit [31:0] result, data;
    int expected_records = 0;
    int dropped = 0;
    env.write(REG_IRQ_ENABLE, 32'h24);
    // Fill the FIFO with the stream held
    env.records.ready_percent = 0;
    env.wait_cycles(2);
    for (int n = 0; n < 10; n++) begin
      job_t j = legal_job(n % 8);
      write_job(j);
      submit(result);
      env.sb.check_eq(result, 32'h101, "legal job accepted");
      abort_link(j.link);
    end
    env.read(REG_RECORD_DROPS, data);
    env.sb.check_eq(data, 2, "RECORD_DROPS with eight records held");
    env.read(REG_IRQ_STATUS, data);
    env.sb.check(data[5] && data[2], "interrupts 5 and 2 pending");
    env.sb.check(vif.irq, "irq high");
    expected_records = 8;
    // Drain with random backpressure while more records arrive
    env.records.ready_percent = 30;
    for (int n = 0; n < rounds; n++) begin
      job_t j = legal_job($urandom_range(7, 0));
      write_job(j);
      submit(result);
      env.sb.check_eq(result, 32'h101, "legal job accepted");
      abort_link(j.link);
      expected_records++;
      env.wait_cycles($urandom_range(40, 0));
    end
    env.records.ready_percent = 100;
    env.wait_cycles(200);
    env.read(REG_RECORD_DROPS, data);
    dropped = data;
    env.sb.check_eq(env.records.records.size() + dropped - 2, expected_records,
                    "every record sent or counted as dropped");
    foreach (env.records.records[r]) begin
      env.sb.check_eq(env.records.records[r][0][63:56], 8'h41, "record type");
      env.sb.check_eq(env.records.records[r][0][50:48], 5, "record state aborted");
    end
    $display("%0d records received, %0d dropped", env.records.records.size(), dropped);
    env.write(REG_IRQ_STATUS, 32'hFF);
    env.wait_cycles(2);
    env.sb.check(!vif.irq, "irq low after W1C");
  endtask

  // Interrupt line with no source pending
  task automatic test_irq_idle(int rounds);
    bit [31:0] data;
    for (int r = 0; r < rounds; r++) begin
      env.write(REG_IRQ_ENABLE, $urandom);
      env.write(REG_IRQ_STATUS, $urandom);
      env.read_check(REG_IRQ_ENABLE);
      env.read(REG_IRQ_STATUS, data);
      env.sb.check_eq(data, 0, "IRQ_STATUS with no source");
      env.sb.check(!vif.irq, "irq low with no source");
    end
  endtask

  // Read "key value" lines of the case generator
  function automatic void read_expected(string path, ref longint fields[string]);
    int fd = $fopen(path, "r");
    string key;
    longint value;
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", path});
      return;
    end
    while ($fscanf(fd, "%s %d", key, value) == 2) fields[key] = value;
    $fclose(fd);
  endfunction

  // Write the job registers of the generated case
  task automatic load_job();
    int fd;
    bit [31:0] addr, data;
    fd = $fopen({cases, "/job.txt"}, "r");
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", cases, "/job.txt"});
      return;
    end
    while ($fscanf(fd, "%h %h", addr, data) == 2) env.write(12'(addr), data);
    $fclose(fd);
  endtask

  // Write the job registers and queue the stimulus of the generated case
  task automatic load_case(ref longint expected[string]);
    int fd;
    bit [15:0] tdata;
    bit [3:0] tuser;
    bit tlast;
    load_job();
    fd = $fopen({cases, "/stream.hex"}, "r");
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", cases, "/stream.hex"});
      return;
    end
    while ($fscanf(
        fd, "%h %h %h", tdata, tuser, tlast
    ) == 3) begin
      beat_t beat;
      beat.tdata = tdata;
      beat.tuser = tuser;
      beat.tlast = tlast;
      env.samples.beats.push_back(beat);
    end
    $fclose(fd);
    $display("%0d beats of stimulus, expected state %0d", env.samples.beats.size(),
             expected["state"]);
  endtask

  // Acquisition from generated stimulus against the bit-exact model
  task automatic test_acq();
    longint expected[string];
    bit [31:0] result;
    int sample_gap;
    read_expected({cases, "/expected.txt"}, expected);
    if (!expected.exists("state")) return;
    load_case(expected);
    env.write(REG_IRQ_ENABLE, 32'h47);
    submit(result);
    if (expected["reason"] != 0) begin
      env.sb.check_eq(result, 32'h102 | ((expected["reason"] & 15) << 4) | ((expected["reason"] >> 4) << 9),
                      "JOB_RESULT of a rejected job");
      return;
    end
    env.sb.check_eq(result, 32'h101, "JOB_RESULT accepted");
    env.samples.gap_percent = expected.exists("cycle_limit") ? 0 : 5;
    if ($value$plusargs("sample_gap=%d", sample_gap)) env.samples.gap_percent = sample_gap;
    start_stream();
    check_acq(expected);
  endtask

  // Wait for the acquisition record and check it and the result registers against the model
  task automatic check_acq(ref longint expected[string]);
    bit [31:0] data, result;
    bit [63:0] rec[4];
    bit [31:0] res_base;
    longint wait_cycles;
    wait_cycles = 0;
    while (env.records.records.size() == 0 && wait_cycles < max_cycles - 4000) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles % 50000 == 0) $display("waiting for the result, cycle %0d", wait_cycles);
    end
    env.sb.check(env.records.records.size() == 1, "one acquisition record");
    if (env.records.records.size() == 0) begin
      env.read(REG_STATUS, data);
      env.read(REG_RES_BASE + 12'(expected["link"] * 32), result);
      $display("no result after %0d cycles: STATUS 0x%0h, RES_STATE 0x%0h", wait_cycles, data,
               result);
      return;
    end
    rec = env.records.records[0];
    env.sb.check_eq(rec[0][63:56], 8'h41, "record type");
    env.sb.check_eq(rec[0][55:53], expected["link"], "record link");
    env.sb.check_eq(rec[0][50:48], expected["state"], "record state");
    env.sb.check_eq(rec[0][47:0], expected["cap_time"], "record capture timestamp");
    if (expected["state"] == 3) begin
      env.sb.check_eq(rec[1][63:32], expected["fcw"], "record carrier word");
      env.sb.check_eq(rec[1][31:24], expected["bin"], "record bin");
      env.sb.check_eq(rec[1][18:16], expected["ns"], "record Ns");
      env.sb.check_eq(rec[1][15:8], expected["segment"], "record segment");
      env.sb.check_eq(rec[2][32:8], expected["chips"], "record code phase chips");
      env.sb.check_eq(rec[2][7:0], expected["frac"], "record code phase fraction");
      env.sb.check_eq(rec[3][31:0], expected["metric"], "record metric");
      if (expected["signal"] != 0) begin
        longint error = longint'(rec[2][32:8]) - expected["true_chips"];
        env.sb.check(error >= -1 && error <= 1,
                     "detected phase within a chip of the injected phase");
      end
      if (expected["signal"] != 0 && expected.exists("true_phase256")) begin
        longint period = expected["length"] * 256;
        longint got = longint'(rec[2][32:8]) * 256 + longint'(rec[2][7:0]);
        longint diff = ((got - expected["true_phase256"]) % period + period + period / 2) % period
            - period / 2;
        $display(
            "refined phase %0.4f chips, injected %0.4f chips, error %0.4f chips, offset %0d in the model",
            real'(got) / 256.0, real'(expected["true_phase256"]) / 256.0, real'(diff) / 256.0,
            expected["offset"]);
        if (expected.exists("phase_tol256"))
          env.sb.check(
              diff >= -expected["phase_tol256"] && diff <= expected["phase_tol256"], $sformatf(
              "refined phase within %0d/256 chip of the injected phase", expected["phase_tol256"]));
      end
    end
    // Result registers, interrupts and ownership errors
    res_base = 32'h400 + 32'(expected["link"] * 32);
    env.read(12'(res_base), data);
    env.sb.check_eq(data[2:0], expected["state"], "RES_STATE");
    if (expected["state"] == 3) begin
      env.sb.check_eq(data[10:8], expected["ns"], "RES_STATE Ns");
      env.sb.check_eq(data[23:16], expected["segment"], "RES_STATE segment");
      env.read(12'(res_base + 4), data);
      env.sb.check_eq(data, expected["chips"], "RES_CHIPS");
      env.read(12'(res_base + 8), data);
      env.sb.check_eq(data, expected["frac"], "RES_FRAC");
      env.read(12'(res_base + 12), data);
      env.sb.check_eq(data, expected["fcw"], "RES_FCW");
      env.read(12'(res_base + 16), data);
      env.sb.check_eq(data, expected["bin"], "RES_BIN");
    end
    env.read(12'(res_base + 20), data);
    env.sb.check_eq(data, expected["cap_time"], "RES_TIME_LO");
    env.read(12'(res_base + 28), data);
    env.sb.check_eq(data, rec[3][63:32], "RES_CYCLES equals the record");
    $display("result: state %0d, %0d cycles for %0d cells (%0d false alarms in the model)",
             rec[0][50:48], data, expected["cells"], expected["false_alarms"]);
    if (expected.exists("cycle_limit")) begin
      $display("search rate: %0d cycles for %0d cells, limit %0d", data, expected["cells"],
               expected["cycle_limit"]);
      env.sb.check(data <= expected["cycle_limit"], "search cycles within 64,000 per bin");
    end
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, "BANK_ERROR zero after the search");
    env.read(REG_IRQ_STATUS, data);
    env.sb.check(data[expected["state"]==3?0 : 1], "done interrupt pending");
    env.sb.check(vif.irq, "irq high");
    env.read(REG_STATUS, data);
    env.sb.check_eq(data[7:0], 0, "no job queued or active after the result");
  endtask

  // Reset alone during a search, a register access in the first cycle after it, then a new job
  task automatic test_acq_reset();
    longint expected[string];
    bit [31:0] result, state, status, data;
    bit [1:0] resp;
    longint cycle, target;
    read_expected({cases, "/expected.txt"}, expected);
    if (!expected.exists("capture_end")) begin
      env.sb.check(0, "case files give the capture end");
      return;
    end
    load_case(expected);
    submit(result);
    env.sb.check_eq(result, 32'h101, "JOB_RESULT of the job to be interrupted");
    env.samples.gap_percent = 0;
    start_stream();

    // Wait until the capture is stored and the search frames stream
    while (env.sample_mon.accepted < expected["capture_end"]) @(posedge clk);
    target = $urandom_range(3 * expected["n"], expected["n"]);
    env.wait_cycles(int'(target));
    env.read(REG_RES_BASE + 12'(expected["link"] * 32), state);
    env.read(REG_STATUS, status);
    env.sb.check_eq(state[2:0], 2, "link active before the reset");
    env.sb.check(status[8] && status[expected["link"]], "job and engine busy before the reset");
    env.sb.check(env.records.records.size() == 0, "no record before the reset");
    $display("reset about %0d cycles after the capture end, STATUS 0x%0h", target, status);

    // Assert reset alone with every driver idle
    vif.rst_n <= 1'b0;
    env.samples.stop = 1;
    env.samples.beats.delete();
    env.wait_cycles($urandom_range(8, 2));
    env.samples.idle();
    env.axil.idle();
    env.axil.valid_delay_max = 0;
    env.axil.ready_delay_max = 0;

    // Read STATUS in the first cycle with rst_n high
    vif.rst_n <= 1'b1;
    env.regs.reset();
    env.sample_mon.requant = 0;
    fork
      env.axil.read(REG_STATUS, data, resp, cycle);
      begin
        @(posedge clk);
        env.sb.check(vif.arready, "arready in the first cycle after reset");
      end
    join
    env.sb.check_eq(data, 0, "STATUS right after reset");
    env.sb.check(resp == RESP_OKAY, "STATUS response right after reset");
    env.read(REG_RES_BASE + 12'(expected["link"] * 32), state);
    env.sb.check_eq(state, 0, "RES_STATE after reset");
    env.sb.check(env.records.records.size() == 0, "no record from the interrupted job");
    env.axil.valid_delay_max = 3;
    env.axil.ready_delay_max = 3;

    // Run the same job again to completion
    test_acq();
  endtask


  // Wait for the next record and return RES_CYCLES of the link
  task automatic wait_record(int count, int link, output bit [31:0] cycles);
    longint waited = 0;
    while (env.records.records.size() < count && waited < max_cycles) begin
      @(posedge clk);
      waited++;
      if (waited % 100000 == 0) $display("waiting for record %0d, cycle %0d", count, waited);
    end
    env.read(REG_RES_BASE + 12'(link * 32) + 28, cycles);
  endtask

  // Queue the stimulus of the case again, behind what is still queued
  task automatic queue_stream();
    int fd;
    bit [15:0] tdata;
    bit [3:0] tuser;
    bit tlast;
    fd = $fopen({cases, "/stream.hex"}, "r");
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", cases, "/stream.hex"});
      return;
    end
    while ($fscanf(fd, "%h %h %h", tdata, tuser, tlast) == 3) begin
      beat_t beat;
      beat.tdata = tdata;
      beat.tuser = tuser;
      beat.tlast = tlast;
      env.samples.beats.push_back(beat);
    end
    $fclose(fd);
  endtask

  // Search rate of a folded job: a job of one bin and one of more bins on the same stimulus, whose
  // difference is the steady cycles per bin, against the specification's (2KP + 2S)*N or (2KP + 3S)*N
  task automatic test_acq_rate_fold();
    longint expected[string];
    bit [31:0] result, first, more;
    int more_bins;
    longint steady, limit;
    string replica;
    if (!$value$plusargs("more_bins=%d", more_bins)) more_bins = 2;
    read_expected({cases, "/expected.txt"}, expected);
    if (!expected.exists("bin_cycles")) begin
      env.sb.check(0, "case files give the cycles per bin of the specification");
      return;
    end
    env.sb.check_eq(expected["reason"], 0, "rate job legal in the model");
    load_case(expected);
    env.write(REG_IRQ_ENABLE, 32'h47);
    submit(result);
    env.sb.check_eq(result, 32'h101, "JOB_RESULT of the one-bin job");
    env.samples.gap_percent = 0;
    start_stream();
    wait_record(1, expected["link"], first);
    env.sb.check(env.records.records.size() == 1, "record of the one-bin job");
    if (env.records.records.size() != 1) return;
    env.sb.check_eq(env.records.records[0][0][50:48], expected["state"], "one-bin job state");
    wait_stream_idle();

    // Same job with more bins on the same stimulus
    env.write(REG_JOB_BINS, more_bins);
    submit(result);
    env.sb.check_eq(result, 32'h101, "JOB_RESULT of the longer job");
    queue_stream();
    start_stream();
    wait_record(2, expected["link"], more);
    env.sb.check(env.records.records.size() == 2, "record of the longer job");
    if (env.records.records.size() != 2) return;
    env.sb.check_eq(env.records.records[1][0][50:48], expected["state"], "longer job state");

    steady = (longint'(more) - longint'(first)) / (more_bins - 1);
    limit = expected["bin_cycles"] + expected["bin_cycles"] / 50;
    $display("search rate at P %0d: one-bin job %0d cycles (%0d after the capture of %0d samples)",
             1 << expected["log2p"], first, longint'(first) - expected["capture_len"],
             expected["capture_len"]);
    $display("search rate at P %0d: %0d-bin job %0d cycles, steady %0d cycles per bin", 1 << expected["log2p"],
             more_bins, more, steady);
    replica = expected["kept"] != 0 ? "kept" : "recomputed";
    $display("search rate at P %0d: specification %0d cycles per bin (S %0d, replica %s)",
             1 << expected["log2p"], expected["bin_cycles"], expected["steps"], replica);
    $display("search rate at P %0d: %0d chips covered per bin, %0.3f chips per cycle",
             1 << expected["log2p"], expected["bin_chips"],
             real'(expected["bin_chips"]) / real'(steady));
    env.sb.check(steady >= expected["bin_cycles"] && steady <= limit, $sformatf(
                 "steady bin of %0d cycles within 2 %% above the specification's %0d", steady,
                 expected["bin_cycles"]));
    if (expected["log2p"] == 0) begin
      env.sb.check(steady <= 64000, "steady bin within the 64,000-cycle target at P = 1");
      env.sb.check(longint'(first) - expected["capture_len"] <= 64000,
                   "one-bin job within the 64,000-cycle target at P = 1 after the capture");
    end
    env.read(REG_BANK_ERROR, result);
    env.sb.check_eq(result, 0, "BANK_ERROR zero after the rate jobs");
  endtask

  // Abort in the search of the first slot, then the same job again for the next slot, against the model
  task automatic test_acq_abort_resume();
    longint expected[string];
    bit [31:0] result, data;
    read_expected({cases, "/expected.txt"}, expected);
    if (!expected.exists("abort_at")) begin
      env.sb.check(0, "case files give the abort time");
      return;
    end
    load_case(expected);
    env.write(REG_IRQ_ENABLE, 32'h47);
    submit(result);
    env.sb.check_eq(result, 32'h101, "JOB_RESULT of the job to be aborted");
    env.samples.gap_percent = 0;
    start_stream();
    while (env.sample_mon.accepted < expected["first_capture_end"]) @(posedge clk);
    env.wait_cycles(int'(expected["abort_at"]));
    env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
    env.sb.check_eq(data[2:0], 2, "link active in the search before the abort");
    env.sb.check(env.records.records.size() == 0, "no record before the abort");
    $display("abort %0d cycles after the first capture end", expected["abort_at"]);
    env.write(REG_JOB_CMD, 32'h2 | ((expected["link"] & 7) << 4));
    wait_record(1, expected["link"], data);
    env.sb.check(env.records.records.size() == 1, "record of the aborted job");
    if (env.records.records.size() != 1) return;
    env.sb.check_eq(env.records.records[0][0][50:48], 5, "record state aborted");
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, "BANK_ERROR zero after the abort");
    env.sb.check(env.sample_mon.accepted < expected["cap_time"], $sformatf(
                 "abort ended at sample %0d, before the next slot at %0d", env.sample_mon.accepted,
                 expected["cap_time"]));
    env.records.records.delete();
    env.write(REG_IRQ_STATUS, 32'hFF);

    // The same registers again; the window moves by the time since the reference time
    load_job();
    submit(result);
    env.sb.check_eq(result, 32'h101, "JOB_RESULT of the resubmitted job");
    check_acq(expected);
  endtask

  `include "xt_tb_excise.svh"

  initial begin
    vif.rst_n = 1'b0;
    vif.time_strobe = 1'b0;
    vif.meas_tready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    void'($urandom(seed));
    env = new(vif, test_name);
    env.start();
    $display("test %s, seed %0d", test_name, seed);
    apply_reset(10);
    env.wait_cycles(2);
    case (test_name)
      "reg_reset": test_reg_reset();
      "reg_access": test_reg_access(1500);
      "reg_slverr": test_reg_slverr(200);
      "axil_backpressure": test_axil_backpressure(400);
      "sample_time": test_sample_time(6);
      "sat_count": test_sat_count(8);
      "reset_mid_traffic": test_reset_mid_traffic(6);
      "first_cycle": test_first_cycle(6);
      "irq_idle": test_irq_idle(20);
      "job_reject": test_job_reject();
      "meas_backpressure": test_meas_backpressure(30);
      "acq": test_acq();
      "acq_reset": test_acq_reset();
      "acq_rate_fold": test_acq_rate_fold();
      "acq_abort_resume": test_acq_abort_resume();
      "exc": test_exc();
      "exc_interrupt": test_exc_interrupt();
      "exc_capture_interrupt": test_exc_capture_interrupt();
      "exc_slot_drop": test_exc_slot_drop();
      "exc_rate": test_exc_rate();
      default: env.sb.check(0, {"unknown test ", test_name});
    endcase
    env.wait_cycles(10);
    env.sb.report();
    $finish;
  end
endmodule
