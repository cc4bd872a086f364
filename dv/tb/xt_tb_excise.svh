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
