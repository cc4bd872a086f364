// Excision tests of the top-level testbench

// The shared memory instance; the excision tests read nothing else below the ports
`define XT_TB_MEM dut.u_mem

localparam logic [11:0] REG_RES_EXCISE = 12'h500;

// Capture words as written through the ingress channel, lane bit and lane word address
bit [31:0] capture_shadow[bit [16:0]];

// Bank access errors forced at the sequencer's port
logic [5:0] forced_mem_error;

always @(posedge clk) begin
  int bank;
  if (vif.rst_n && `XT_TB_MEM.ch_req[0] && `XT_TB_MEM.ch_we[0] &&
      `XT_TB_MEM.ch_addr[15:0] < 16'h2000) begin
    // Keep only writes the bank owner lets through, like the banks themselves
    bank = 14 * `XT_TB_MEM.ch_addr[16] + `XT_TB_MEM.ch_addr[15:12];
    if (`XT_TB_MEM.bank_owner[3*bank+:3] == 3'd1)
      capture_shadow[`XT_TB_MEM.ch_addr[16:0]] = `XT_TB_MEM.ch_wdata[31:0];
  end
end

// Compare the cleaned capture word for word with the model
task automatic check_capture(ref longint expected[string]);
  int fd;
  int lane;
  bit [15:0] address;
  bit [31:0] word;
  int count = 0;
  int wrong = 0;
  fd = $fopen({cases, "/capture.hex"}, "r");
  if (fd == 0) begin
    env.sb.check(0, {"cannot open ", cases, "/capture.hex"});
    return;
  end
  while ($fscanf(fd, "%h %h %h", lane, address, word) == 3) begin
    bit [16:0] key = {lane[0], address};
    logic [31:0] got = capture_shadow.exists(key) ? capture_shadow[key] : 32'hXXXX_XXXX;
    count++;
    if (got !== word) begin
      wrong++;
      if (wrong <= 8)
        $display("capture word lane %0d address 0x%04h: expected %08h, got %08h", lane, address,
                 word, got);
    end
  end
  $fclose(fd);
  env.sb.check_eq(count, expected["exc_words"], "capture words read from the case");
  env.sb.check_eq(wrong, 0, $sformatf("cleaned capture words that differ from the model, of %0d",
                                      count));
  $display("cleaned capture: %0d words compared, %0d differ", count, wrong);
endtask

// Excision fields of RES_EXCISE and of the acquisition record
task automatic check_excision_result(ref longint expected[string], input bit [63:0] rec[4]);
  bit [31:0] data;
  env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
  $display("RES_EXCISE 0x%08h: on %0d, shift %0d, largest zeroed count %0d (model %0d, %0d, %0d)",
           data, data[0], data[12:8], data[30:16], expected["exc_on"], expected["exc_shift"],
           expected["exc_zeroed"]);
  env.sb.check_eq(data[0], expected["exc_on"], "RES_EXCISE cleaned");
  env.sb.check_eq(data[12:8], expected["exc_shift"], "RES_EXCISE shift");
  env.sb.check_eq(data[30:16], expected["exc_zeroed"], "RES_EXCISE largest zeroed count");
  env.sb.check_eq({data[31], data[15:13], data[7:1]}, 0, "RES_EXCISE unnamed bits");
  env.sb.check_eq(rec[2][63], expected["exc_on"], "record cleaned");
  env.sb.check_eq(rec[2][62:48], expected["exc_zeroed"], "record largest zeroed count");
  env.sb.check_eq(rec[2][44:40], expected["exc_shift"], "record shift");
endtask

// Acquisition with excision: the search results, the excision fields and the cleaned capture
task automatic test_exc();
  longint expected[string];
  capture_shadow.delete();
  test_acq();
  read_expected({cases, "/expected.txt"}, expected);
  if (!expected.exists("state") || expected["reason"] != 0) return;
  if (env.records.records.size() != 1) return;
  check_excision_result(expected, env.records.records[0]);
  if (expected["exc_words"] != 0) check_capture(expected);
  $display("excision: %0d activations in the model, result after %0d cells", expected["activations"],
           expected["cells"]);
endtask

// Abort, memory error or reset at a time after the capture end that falls in one excision pass
task automatic test_exc_interrupt();
  longint expected[string];
  string kind;
  int at;
  int port;
  bit [31:0] result, data;
  bit [63:0] rec[4];
  longint waited;
  if (!$value$plusargs("kind=%s", kind)) kind = "abort";
  if (!$value$plusargs("at=%d", at)) at = 0;
  if (!$value$plusargs("port=%d", port)) port = 2;
  read_expected({cases, "/expected.txt"}, expected);
  if (!expected.exists("capture_end")) return;
  capture_shadow.delete();
  load_case(expected);
  env.write(REG_IRQ_ENABLE, 32'h47);
  submit(result);
  env.sb.check_eq(result, 32'h101, "JOB_RESULT accepted");
  env.samples.gap_percent = 0;
  start_stream();

  // Wait for the chosen point of the excision
  while (env.sample_mon.accepted < expected["capture_end"] + (at < 0 ? at : 0)) @(posedge clk);
  if (at > 0) env.wait_cycles(at);
  env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
  env.sb.check_eq(data[2:0], 2, $sformatf("link active %0d cycles after the capture end", at));
  env.sb.check(env.records.records.size() == 0, "no record before the interruption");
  $display("%s %0d cycles after the capture end", kind, at);

  if (kind == "reset") begin
    vif.rst_n <= 1'b0;
    env.samples.stop = 1;
    env.samples.beats.delete();
    env.wait_cycles($urandom_range(8, 2));
    env.samples.idle();
    vif.rst_n <= 1'b1;
    env.regs.reset();
    env.sample_mon.requant = 0;
    env.wait_cycles(2);
    env.read(REG_STATUS, data);
    env.sb.check_eq(data, 0, "STATUS after the reset");
    env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
    env.sb.check_eq(data, 0, "RES_EXCISE after the reset");
    env.sb.check(env.records.records.size() == 0, "no record from the interrupted job");
    // The same job again from the start, checked against the model
    test_exc();
    return;
  end

  if (kind == "abort") env.write(REG_JOB_CMD, 32'h2 | ((expected["link"] & 7) << 4));
  else begin
    forced_mem_error = 6'(1 << port);
    force dut.mem_err_pulse = forced_mem_error;
    @(negedge clk);
    release dut.mem_err_pulse;
  end
  waited = 0;
  while (env.records.records.size() == 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  env.sb.check(env.records.records.size() == 1, "one record after the interruption");
  if (env.records.records.size() == 0) return;
  rec = env.records.records[0];
  env.sb.check_eq(rec[0][50:48], kind == "abort" ? 5 : 6, {"record state after ", kind});
  env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
  env.sb.check_eq(data[2:0], kind == "abort" ? 5 : 6, {"RES_STATE after ", kind});
  env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
  // The fields stay zero unless the pack pass had ended, and then they are the model's
  if (data[0]) begin
    $display("%s came after the last pack write", kind);
    env.sb.check_eq(data[12:8], expected["exc_shift"], "RES_EXCISE shift after the pack pass");
    env.sb.check_eq(data[30:16], expected["exc_zeroed"], "RES_EXCISE zeroed count after the pack pass");
  end else env.sb.check_eq(data, 0, {"RES_EXCISE after ", kind, " during excision"});
  env.sb.check_eq(rec[2][63], data[0], "record cleaned bit equals RES_EXCISE");
  env.sb.check_eq(rec[2][62:48], data[30:16], "record zeroed count equals RES_EXCISE");
  env.sb.check_eq(rec[2][44:40], data[12:8], "record shift equals RES_EXCISE");
  env.wait_cycles(200);
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[8:0], 0, {"no job and an idle engine after ", kind});
  if (kind == "abort") begin
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, "BANK_ERROR zero after the abort");
  end
endtask

// Owner codes of the capture banks and of the first frame buffer, lane 0 and lane 1
function automatic string bank_owners();
  return $sformatf(
      "owners: channel 1 banks %0d/%0d, channel 2 banks %0d/%0d, frame buffer (0, 0) %0d/%0d",
      `XT_TB_MEM.bank_owner[0+:3], `XT_TB_MEM.bank_owner[42+:3], `XT_TB_MEM.bank_owner[3+:3],
      `XT_TB_MEM.bank_owner[45+:3], `XT_TB_MEM.bank_owner[6+:3], `XT_TB_MEM.bank_owner[48+:3]);
endfunction

// Cycles a sample takes on average at the driver's gap share, times ten
function automatic longint tenth_cycles(longint samples, int gap_percent);
  return samples * 1000 / (100 - gap_percent);
endfunction

// Wait for the first half of the first capture and for a number of samples after it, and log both
task automatic wait_after_half(input longint expected[string], input longint after_half,
                               input int gap, output longint half_cycle);
  longint start_cycle;
  longint half = expected["nk"] * 2;
  longint frames;
  $display("rate: %0d %% gaps, %0d.%0d cycles a sample on average", gap, tenth_cycles(1, gap) / 10,
           tenth_cycles(1, gap) % 10);

  // Estimate K forward frames of 2N points at two a cycle, N cycles apart, and the engine latency
  frames = (expected["nk"] / expected["n"] + 1) * expected["n"] + 6 * ($clog2(expected["n"]) + 1) - 3;
  $display("first half: %0d samples, about %0d cycles; frames 0 leave the engine about %0d cycles later",
           half, tenth_cycles(half, gap) / 10, frames);
  while (env.sample_mon.accepted <= expected["first_start"]) @(posedge clk);
  start_cycle = vif.cycle;
  while (env.sample_mon.accepted < expected["first_half"]) @(posedge clk);
  half_cycle = vif.cycle;
  $display("[cycle %0d] channel 1 complete at sample %0d, %0d cycles after the capture start; %s",
           vif.cycle, expected["first_half"] - 1, half_cycle - start_cycle, bank_owners());
  while (env.sample_mon.accepted < expected["first_half"] + after_half) @(posedge clk);
  $display("[cycle %0d] %0d samples after the first half, %0d cycles; %0d before cap_done; %s",
           vif.cycle, after_half, vif.cycle - half_cycle,
           tenth_cycles(expected["first_done"] - expected["first_half"] - after_half, gap) / 10,
           bank_owners());
  // Channel 2 belongs to the ingress port until cap_done, whatever the excision does
  env.sb.check_eq(`XT_TB_MEM.bank_owner[3+:3], 1, "channel 2 lane 0 bank owned by the ingress");
  env.sb.check_eq(`XT_TB_MEM.bank_owner[45+:3], 1, "channel 2 lane 1 bank owned by the ingress");
endtask

// Excision fields and the cleaned capture of the job that ends in the last record
task automatic check_exc_job(ref longint expected[string]);
  if (env.records.records.size() != 1) return;
  check_excision_result(expected, env.records.records[0]);
  if (expected["exc_words"] != 0) check_capture(expected);
  else env.sb.check(0, "the case gives the cleaned capture");
endtask

// A new job on the same link after the first slot, checked against the model's second activation
task automatic run_next_job(ref longint expected[string], input int sample_gap);
  bit [31:0] result;
  while (env.sample_mon.accepted < expected["first_end"]) @(posedge clk);
  env.samples.gap_percent = sample_gap;
  env.records.records.delete();
  capture_shadow.delete();
  env.write(REG_IRQ_STATUS, 32'h1FF);
  env.write(REG_BANK_ERROR, 32'h3E);
  load_job();
  submit(result);
  env.sb.check_eq(result, 32'h101, "JOB_RESULT of the next job accepted");
  env.sb.check(env.sample_mon.accepted < expected["next_start"], $sformatf(
               "next job submitted at sample %0d, before the next slot at %0d",
               env.sample_mon.accepted, expected["next_start"]));
  $display("[cycle %0d] next job submitted at sample %0d, next slot at sample %0d", vif.cycle,
           env.sample_mon.accepted, expected["next_start"]);
  check_acq(expected);
  check_exc_job(expected);
endtask

// Abort, memory error or reset after channel 1 is complete and before cap_done, then a new job
task automatic test_exc_capture_interrupt();
  longint expected[string];
  string kind;
  int after_half;
  int delay;
  int port;
  int sample_gap;
  int state;
  bit [31:0] result, data;
  bit [63:0] rec[4];
  longint half_cycle, act_cycle, waited;
  if (!$value$plusargs("kind=%s", kind)) kind = "abort";
  if (!$value$plusargs("after_half=%d", after_half)) after_half = 0;
  if (!$value$plusargs("delay=%d", delay)) delay = 0;
  if (!$value$plusargs("port=%d", port)) port = 2;
  if (!$value$plusargs("sample_gap=%d", sample_gap)) sample_gap = 92;
  read_expected({cases, "/expected.txt"}, expected);
  if (!expected.exists("next_start") || expected["next_start"] == 0 || expected["state"] == 0) begin
    env.sb.check(0, "case gives a second slot and a result");
    return;
  end
  env.sb.check(after_half >= 0 && expected["first_half"] + after_half < expected["first_done"],
               "the test acts between the first half and the end of the capture");
  load_case(expected);
  env.write(REG_IRQ_ENABLE, 32'h47);
  submit(result);
  env.sb.check_eq(result, 32'h101, "JOB_RESULT accepted");
  env.samples.gap_percent = sample_gap;
  start_stream();

  // Act during the second half of the capture
  wait_after_half(expected, after_half, sample_gap, half_cycle);
  env.wait_cycles(delay);
  env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
  env.sb.check_eq(data[2:0], 2, "link active before the interruption");
  env.sb.check(env.records.records.size() == 0, "no record before the interruption");
  act_cycle = vif.cycle;
  $display("[cycle %0d] %s %0d cycles after the first half", vif.cycle, kind,
           act_cycle - half_cycle);

  if (kind == "reset") begin
    vif.rst_n <= 1'b0;
    env.samples.stop = 1;
    env.samples.beats.delete();
    env.wait_cycles($urandom_range(8, 2));
    env.samples.idle();
    vif.rst_n <= 1'b1;
    env.regs.reset();
    env.sample_mon.requant = 0;
    env.wait_cycles(2);
    env.read(REG_STATUS, data);
    env.sb.check_eq(data, 0, "STATUS after the reset");
    env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
    env.sb.check_eq(data, 0, "RES_STATE after the reset");
    env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
    env.sb.check_eq(data, 0, "RES_EXCISE after the reset");
    env.read(REG_BANK_ERROR, data);
    env.sb.check_eq(data, 0, "BANK_ERROR after the reset");
    env.sb.check(env.records.records.size() == 0, "no record from the interrupted job");
    // Replay the stream from its start at full rate up to the second slot
    load_case(expected);
    env.write(REG_IRQ_ENABLE, 32'h47);
    env.samples.gap_percent = 0;
    start_stream();
    run_next_job(expected, sample_gap);
    return;
  end

  if (kind == "abort") env.write(REG_JOB_CMD, 32'h2 | ((expected["link"] & 7) << 4));
  else begin
    forced_mem_error = 6'(1 << port);
    force dut.mem_err_pulse = forced_mem_error;
    @(negedge clk);
    release dut.mem_err_pulse;
  end
  state = kind == "abort" ? 5 : 6;
  waited = 0;
  while (env.records.records.size() == 0 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  env.sb.check(env.records.records.size() == 1, "one record after the interruption");
  if (env.records.records.size() == 0) return;
  $display("[cycle %0d] record %0d cycles after the %s; %s", vif.cycle, vif.cycle - act_cycle, kind,
           bank_owners());
  rec = env.records.records[0];
  env.sb.check_eq(rec[0][63:56], 8'h41, "record type");
  env.sb.check_eq(rec[0][55:53], expected["link"], "record link");
  env.sb.check_eq(rec[0][50:48], state, {"record state after ", kind});
  env.sb.check_eq({rec[2][63:48], rec[2][44:40]}, 0, "record excision fields zero");
  env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
  env.sb.check_eq(data[2:0], state, {"RES_STATE after ", kind});
  env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
  env.sb.check_eq(data, 0, {"RES_EXCISE after ", kind, " during the capture"});
  env.wait_cycles(200);
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[8:0], 0, {"no job and an idle engine after ", kind});
  env.read(REG_BANK_ERROR, data);
  if (kind == "abort") env.sb.check_eq(data, 0, "BANK_ERROR zero after the abort");
  else $display("BANK_ERROR 0x%02h after the forced error of port %0d", data, port);
  run_next_job(expected, sample_gap);
endtask

// A slot that ends during the second half of the capture, then the next slot of the link
task automatic test_exc_slot_drop();
  longint expected[string];
  int sample_gap;
  bit [31:0] result, data;
  longint half_cycle;
  if (!$value$plusargs("sample_gap=%d", sample_gap)) sample_gap = 92;
  read_expected({cases, "/expected.txt"}, expected);
  if (!expected.exists("next_start") || expected["first_end"] >= expected["first_done"] ||
      expected["state"] == 0) begin
    env.sb.check(0, "case gives a first slot that ends inside the capture, and a result");
    return;
  end
  load_case(expected);
  env.write(REG_IRQ_ENABLE, 32'h47);
  capture_shadow.delete();
  submit(result);
  env.sb.check_eq(result, 32'h101, "JOB_RESULT accepted");
  env.samples.gap_percent = sample_gap;
  start_stream();

  // The last beat of the slot has tlast high, which drops the capture
  wait_after_half(expected, expected["first_end"] - expected["first_half"], sample_gap, half_cycle);
  $display("[cycle %0d] slot ended at sample %0d, %0d cycles after the first half", vif.cycle,
           expected["first_end"] - 1, vif.cycle - half_cycle);

  // Just before the next slot the job is queued again with nothing reported
  while (env.sample_mon.accepted < expected["next_start"] - 100) @(posedge clk);
  $display("[cycle %0d] before the next slot; %s", vif.cycle, bank_owners());
  env.read(REG_RES_BASE + 12'(expected["link"] * 32), data);
  env.sb.check_eq(data[2:0], 1, "job queued again after the slot end");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[7:0], 1 << expected["link"], "STATUS shows the job of the link");
  env.read(REG_CAPTURE_DROPS, data);
  env.sb.check_eq(data, 1, "CAPTURE_DROPS after the slot end");
  env.read(REG_RES_EXCISE + 12'(expected["link"] * 4), data);
  env.sb.check_eq(data, 0, "RES_EXCISE while the job is queued");
  env.read(REG_BANK_ERROR, data);
  env.sb.check_eq(data, 0, "BANK_ERROR after the slot end");
  env.sb.check(env.records.records.size() == 0, "no record after the slot end");
  env.sb.check(env.sample_mon.accepted < expected["next_start"],
               "checks done before the next slot");

  // The next slot is captured and cleaned again
  check_acq(expected);
  check_exc_job(expected);
endtask

// Acquisition with excision at the given sample rate, with the capture's timing in the log
task automatic test_exc_rate();
  longint expected[string];
  longint half_cycle;
  int sample_gap;
  if (!$value$plusargs("sample_gap=%d", sample_gap)) sample_gap = 92;
  read_expected({cases, "/expected.txt"}, expected);
  fork
    wait_after_half(expected, expected["nk"], sample_gap, half_cycle);
  join_none
  test_exc();
endtask
