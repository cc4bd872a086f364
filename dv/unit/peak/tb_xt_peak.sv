// Peak search testbench
`include "xt_defs.vh"

// Design size, set by a test folder's file list
`ifndef TB_PEAK_LOG2N_MAX
`define TB_PEAK_LOG2N_MAX `XT_LOG2N_MAX
`endif
`ifndef TB_PEAK_LOG2_BLOCKS
`define TB_PEAK_LOG2_BLOCKS 7
`endif

module tb_xt_peak;

  localparam LOG2N_MAX = `TB_PEAK_LOG2N_MAX;
  localparam LOG2_BLOCKS = `TB_PEAK_LOG2_BLOCKS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic [`XT_JOB_W-1:0] job = '0;
  logic s_eng_valid = 1'b0;
  logic s_eng_first = 1'b0;
  logic s_eng_last = 1'b0;
  logic [31:0] s_eng_data0 = '0;
  logic [31:0] s_eng_data1 = '0;
  logic [12:0] s_eng_index = '0;
  logic [127:0] s_eng_desc = '0;
  logic [7:0] s_eng_exp = '0;
  wire m_pk_valid;
  wire [127:0] m_pk_desc;
  wire [13:0] m_pk_pos0;
  wire [32:0] m_pk_val0;
  wire m_pk_pass0;
  wire [13:0] m_pk_pos1;
  wire [32:0] m_pk_val1;
  wire m_pk_pass1;
  wire [47:0] m_pk_sum;
  wire [7:0] m_pk_exp;

  always #1 clk = ~clk;

  xt_peak #(
      .LOG2N_MAX  (LOG2N_MAX),
      .LOG2_BLOCKS(LOG2_BLOCKS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .job(job),
      .s_eng_valid(s_eng_valid),
      .s_eng_first(s_eng_first),
      .s_eng_last(s_eng_last),
      .s_eng_data0(s_eng_data0),
      .s_eng_data1(s_eng_data1),
      .s_eng_index(s_eng_index),
      .s_eng_desc(s_eng_desc),
      .s_eng_exp(s_eng_exp),
      .m_pk_valid(m_pk_valid),
      .m_pk_desc(m_pk_desc),
      .m_pk_pos0(m_pk_pos0),
      .m_pk_val0(m_pk_val0),
      .m_pk_pass0(m_pk_pass0),
      .m_pk_pos1(m_pk_pos1),
      .m_pk_val1(m_pk_val1),
      .m_pk_pass1(m_pk_pass1),
      .m_pk_sum(m_pk_sum),
      .m_pk_exp(m_pk_exp)
  );

  typedef struct {
    logic [13:0]  pos0;
    logic [32:0]  val0;
    logic         pass0;
    logic [13:0]  pos1;
    logic [32:0]  val1;
    logic         pass1;
    logic [47:0]  sum;
    logic [127:0] desc;
    logic [7:0]   exp;
  } result_t;

  result_t expect_q[$];
  longint last_beat_q[$];
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int results = 0;
  int expected_total = 0;
  int max_latency = 0;
  int pass_checks = 0;
  int pass_set = 0;
  int flushed = 0;
  int min_latency = 1 << 30;
  string cases;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    #20000000;
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

  // Compare every result with the model
  always @(posedge clk) begin
    if (rst_n && m_pk_valid) begin
      result_t e;
      int latency;
      if (expect_q.size() == 0) begin
        errors++;
        $display("unexpected result at cycle %0d", cycle);
      end else begin
        e = expect_q.pop_front();
        latency = int'(cycle - last_beat_q.pop_front());
        if (latency > max_latency) max_latency = latency;
        if (latency < min_latency) min_latency = latency;
        checks++;
        // Count every threshold flag compared, and those expected set
        pass_checks += 2;
        pass_set += int'(e.pass0) + int'(e.pass1);
        if (m_pk_pass0 !== e.pass0 || m_pk_pass1 !== e.pass1)
          $display(
              "result %0d threshold flags: got %0d %0d, want %0d %0d",
              results,
              m_pk_pass0,
              m_pk_pass1,
              e.pass0,
              e.pass1
          );
        if (m_pk_pos0 !== e.pos0 || m_pk_val0 !== e.val0 || m_pk_pass0 !== e.pass0 ||
            m_pk_pos1 !== e.pos1 || m_pk_val1 !== e.val1 || m_pk_pass1 !== e.pass1 ||
            m_pk_sum !== e.sum || m_pk_desc !== e.desc || m_pk_exp !== e.exp) begin
          errors++;
          $display(
              "result %0d mismatch: got pos0 %0d val0 %0d pass0 %0d pos1 %0d val1 %0d pass1 %0d sum %0d",
              results, m_pk_pos0, m_pk_val0, m_pk_pass0, m_pk_pos1, m_pk_val1, m_pk_pass1,
              m_pk_sum);
          $display(
              "                    want pos0 %0d val0 %0d pass0 %0d pos1 %0d val1 %0d pass1 %0d sum %0d",
              e.pos0, e.val0, e.pass0, e.pos1, e.val1, e.pass1, e.sum);
        end
        if (latency > 160) begin
          errors++;
          $display("result %0d latency %0d above 160", results, latency);
        end
        results++;
      end
    end
  end

  initial begin
    int fd;
    int fe;
    int frames;
    int code;
    int log2n;
    int excl;
    int thr;
    int expv;
    int gap;
    int flush_stage;
    int plus_blocks;
    int n;
    int k;
    logic [31:0] d0;
    logic [31:0] d1;
    logic [127:0] desc;
    string tag;
    result_t e;

    // The case generator must round the window to the same blocks as the design
    if ($value$plusargs("LOG2_BLOCKS=%d", plus_blocks) && plus_blocks != LOG2_BLOCKS) begin
      $display("TEST FAILED: cases made for %0d blocks, design has %0d", 1 << plus_blocks,
               1 << LOG2_BLOCKS);
      $finish;
    end
    if (!$value$plusargs("cases=%s", cases)) begin
      $display("TEST FAILED: no +cases directory");
      $finish;
    end
    fe = $fopen({cases, "/expected.txt"}, "r");
    fd = $fopen({cases, "/stim.txt"}, "r");
    if (fd == 0 || fe == 0) begin
      $display("TEST FAILED: cannot open the case files in %s", cases);
      $finish;
    end
    code = $fscanf(fe, "%h", expected_total);
    for (int r = 0; r < expected_total; r++) begin
      int p0, p1, s0, s1;
      code = $fscanf(
          fe,
          "%h %h %h %h %h %h %h %h %h",
          e.pos0,
          e.val0,
          s0,
          e.pos1,
          e.val1,
          s1,
          e.sum,
          e.desc,
          e.exp
      );
      e.pass0 = s0[0];
      e.pass1 = s1[0];
      expect_q.push_back(e);
    end
    code = $fscanf(fd, "%h", frames);
    $display("peak test: %0d frames, %0d Y results expected, LOG2N_MAX %0d, %0d blocks", frames,
             expected_total, LOG2N_MAX, 1 << LOG2_BLOCKS);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int f = 0; f < frames; f++) begin
      code = $fscanf(fd, "%s %h %h %h %h %h %h %h", tag, log2n, excl, thr, expv, gap, desc,
                     flush_stage);
      n = 1 << log2n;
      if (log2n > LOG2N_MAX) begin
        $display("TEST FAILED: frame %0d of log2N %0d is longer than the design takes", f, log2n);
        $finish;
      end
      job[`XT_JOB_EXCL] = excl[13:0];
      job[`XT_JOB_PEAK_THR] = thr[15:0];
      $display("frame %0d: N %0d excl %0d thr %0d kind %0d%s", f, n, excl, thr, desc[1:0],
               (flush_stage == 'hff) ? "" : $sformatf(" flush at stage %0d", flush_stage));
      for (int b = 0; b < n; b++) begin
        code = $fscanf(fd, "%h %h %h", k, d0, d1);
        @(negedge clk);
        flush       = 1'b0;
        s_eng_valid = 1'b1;
        s_eng_first = (b == 0);
        s_eng_last  = (b == n - 1);
        s_eng_index = k[12:0];
        s_eng_data0 = d0;
        s_eng_data1 = d1;
        s_eng_desc  = desc;
        s_eng_exp   = expv[7:0];
        // Change the job after the first beat; the frame must keep its own
        if (b == 1) begin
          job[`XT_JOB_EXCL] = ~excl[13:0];
          job[`XT_JOB_PEAK_THR] = ~thr[15:0];
        end
      end
      if (desc[1:0] == `XT_KIND_Y && flush_stage == 'hff) last_beat_q.push_back(cycle + 1);

      // Flush in the cycle in which the last beat is in the given stage
      if (flush_stage != 'hff) begin
        @(negedge clk);
        s_eng_valid = 1'b0;
        s_eng_first = 1'b0;
        s_eng_last  = 1'b0;
        repeat (flush_stage) @(negedge clk);
        flush = 1'b1;
        flushed++;
      end

      // Leave the gap, or none for back-to-back frames
      if (gap > 0 || f == frames - 1) begin
        @(negedge clk);
        flush       = 1'b0;
        s_eng_valid = 1'b0;
        s_eng_first = 1'b0;
        s_eng_last  = 1'b0;
        s_eng_data0 = '0;
        s_eng_data1 = '0;
        repeat (gap) @(negedge clk);
      end
    end
    repeat (400) @(posedge clk);
    $fclose(fd);
    $fclose(fe);
    $display("results %0d of %0d, latency %0d to %0d cycles after the last beat", results,
             expected_total, min_latency, max_latency);
    $display("threshold flags compared: %0d, %0d of them expected set", pass_checks, pass_set);
    $display("frames flushed: %0d", flushed);
    if (results != expected_total) begin
      errors++;
      $display("missing results");
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else if (checks == 0) $display("TEST FAILED: nothing checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
