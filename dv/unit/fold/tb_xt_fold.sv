// Folded replica source testbench
`include "xt_defs.vh"

module tb_xt_fold;
  localparam int W = `XT_CODE_W;
  localparam int C = `XT_JUMP_CLIENTS;
  localparam int MAX_FRAMES = 16;
  localparam int MAX_VALUES = MAX_FRAMES * 8192;
  localparam int WATCHDOG = 400000;
  localparam int GO_LATENCY = `XT_GO_LATENCY;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Fold
  logic [`XT_JOB_W-1:0] job;
  logic [`XT_CODE_CFG_W-1:0] code_cfg;
  logic prep_valid;
  logic prep_ready;
  logic [`XT_DESC_W-1:0] prep_desc;
  logic prep_done;
  logic go;
  logic flush;
  logic fold_jreq_valid;
  logic fold_jreq_ready;
  logic [`XT_CODE_CFG_W-1:0] fold_jreq_cfg;
  logic [W-1:0] fold_jreq_phase;
  logic fr_valid;
  logic fr_first;
  logic fr_last;
  logic [`XT_FR_DATA_W-1:0] fr_data0;
  logic [`XT_FR_DATA_W-1:0] fr_data1;
  logic [`XT_DESC_W-1:0] fr_desc;
  logic [`XT_FR_EXP_W-1:0] fr_exp;

  // Jump engine, with the tracker and verifier ports driven by the testbench
  logic [C-1:0] jreq_valid;
  logic [C-1:0] jreq_ready;
  logic [C*`XT_CODE_CFG_W-1:0] jreq_cfg;
  logic [C*W-1:0] jreq_phase;
  logic [C-1:0] jresp_valid;
  logic [W-1:0] jresp_state;
  logic [W-1:0] jresp_phase;
  logic other_valid[2];
  logic [`XT_CODE_CFG_W-1:0] other_cfg[2];
  logic [W-1:0] other_phase[2];

  assign jreq_valid = {fold_jreq_valid, other_valid[1], other_valid[0]};
  assign jreq_cfg = {fold_jreq_cfg, other_cfg[1], other_cfg[0]};
  assign jreq_phase = {fold_jreq_phase, other_phase[1], other_phase[0]};
  assign fold_jreq_ready = jreq_ready[`XT_JUMP_FOLD];

  xt_codegen_jump u_jump (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_jreq_valid (jreq_valid),
      .s_jreq_ready (jreq_ready),
      .s_jreq_cfg   (jreq_cfg),
      .s_jreq_phase (jreq_phase),
      .m_jresp_valid(jresp_valid),
      .m_jresp_state(jresp_state),
      .m_jresp_phase(jresp_phase)
  );

  xt_fold u_fold (
      .clk          (clk),
      .rst_n        (rst_n),
      .job          (job),
      .code_cfg     (code_cfg),
      .s_prep_valid (prep_valid),
      .s_prep_ready (prep_ready),
      .s_prep_desc  (prep_desc),
      .prep_done    (prep_done),
      .go           (go),
      .flush        (flush),
      .m_jreq_valid (fold_jreq_valid),
      .m_jreq_ready (fold_jreq_ready),
      .m_jreq_cfg   (fold_jreq_cfg),
      .m_jreq_phase (fold_jreq_phase),
      .s_jresp_valid(jresp_valid[`XT_JUMP_FOLD]),
      .s_jresp_state(jresp_state),
      .s_jresp_phase(jresp_phase),
      .m_fr_valid   (fr_valid),
      .m_fr_first   (fr_first),
      .m_fr_last    (fr_last),
      .m_fr_data0   (fr_data0),
      .m_fr_data1   (fr_data1),
      .m_fr_desc    (fr_desc),
      .m_fr_exp     (fr_exp)
  );

  // Frames from the model
  logic [127:0] setup[3];
  logic [`XT_DESC_W-1:0] descs[MAX_FRAMES];
  logic [15:0] values[MAX_VALUES];
  int frame_count;
  int offset[MAX_FRAMES];
  int size[MAX_FRAMES];

  int errors = 0;
  int checks = 0;
  int beats_checked = 0;
  int frames_checked = 0;
  longint cycle = 0;
  longint go_cycle[MAX_FRAMES];
  int gos = 0;
  int stalls = 0;
  int flushed_frame = -1;
  int worst_prep = 0;
  bit back_to_back;
  bit interfere;
  int flush_at;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Check every beat against the model in the low clock phase
  int expect_frame = 0;
  int expect_beat = 0;
  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if (!fr_valid) begin
        if (fr_first || fr_last || fr_data0 != 0 || fr_data1 != 0 || fr_desc != 0 || fr_exp != 0)
          fail("outputs not zero between beats");
        if (expect_beat != 0)
          fail($sformatf("gap inside frame %0d at beat %0d", expect_frame, expect_beat));
        if (expect_frame < gos && expect_frame != flushed_frame &&
            cycle == go_cycle[expect_frame] + GO_LATENCY)
          fail($sformatf("frame %0d did not start %0d cycles after go", expect_frame, GO_LATENCY));
      end else if (expect_frame >= gos) begin
        fail("beat without go");
      end else begin
        checks++;
        beats_checked++;
        if (expect_beat == 0) begin
          if (cycle != go_cycle[expect_frame] + GO_LATENCY)
            fail($sformatf(
                 "frame %0d started %0d cycles after go",
                 expect_frame,
                 cycle - go_cycle[expect_frame]
                 ));
          if (fr_desc !== descs[expect_frame])
            fail($sformatf(
                 "frame %0d descriptor %h, expected %h", expect_frame, fr_desc, descs[expect_frame]
                 ));
        end
        if (fr_first !== (expect_beat == 0) || fr_last !== (expect_beat == size[expect_frame] - 1))
          fail($sformatf(
               "frame %0d beat %0d: first %b last %b", expect_frame, expect_beat, fr_first, fr_last
               ));
        if (fr_data0 !== {values[offset[expect_frame]+expect_beat], 16'h0000} ||
            fr_data1 !== 32'h0 || fr_exp !== 8'h00)
          fail($sformatf(
               "frame %0d beat %0d: data %h %h exp %h, expected %h",
               expect_frame,
               expect_beat,
               fr_data0,
               fr_data1,
               fr_exp,
               {
                 values[offset[expect_frame]+expect_beat], 16'h0000
               }
               ));
        expect_beat++;
        if (expect_beat == size[expect_frame]) begin
          expect_beat = 0;
          expect_frame++;
          frames_checked++;
        end
      end
    end
  end

  // Measure the preparation time
  longint prep_taken = -1;
  logic   prep_done_seen = 1'b0;
  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if (prep_done && !prep_done_seen && prep_taken >= 0 && cycle - prep_taken > worst_prep)
        worst_prep = int'(cycle - prep_taken);
      prep_done_seen = prep_done;
      if (prep_valid && prep_ready) prep_taken = cycle + 1;
      if (go && !prep_done) fail("go without prep_done");
    end
  end

  // Requests of the higher-priority clients
  task automatic other_client(int c);
    forever begin
      repeat ($urandom_range(20, 300)) @(negedge clk);
      other_valid[c] = 1'b1;
      other_cfg[c]   = code_cfg;
      other_phase[c] = W'($urandom());
      #2;
      while (!jreq_ready[c]) begin
        @(negedge clk);
        #2;
      end
      @(negedge clk);
      other_valid[c] = 1'b0;
      while (!jresp_valid[c]) @(posedge clk);
    end
  endtask

  // Hand descriptors to the fold as soon as it has room
  task automatic prepare(int index);
    @(negedge clk);
    prep_valid = 1'b1;
    prep_desc  = descs[index];
    #2;
    while (!prep_ready) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    prep_valid = 1'b0;
    prep_desc  = {$urandom(), $urandom(), $urandom(), $urandom()};
  endtask

  string cases_dir;
  int seed;
  int total;
  longint next_due;
  initial begin
    prep_valid = 1'b0;
    prep_desc = '0;
    go = 1'b0;
    flush = 1'b0;
    for (int c = 0; c < 2; c++) begin
      other_valid[c] = 1'b0;
      other_cfg[c]   = '0;
      other_phase[c] = '0;
    end
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      $display("TEST FAILED: no +cases directory");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    back_to_back = !$test$plusargs("SPACED");
    interfere = $test$plusargs("INTERFERE");
    if (!$value$plusargs("FLUSH_AT=%d", flush_at)) flush_at = -1;
    $readmemh({cases_dir, "/setup.hex"}, setup);
    frame_count = int'(setup[2]);
    $readmemh({cases_dir, "/descs.hex"}, descs, 0, frame_count - 1);
    total = 0;
    for (int k = 0; k < frame_count; k++) begin
      offset[k] = total;
      size[k]   = 1 << descs[k][`XT_DESC_LOG2N];
      total += size[k];
    end
    $readmemh({cases_dir, "/values.hex"}, values, 0, total - 1);
    code_cfg = setup[0][`XT_CODE_CFG_W-1:0];
    job = {
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom(),
      $urandom()
    };
    job[`XT_JOB_F] = setup[1][`XT_F_W-1:0];
    $display("fold test, seed %0d, F %0d, %0d frames", seed, job[`XT_JOB_F], frame_count);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    if (interfere) begin
      fork
        other_client(0);
        other_client(1);
      join_none
    end

    // Prepare the first frame, then each next one while the current one streams
    prepare(0);
    next_due = cycle;
    for (int k = 0; k < frame_count; k++) begin
      while (!prep_done || cycle < next_due) @(negedge clk);
      if (k > 0 && k != flushed_frame + 1 && cycle != next_due) begin
        stalls++;
        if (back_to_back)
          fail($sformatf("frame %0d prepared %0d cycles late", k, cycle - next_due));
      end
      go_cycle[k] = cycle;
      gos = k + 1;
      go = 1'b1;
      @(negedge clk);
      go = 1'b0;
      next_due = go_cycle[k] + size[k];
      if (k + 1 < frame_count) begin
        if (k == flush_at) begin
          // Flush while the frame streams and the next one is being prepared
          repeat (GO_LATENCY) @(negedge clk);
          prepare(k + 1);
          repeat (3) @(negedge clk);
          if (expect_frame != k || expect_beat == 0) fail("flush did not hit a streaming frame");
          flush = 1'b1;
          flushed_frame = k;
          @(negedge clk);
          flush = 1'b0;
          expect_frame = k + 1;
          expect_beat = 0;
          if (prep_done || !prep_ready) fail("held frame not dropped by flush");
          repeat (30) @(negedge clk);
          next_due = cycle;
        end
        prepare(k + 1);
      end
    end
    while (expect_frame < frame_count) @(negedge clk);
    repeat (40) @(negedge clk);

    $display("%0d frames, %0d beats checked, %0d late preparations", frames_checked, beats_checked,
             stalls);
    $display("longest preparation %0d cycles from descriptor to prep_done", worst_prep);
    if (frames_checked != frame_count - (flush_at >= 0 ? 1 : 0))
      fail($sformatf("%0d frames seen, %0d expected", frames_checked, frame_count));
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG * 10);
    $display("TEST FAILED: watchdog");
    $finish;
  end
endmodule
