// End-to-end acquisition testbench
module tb_xt_acq;
  import xt_tb_pkg::*;

  localparam int IRQ_MASK = 32'h47;
  localparam int RATE_TARGET = 64000;

  `include "xt_tb_dut.svh"

xt_env env;
  string test_name;
  string cases;
  int seed;
  int rate_check;
  int sample_gap;
  longint max_cycles;
  longint job_limit;
  int accepted_jobs;
  longint job_cycles[$];
  longint job_bins[$];
  longint job_nth[$];
  longint job_capture[$];
  longint job_n[$];
  longint job_steps[$];
  longint capture_len;
  longint capture_cycles;
  longint slot_beats;
  longint slot_start_cycle;
  bit prev_active;
  bit prev_last;
  bit [2:0] prev_link;

  // Time the capture at the sample port: slot start to its last captured beat
  always @(posedge clk) begin
    if (vif.rst_n && vif.sample_tvalid && vif.sample_tready) begin
      if (vif.sample_tuser[3] && (!prev_active || prev_last || prev_link != vif.sample_tuser[2:0])) begin
        slot_beats = 0;
        slot_start_cycle = vif.cycle;
      end
      if (vif.sample_tuser[3]) begin
        slot_beats++;
        if (slot_beats == capture_len) capture_cycles = vif.cycle - slot_start_cycle + 1;
      end
      prev_active = vif.sample_tuser[3];
      prev_last   = vif.sample_tlast;
      prev_link   = vif.sample_tuser[2:0];
    end
  end

  // Stop a test that runs too long
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    if (!$value$plusargs("job_cycles=%d", job_limit)) job_limit = 400000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  // Read "key value" lines
  function automatic bit read_fields(string path, ref longint fields[string]);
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

  function automatic longint field(ref longint fields[string], input string key);
    if (!fields.exists(key)) begin
      env.sb.check(0, {"expected value missing: ", key});
      return 0;
    end
    return fields[key];
  endfunction

  // Load one job's beats into the sample driver
  function automatic int load_stream(string path);
    int fd = $fopen(path, "r");
    bit [15:0] tdata;
    bit [3:0] tuser;
    bit tlast;
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", path});
      return 0;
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
    return env.samples.beats.size();
  endfunction

  // Program the job registers and submit
  task automatic submit_job(int index, ref longint exp[string], output bit accepted);
    int fd;
    bit [31:0] addr, data;
    string path = $sformatf("%s/job_%0d.txt", cases, index);
    fd = $fopen(path, "r");
    accepted = 0;
    if (fd == 0) begin
      env.sb.check(0, {"cannot open ", path});
      return;
    end
    while ($fscanf(fd, "%h %h", addr, data) == 2) env.write(12'(addr), data);
    $fclose(fd);
    env.write(REG_JOB_CMD, 32'h1);
    env.read(REG_JOB_RESULT, data);
    if (field(exp, "reason") != 0) begin
      env.sb.check_eq(data, 32'h102 | (field(exp, "reason") << 4), "JOB_RESULT of a rejected job");
      return;
    end
    env.sb.check_eq(data, 32'h101, "JOB_RESULT accepted");
    accepted = (data == 32'h101);
  endtask

  // Wait for the next record while the stream runs
  task automatic wait_record(int count, int link, longint limit, output bit ok);
    longint waited = 0;
    bit [31:0] status, state, bank_error;
    ok = 0;
    while (env.records.records.size() < count && waited < limit) begin
      @(posedge clk);
      waited++;
      if (waited % 25000 == 0) begin
        env.read(REG_STATUS, status);
        env.read(12'(32'h400 + 32 * link), state);
        env.read(REG_BANK_ERROR, bank_error);
        $display(
            "[cycle %0d] waiting for the result: %0d cycles, STATUS 0x%0h, RES_STATE 0x%0h, BANK_ERROR 0x%0h, %0d beats left",
            vif.cycle, waited, status, state, bank_error, env.samples.beats.size());
      end
    end
    ok = env.records.records.size() >= count;
    env.sb.check(ok, $sformatf("acquisition record within %0d cycles", limit));
  endtask

  // Circular phase error in 1/256 chip
  function automatic longint phase_error(longint theta, longint truth, longint length);
    longint period = length * 256;
    longint e = (theta - truth) % period;
    if (e < 0) e += period;
    if (period - e < e) e = period - e;
    return e;
  endfunction

  // Check the record and the result registers of one job
  task automatic check_result(int index, ref longint exp[string], input bit [63:0] rec[4]);
    bit [31:0] data;
    bit [31:0] res_base = 32'h400 + 32'(field(exp, "link") * 32);
    longint state = field(exp, "state");
    longint theta;
    longint cycles = rec[3][63:32];
    string tag = $sformatf("job %0d", index);

    env.sb.check_eq(rec[0][63:56], 8'h41, {tag, " record type"});
    env.sb.check_eq(rec[0][55:53], field(exp, "link"), {tag, " record link"});
    env.sb.check_eq(rec[0][50:48], state, {tag, " record state"});
    env.sb.check_eq(rec[0][47:0], field(exp, "cap_time"), {tag, " record capture timestamp"});
    if (exp.exists("float_state"))
      env.sb.check_eq(rec[0][50:48], exp["float_state"], {
                      tag, " record state against the float model"});
    env.sb.check_eq({rec[0][52:51], rec[1][23:19], rec[2][47:45], rec[2][39:33]}, 0, {
                    tag, " unnamed record bits"});
    env.sb.check_eq(rec[2][63], exp.exists("exc_on") ? exp["exc_on"] : 0, {tag, " record cleaned"});
    env.sb.check_eq(rec[2][62:48], exp.exists("exc_zeroed") ? exp["exc_zeroed"] : 0, {
                    tag, " record largest zeroed count"});
    env.sb.check_eq(rec[2][44:40], exp.exists("exc_shift") ? exp["exc_shift"] : 0, {
                    tag, " record excision shift"});
    if (state == 3) begin
      env.sb.check_eq(rec[1][63:32], field(exp, "fcw"), {tag, " record carrier word"});
      env.sb.check_eq(rec[1][31:24], field(exp, "bin"), {tag, " record bin"});
      env.sb.check_eq(rec[1][18:16], field(exp, "ns"), {tag, " record Ns"});
      env.sb.check_eq(rec[1][15:8], field(exp, "segment"), {tag, " record segment"});
      env.sb.check_eq(rec[2][32:8], field(exp, "chips"), {tag, " record code phase chips"});
      env.sb.check_eq(rec[2][7:0], field(exp, "frac"), {tag, " record code phase fraction"});
      env.sb.check_eq(rec[3][31:0], field(exp, "metric"), {tag, " record metric"});
      if (field(exp, "signal") != 0) begin
        theta = longint'(rec[2][32:8]) * 256 + longint'(rec[2][7:0]);
        env.sb.check_eq(rec[1][31:24], field(exp, "true_bin"), {
                        tag, " detected bin is the injected bin"});
        env.sb.check(phase_error(theta, field(exp, "true_theta"), field(exp, "length")) <= field(
                     exp, "tolerance"), $sformatf(
                     "%s phase %0d/256 within %0d/256 of the injected %0d/256",
                     tag,
                     theta,
                     field(
                         exp, "tolerance"
                     ),
                     field(
                         exp, "true_theta"
                     )
                     ));
        $display("%s phase error against the injected phase: %0d/256 chip", tag, phase_error(
                 theta, field(exp, "true_theta"), field(exp, "length")));
      end
    end else begin
      env.sb.check_eq({rec[1][63:24], rec[1][18:8], rec[2][32:0], rec[3][31:0]}, 0, {
                      tag, " detection fields zero without a detection"});
    end

    // Result registers
    env.read(12'(res_base), data);
    env.sb.check_eq(data[2:0], state, {tag, " RES_STATE state"});
    env.sb.check_eq(data[10:8], rec[1][18:16], {tag, " RES_STATE Ns equals the record"});
    env.sb.check_eq(data[23:16], rec[1][15:8], {tag, " RES_STATE segment equals the record"});
    env.read(12'(res_base + 4), data);
    env.sb.check_eq(data, rec[2][32:8], {tag, " RES_CHIPS equals the record"});
    env.read(12'(res_base + 8), data);
    env.sb.check_eq(data, rec[2][7:0], {tag, " RES_FRAC equals the record"});
    env.read(12'(res_base + 12), data);
    env.sb.check_eq(data, rec[1][63:32], {tag, " RES_FCW equals the record"});
    env.read(12'(res_base + 16), data);
    env.sb.check_eq(data, rec[1][31:24], {tag, " RES_BIN equals the record"});
    env.read(12'(res_base + 20), data);
    env.sb.check_eq(data, field(exp, "cap_time") & 32'hFFFF_FFFF, {tag, " RES_TIME_LO"});
    env.read(12'(res_base + 24), data);
    env.sb.check_eq(data, field(exp, "cap_time") >> 32, {tag, " RES_TIME_HI"});
    env.read(12'(res_base + 28), data);
    env.sb.check_eq(data, cycles, {tag, " RES_CYCLES equals the record"});

    // Interrupts, ownership errors and status
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, {tag, " BANK_ERROR zero"});
    env.read(REG_IRQ_STATUS, data);
    env.sb.check_eq(data & IRQ_MASK, (state == 3) ? 1 : (state == 4) ? 2 : 4, {tag, " IRQ_STATUS"});
    env.sb.check(vif.irq === 1'b1, {tag, " irq high after the result"});
    env.read(REG_STATUS, data);
    env.sb.check_eq(data[7:0], 0, {tag, " no job queued or active after the result"});
    env.write(REG_IRQ_STATUS, 32'hFF);
    env.wait_cycles(2);
    env.sb.check(vif.irq === 1'b0, {tag, " irq low after clearing"});

    $display(
        "%s result: state %0d (model %0d), %0d cycles from activation, %0d cells over %0d bins",
        tag, rec[0][50:48], state, cycles, field(exp, "cells"), field(exp, "bins"));
    $display("%s model: %0d detection candidates, %0d false alarms; cycles per visited bin %0d",
             tag, field(exp, "candidates"), field(exp, "false_alarms"), cycles / ((field(
             exp, "cells") + field(exp, "steps") - 1) / field(exp, "steps")));
  endtask

  // Run one job from submission to its checked result
  task automatic run_job(int index);
    longint exp[string];
    bit accepted;
    bit ok;
    int beats;
    bit [63:0] rec[4];
    longint start_cycle;
    if (!read_fields($sformatf("%s/expect_%0d.txt", cases, index), exp)) return;
    $display("[cycle %0d] job %0d: link %0d, expected state %0d after %0d cells", vif.cycle, index,
             field(exp, "link"), field(exp, "state"), field(exp, "cells"));
    submit_job(index, exp, accepted);
    if (!accepted) return;
    accepted_jobs++;
    env.sb.check(vif.irq === 1'b0, "irq low while the job is queued");
    capture_len = 4 * field(exp, "n");
    capture_cycles = 0;
    beats = load_stream($sformatf("%s/stream_%0d.hex", cases, index));
    $display("[cycle %0d] job %0d accepted, driving %0d beats", vif.cycle, index, beats);
    start_cycle = vif.cycle;
    fork
      env.samples.run();
    join_none
    wait_record(index + 1, int'(field(exp, "link")), job_limit, ok);
    if (!ok) return;
    $display("[cycle %0d] job %0d record after %0d cycles", vif.cycle, index,
             vif.cycle - start_cycle);
    while (env.samples.beats.size() != 0) @(posedge clk);
    env.wait_cycles(4);
    rec = env.records.records[index];
    check_result(index, exp, rec);

    // Report the test plan points of this job
    foreach (exp[key]) begin
      if (key.len() > 6 && key.substr(0, 5) == "cover_" && exp[key] != 0)
        $display("COVER %s", key.substr(6, key.len() - 1));
    end
    job_cycles.push_back(rec[3][63:32]);
    job_bins.push_back(field(exp, "bins"));
    job_capture.push_back(capture_cycles);
    job_n.push_back(field(exp, "n"));
    job_steps.push_back(field(exp, "steps"));
    $display(
        "%s capture of %0d samples took %0d cycles; %0d cycles from the capture end to the result",
        $sformatf("job %0d", index), capture_len, capture_cycles,
        longint'(rec[3][63:32]) - capture_cycles);
  endtask

  // Excision cycles that cannot hide behind the capture: frames 1 and 2, the last scan, the
  // inverse frames and the last pack pass, then the kept replica frames that wait for the last
  // pack write, with 64 cycles of command and write latency per frame or pass
  function automatic longint excision_bound(longint n, int log2k, longint steps);
    longint k = longint'(1) << log2k;
    longint log2m = $clog2(2 * n);
    return (5 * k + 5 + steps) * n + 12 * log2m + 64 * (5 * k + 2 + steps);
  endfunction

  // Search rate from a one-bin job and a several-bin job
  task automatic check_rate();
    longint first, steady, mean11;
    longint first_on, steady_on;
    longint bound;
    if (job_cycles.size() == 4) begin
      // Jobs 0 and 1 without excision, 2 and 3 the same jobs with it
      first = job_cycles[0] - job_capture[0];
      steady = ((job_cycles[1] - job_capture[1]) - first) / (job_bins[1] - job_bins[0]);
      first_on = job_cycles[2] - job_capture[2];
      steady_on = ((job_cycles[3] - job_capture[3]) - first_on) / (job_bins[3] - job_bins[2]);
      $display(
          "search rate without excision: one-bin job %0d cycles from the capture end, steady state %0d cycles per bin, target %0d",
          first, steady, RATE_TARGET);
      $display(
          "search rate with excision: one-bin job %0d cycles from the capture end, steady state %0d cycles per bin, mean over 11 bins %0d",
          first_on, steady_on, (first_on + 10 * steady_on) / 11);
      $display(
          "excision: %0d cycles added to the one-bin job after the capture end (%0d with the capture), %0d per later bin",
          first_on - first, job_cycles[2] - job_cycles[0], steady_on - steady);
      // The rate jobs capture 4N samples, so K = 1
      bound = excision_bound(job_n[2], 0, job_steps[2]);
      $display(
          "excision: %0d cycles added after the capture end, bound %0d (N %0d, K 1, %0d replica frames, sample gap %0d)",
          first_on - first, bound, job_n[2], job_steps[2], sample_gap);
      env.sb.check(first_on - first <= bound,
                   "excision cycles added after the capture end within the bound");
      env.sb.check(steady <= RATE_TARGET, "steady-state cycles per bin without excision within the target");
      env.sb.check(steady_on - steady <= 64 && steady - steady_on <= 64,
                   "excision adds nothing per later bin");
      return;
    end
    if (job_cycles.size() != 2) begin
      env.sb.check(0, "two rate jobs completed");
      return;
    end
    first  = job_cycles[0] - job_capture[0];
    steady = ((job_cycles[1] - job_capture[1]) - first) / (job_bins[1] - job_bins[0]);
    mean11 = (first + 10 * steady) / 11;
    $display(
        "search rate: one-bin job %0d cycles from the capture end (%0d with the %0d-cycle capture), steady state %0d cycles per bin, mean over 11 bins %0d, target %0d",
        first, job_cycles[0], job_capture[0], steady, mean11, RATE_TARGET);
    env.sb.check(steady <= RATE_TARGET, "steady-state cycles per bin within the target");
    env.sb.check(first <= RATE_TARGET, "one-bin job cycles from the capture end within the target");
    env.sb.check(mean11 <= RATE_TARGET, "mean cycles per bin over 11 bins within the target");
  endtask

  initial begin
    longint case_fields[string];
    int jobs;
    vif.rst_n = 1'b0;
    vif.time_strobe = 1'b0;
    vif.meas_tready = 1'b0;
    if (!$value$plusargs("case=%s", test_name)) test_name = "clean_smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("rate=%d", rate_check)) rate_check = 0;
    if (!$value$plusargs("sample_gap=%d", sample_gap)) sample_gap = 0;
    void'($urandom(seed));
    env = new(vif, {"acq_", test_name});
    env.start();
    env.records.ready_percent = 70;
    env.samples.gap_percent   = sample_gap;
    $display("acquisition test %s, seed %0d, cases %s", test_name, seed, cases);
    repeat (10) @(posedge clk);
    vif.rst_n <= 1'b1;
    env.wait_cycles(2);
    if (read_fields({cases, "/case.txt"}, case_fields)) begin
      jobs = int'(field(case_fields, "jobs"));
      env.write(REG_IRQ_ENABLE, IRQ_MASK);
      for (int j = 0; j < jobs; j++) run_job(j);
      env.sb.check_eq(env.records.records.size(), accepted_jobs, "one record per accepted job");
      if (rate_check != 0) check_rate();
    end
    $display("[cycle %0d] done", vif.cycle);
    env.wait_cycles(10);
    env.sb.report();
    $finish;
  end
endmodule
