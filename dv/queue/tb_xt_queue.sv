// Job queue testbench
module tb_xt_queue;
  import xt_tb_pkg::*;
  import xt_queue_pkg::*;

  localparam int IRQ_DONE = 0;
  localparam int IRQ_NOT_FOUND = 1;
  localparam int IRQ_ABORTED = 2;
  localparam int IRQ_REJECTED = 3;
  localparam int IRQ_CAPTURE_DROP = 7;

  `include "xt_tb_dut.svh"

  typedef struct {
    longint cap_time;
    longint state;
    longint chips;
    longint frac;
    longint bin;
    longint fcw;
    longint segment;
    longint ns;
    longint metric;
    longint cells;
  } expect_t;

  typedef struct {
    int bin;
    int step;
  } cell_t;

  typedef struct {
    longint start;
    int link;
    int length;
  } slot_t;

  xt_env env;
  string test_name;
  string cases;
  int seed;
  longint max_cycles;
  string perturb;

  longint fields[string];
  expect_t expected[int][$];
  cell_t grid[int][$];
  slot_t slots[$];
  beat_t stream[$];
  int fed;

  // Watchdog on the awaited event
  longint wd_deadline = -1;
  string wd_what;

  // Sample count and cycle for the sequencer monitor
  always @(posedge clk) begin
    cycle_now = vif.cycle;
    if (!vif.rst_n) samples_now = 0;
    else if (vif.sample_tvalid && vif.sample_tready) samples_now++;
  end

  // Fail with a clear message when an awaited event does not come
  always @(posedge clk) begin
    if (wd_deadline >= 0 && vif.cycle > wd_deadline) begin
      $display("[cycle %0d] TEST FAILED: watchdog: no %s within the bound", vif.cycle, wd_what);
      dump_events();
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 1500000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles in total", max_cycles);
    dump_events();
    $finish;
  end

  task automatic arm_watchdog(longint bound, string what);
    wd_deadline = vif.cycle + bound;
    wd_what = $sformatf("%s (bound %0d cycles)", what, bound);
  endtask

  task automatic disarm_watchdog();
    wd_deadline = -1;
  endtask

  // Read the case files
  function automatic bit read_fields(string path);
    int fd = $fopen(path, "r");
    string key;
    longint value;
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", path});
      return 0;
    end
    while ($fscanf(fd, "%s %d", key, value) == 2) fields[key] = value;
    $fclose(fd);
    return 1;
  endfunction

  function automatic longint field(string key);
    if (!fields.exists(key)) begin
      env.sb.check(0, {"case field missing: ", key});
      return 0;
    end
    return fields[key];
  endfunction

  function automatic void read_case();
    int fd;
    expect_t e;
    cell_t c;
    slot_t s;
    bit [15:0] tdata;
    bit [3:0] tuser;
    bit tlast;
    if (!read_fields({cases, "/case.txt"})) return;
    for (int j = 0; j < field("jobs"); j++) begin
      fd = $fopen($sformatf("%s/expect_%0d.txt", cases, j), "r");
      while ($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d",
          e.cap_time,
          e.state,
          e.chips,
          e.frac,
          e.bin,
          e.fcw,
          e.segment,
          e.ns,
          e.metric,
          e.cells
      ) == 10)
      expected[j].push_back(e);
      $fclose(fd);
      fd = $fopen($sformatf("%s/grid_%0d.txt", cases, j), "r");
      while ($fscanf(fd, "%d %d", c.bin, c.step) == 2) grid[j].push_back(c);
      $fclose(fd);
    end
    fd = $fopen({cases, "/slots.txt"}, "r");
    while ($fscanf(fd, "%d %d %d", s.start, s.link, s.length) == 3) slots.push_back(s);
    $fclose(fd);
    fd = $fopen({cases, "/stream.hex"}, "r");
    while ($fscanf(
        fd, "%h %h %h", tdata, tuser, tlast
    ) == 3) begin
      beat_t beat;
      beat.tdata = tdata;
      beat.tuser = tuser;
      beat.tlast = tlast;
      stream.push_back(beat);
    end
    $fclose(fd);
    $display("case: %0d jobs, %0d beats, %0d slots", field("jobs"), stream.size(), slots.size());
  endfunction

  // Drive the stream up to a beat index
  task automatic feed_to(longint limit);
    if (limit > stream.size()) limit = stream.size();
    while (fed < limit) begin
      env.samples.beats.push_back(stream[fed]);
      fed++;
    end
  endtask

  task automatic wait_samples(longint count, longint bound, string what);
    arm_watchdog(bound, what);
    while (samples_now < count) @(posedge clk);
    disarm_watchdog();
  endtask

  task automatic wait_records(int count, longint bound, string what);
    arm_watchdog(bound, what);
    while (env.records.records.size() < count) @(posedge clk);
    disarm_watchdog();
    env.wait_cycles(2);
  endtask

  task automatic wait_event(event_e kind, int link, int count, longint bound, string what);
    arm_watchdog(bound, what);
    while (count_events(kind, link) < count) @(posedge clk);
    disarm_watchdog();
  endtask

  // Program the registers of one job and submit it
  task automatic program_job(int index);
    int fd;
    bit [31:0] addr, data;
    fd = $fopen($sformatf("%s/job_%0d.txt", cases, index), "r");
    if (fd == 0) begin
      env.sb.check(0, $sformatf("cannot open job %0d", index));
      return;
    end
    while ($fscanf(fd, "%h %h", addr, data) == 2) env.write(12'(addr), data);
    $fclose(fd);
  endtask

  task automatic submit(output bit [31:0] result);
    env.write(REG_JOB_CMD, 32'h1);
    env.read(REG_JOB_RESULT, result);
  endtask

  task automatic submit_job(int index);
    bit [31:0] result;
    program_job(index);
    submit(result);
    env.sb.check_eq(result, 32'h101, $sformatf("JOB_RESULT of job %0d accepted", index));
  endtask

  task automatic abort_link(int link);
    env.write(REG_JOB_CMD, 32'h2 | ((link & 7) << 4));
  endtask

  function automatic int job_of_link(int link);
    for (int j = 0; j < field("jobs"); j++) if (field($sformatf("link_%0d", j)) == link) return j;
    return -1;
  endfunction

  // Start of the activation that captured at cap_time
  function automatic longint start_cycle_of(longint cap_time, int link);
    for (int i = events.size() - 1; i >= 0; i--)
    if (events[i].kind == EV_START && events[i].link == link && events[i].value == cap_time)
      return events[i].cycle;
    return -1;
  endfunction

  function automatic longint result_cycle_of(int link, int nth);
    int seen = 0;
    foreach (events[i])
    if (events[i].kind == EV_RESULT && events[i].link == link) begin
      if (seen == nth) return events[i].cycle;
      seen++;
    end
    return -1;
  endfunction

  // Check one record, the result registers and the interrupt against the job's expectation
  task automatic check_record(int job, bit [63:0] rec[4], int state, string tag);
    bit [31:0] data;
    int link = int'(field($sformatf("link_%0d", job)));
    bit [11:0] base = REG_RES_BASE + 12'(link * 32);
    longint cap_time = rec[0][47:0];
    expect_t e;
    bit found = 0;
    longint start, finish;
    int irq_bit;

    if (perturb == "state") state = (state == 3) ? 4 : 3;
    env.sb.check_eq(rec[0][63:56], 8'h41, {tag, " record type"});
    env.sb.check_eq(rec[0][55:53], link, {tag, " record link"});
    env.sb.check_eq(rec[0][50:48], state, {tag, " record state"});
    env.sb.check_eq({rec[0][52:51], rec[1][23:19], rec[2][63:33]}, 0, {tag, " unnamed record bits"
                    });
    if (state == 3 || state == 4) begin
      foreach (expected[job][i]) begin
        if (expected[job][i].cap_time == cap_time || expected[job][i].cap_time < 0) begin
          e = expected[job][i];
          found = 1;
        end
      end
      env.sb.check(found, $sformatf(
                   "%s capture at %0d is a slot the model has an outcome for", tag, cap_time));
      if (found) env.sb.check_eq(state, e.state, {tag, " expected state of the model"});
    end
    if (state == 3 && found) begin
      env.sb.check_eq(rec[1][63:32], e.fcw, {tag, " record carrier word"});
      env.sb.check_eq(rec[1][31:24], e.bin, {tag, " record bin"});
      env.sb.check_eq(rec[1][18:16], e.ns, {tag, " record Ns"});
      env.sb.check_eq(rec[1][15:8], e.segment, {tag, " record segment"});
      env.sb.check_eq(rec[2][32:8], e.chips, {tag, " record code phase chips"});
      env.sb.check_eq(rec[2][7:0], e.frac, {tag, " record code phase fraction"});
      env.sb.check_eq(rec[3][31:0], e.metric, {tag, " record metric"});
    end else begin
      env.sb.check_eq({rec[1][63:24], rec[1][18:8], rec[2][32:0], rec[3][31:0]}, 0, {
                      tag, " detection fields zero without a detection"});
    end

    // Cycles from the capture start to the result
    if (cap_time != 0 || state != 5) begin
      start  = start_cycle_of(cap_time, link);
      finish = result_cycle_of(link, count_events(EV_RESULT, link) - 1);
      env.sb.check(start >= 0, $sformatf("%s capture start seen at the sequencer", tag));
      env.sb.check(rec[3][63:32] >= finish - start - 1 && rec[3][63:32] <= finish - start + 1,
                   $sformatf(
                   "%s record cycles %0d against %0d from capture start to result",
                   tag,
                   rec[3][63:32],
                   finish - start
                   ));
    end else begin
      env.sb.check_eq(rec[3][63:32], 0, {tag, " record cycles zero for a job that never started"});
    end

    // Result registers
    env.read(base, data);
    env.sb.check_eq(data[2:0], state, {tag, " RES_STATE"});
    env.sb.check_eq(data[10:8], rec[1][18:16], {tag, " RES_STATE Ns equals the record"});
    env.sb.check_eq(data[23:16], rec[1][15:8], {tag, " RES_STATE segment equals the record"});
    env.read(base + 4, data);
    env.sb.check_eq(data, rec[2][32:8], {tag, " RES_CHIPS equals the record"});
    env.read(base + 8, data);
    env.sb.check_eq(data, rec[2][7:0], {tag, " RES_FRAC equals the record"});
    env.read(base + 12, data);
    env.sb.check_eq(data, rec[1][63:32], {tag, " RES_FCW equals the record"});
    env.read(base + 16, data);
    env.sb.check_eq(data, rec[1][31:24], {tag, " RES_BIN equals the record"});
    env.read(base + 20, data);
    env.sb.check_eq(data, cap_time[31:0], {tag, " RES_TIME_LO equals the record"});
    env.read(base + 24, data);
    env.sb.check_eq(data, cap_time[47:32], {tag, " RES_TIME_HI equals the record"});
    env.read(base + 28, data);
    env.sb.check_eq(data, rec[3][63:32], {tag, " RES_CYCLES equals the record"});

    // Interrupt of the outcome, then clear it
    irq_bit = (state == 3) ? IRQ_DONE : (state == 4) ? IRQ_NOT_FOUND : IRQ_ABORTED;
    env.read(REG_IRQ_STATUS, data);
    env.sb.check_eq(data & 32'h07, 1 << irq_bit, {tag, " IRQ_STATUS outcome bit"});
    env.sb.check(vif.irq === 1'b1, {tag, " irq high with the outcome pending"});
    env.write(REG_IRQ_STATUS, 32'h07);
    env.wait_cycles(2);
    env.read(REG_IRQ_STATUS, data);
    env.sb.check_eq(data & 32'h07, 0, {tag, " outcome bit cleared"});
    env.sb.check(vif.irq === ((data & 32'hFF & env.regs.read(REG_IRQ_ENABLE)) != 0), {
                 tag, " irq follows IRQ_STATUS and IRQ_ENABLE"});
    $display("[cycle %0d] %s: link %0d state %0d capture at %0d, %0d cycles, chips %0d", vif.cycle,
             tag, link, rec[0][50:48], cap_time, rec[3][63:32], rec[2][32:8]);
  endtask

  // First slot of a link that starts at or after a sample time
  function automatic longint next_slot(int link, longint from, int min_length);
    foreach (slots[i])
    if (slots[i].link == link && slots[i].start >= from && slots[i].length >= min_length)
      return slots[i].start;
    return -1;
  endfunction

  // Each capture starts at the first slot of the armed link after arming
  task automatic check_captures(int min_length);
    seq_event_t arm;
    bit armed = 0;
    foreach (events[i]) begin
      if (events[i].kind == EV_ARM) begin
        arm   = events[i];
        armed = 1;
        env.sb.check(events[i].flag, $sformatf(
                     "every bank owner none before arming link %0d", events[i].link));
      end
      if (events[i].kind == EV_START) begin
        longint expected_start = next_slot(arm.link, arm.samples - 4, 1);
        env.sb.check(armed, "capture start after arming");
        env.sb.check(events[i].link == arm.link, "capture of the armed link");
        env.sb.check_eq(
            events[i].value, expected_start, $sformatf(
            "capture of link %0d armed at sample %0d starts at its next slot", arm.link, arm.samples
            ));
      end
    end
  endtask

  // Cells of each activation of a link from the first event at or after index from
  task automatic collect_activations(int link, int from, ref cell_t runs[$][$],
                                     ref longint offsets[$][$], ref longint starts[$]);
    bit ignoring = 0;
    foreach (events[i]) begin
      if (i < from) continue;
      if (events[i].link != link) continue;
      case (events[i].kind)
        EV_START: begin
          cell_t none[$];
          longint no_offsets[$];
          ignoring = 0;
          runs.push_back(none);
          offsets.push_back(no_offsets);
          starts.push_back(events[i].cycle);
        end
        // A false alarm visits its cell when the verification ends
        EV_VDONE: begin
          ignoring = 0;
          if (offsets.size() > 0 && offsets[offsets.size()-1].size() > 0)
            offsets[offsets.size()-1][offsets[offsets.size()-1].size()-1] =
                events[i].cycle - starts[starts.size()-1];
        end
        EV_CELL: begin
          cell_t c;
          c.bin  = events[i].bin;
          c.step = events[i].step;
          // Results after a candidate and before its verification ends are ignored
          if (ignoring) continue;
          if (events[i].flag) ignoring = 1;
          if (runs.size() > 0) begin
            runs[runs.size()-1].push_back(c);
            offsets[offsets.size()-1].push_back(events[i].cycle - starts[starts.size()-1]);
          end
        end
        default:  ;
      endcase
    end
  endtask

  // Every cell of the pass visited exactly once across the activations, in order
  task automatic check_pass(int job, int link, int from, longint budget, int expect_runs,
                            string tag);
    cell_t runs[$][$];
    longint offsets[$][$];
    longint starts[$];
    cell_t visited[$];
    int counts[string];
    int margin = 1 << 30;
    collect_activations(link, from, runs, offsets, starts);
    // A run keeps its cells up to the cell at which the next run resumes
    for (int a = 0; a < runs.size(); a++) begin
      int keep = runs[a].size();
      if (a + 1 < runs.size() && runs[a+1].size() > 0) begin
        for (int c = 0; c < runs[a].size(); c++)
        if (runs[a][c].bin == runs[a+1][0].bin && runs[a][c].step == runs[a+1][0].step) begin
          keep = c;
          break;
        end
      end
      env.sb.check(keep >= 1, $sformatf("%s activation %0d visits at least one cell", tag, a));
      for (int c = 0; c < keep; c++) visited.push_back(runs[a][c]);
      // The budget stops the run at the first visit at or after it
      if (budget != 0 && a + 1 < runs.size() && keep >= 1) begin
        longint last = offsets[a][keep-1];
        env.sb.check(last >= budget - 2, $sformatf(
                     "%s activation %0d stopped at cycle %0d, not before the budget %0d",
                     tag,
                     a,
                     last,
                     budget
                     ));
        for (int c = 0; c + 1 < keep; c++)
        env.sb.check(offsets[a][c] < budget + 2, $sformatf(
                     "%s activation %0d went on past the budget at cycle %0d", tag, a, offsets[a][c]
                     ));
        if (budget - last < margin && last - budget < margin)
          margin = (last > budget) ? int'(last - budget) : int'(budget - last);
      end
      $display("%s activation %0d: %0d cells reported, %0d kept", tag, a, runs[a].size(), keep);
    end
    if (perturb == "visits" && visited.size() > 0) visited.push_back(visited[0]);
    env.sb.check_eq(visited.size(), grid[job].size(), {tag, " cells visited in the pass"});
    foreach (visited[i]) counts[$sformatf("%0d_%0d", visited[i].bin, visited[i].step)]++;
    foreach (grid[job][i]) begin
      string key = $sformatf("%0d_%0d", grid[job][i].bin, grid[job][i].step);
      env.sb.check(
          counts.exists(key) && counts[key] == 1, $sformatf(
          "%s cell bin %0d step %0d visited exactly once", tag, grid[job][i].bin, grid[job][i].step
          ));
      if (i < visited.size())
        env.sb.check(visited[i].bin == grid[job][i].bin && visited[i].step == grid[job][i].step,
                     $sformatf("%s cell %0d in search order", tag, i));
    end
    if (expect_runs > 0)
      env.sb.check_eq(runs.size(), expect_runs, {tag, " activations of the pass"});
    else env.sb.check(runs.size() >= 2, {tag, " pass split over at least two activations"});
    $display("%s: %0d activations, %0d cells visited", tag, runs.size(), visited.size());
  endtask

  // Registers that must be clear after a test
  task automatic check_clean_end(int capture_drops);
    bit [31:0] data;
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, "BANK_ERROR zero");
    env.read(REG_RECORD_DROPS, data);
    env.sb.check_eq(data, 0, "RECORD_DROPS zero");
    env.read(REG_CAPTURE_DROPS, data);
    env.sb.check_eq(data, capture_drops, "CAPTURE_DROPS");
    env.read(REG_STATUS, data);
    env.sb.check_eq(data, 0, "STATUS idle at the end");
    env.sb.check_eq(owner_violations, 0, "no arming with a bank still owned");
  endtask

  `include "tb_xt_queue_tests.svh"

  initial begin
    vif.rst_n = 1'b0;
    vif.time_strobe = 1'b0;
    vif.meas_tready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "eight_links";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("perturb=%s", perturb)) perturb = "";
    void'($urandom(seed));
    env = new(vif, {"queue_", test_name});
    env.start();
    env.records.ready_percent = 60;
    env.samples.gap_percent   = 2;
    env.axil.valid_delay_max  = 2;
    env.axil.ready_delay_max  = 2;
    $display("queue test %s, seed %0d, cases %s", test_name, seed, cases);
    repeat (10) @(posedge clk);
    vif.rst_n <= 1'b1;
    env.wait_cycles(2);
    read_case();
    fork
      forever begin
        while (env.samples.beats.size() == 0) @(posedge clk);
        env.samples.run();
      end
    join_none
    case (test_name)
      "eight_links": test_eight_links();
      "budget_split": test_budget_split();
      "budget_abort": test_budget_abort();
      "capture_drop": test_capture_drop();
      "slot_end_search": test_slot_end_search();
      "abort_stages": test_abort_stages();
      "abort_candidate": test_abort_candidate();
      "abort_in_stop": test_abort_in_stop();
      "error_in_drain": test_error_in_drain();
      "abort_in_flight": test_abort_in_flight();
      "abort_at_emit": test_abort_at_emit();
      "abort_two_at_end": test_abort_two_at_end();
      "abort_twice": test_abort_twice();
      "abort_after_park": test_abort_after_park();
      "abort_verify": test_abort_verify();
      "abort_first_bin": test_abort_first_bin();
      "bank_wait": test_bank_wait();
      "reject": test_reject();
      "reset_queue": test_reset_queue();
      default: env.sb.check(0, {"unknown test ", test_name});
    endcase
    $display("[cycle %0d] done, %0d sequencer events", vif.cycle, events.size());
    env.wait_cycles(10);
    env.sb.report();
    $finish;
  end
endmodule
