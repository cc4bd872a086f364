// Wipe unit testbench
`include "xt_defs.vh"

module tb_xt_wipe;
  localparam LANE_WORDS = 8192;
  localparam MAX_FRAMES = 16;
  localparam MAX_BEATS = 8192;
  localparam MAX_VBEATS = 32768;
  localparam WATCHDOG = 400000;
  localparam QUIESCE = 64;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg s_prep_valid = 1'b0;
  wire s_prep_ready;
  reg [127:0] s_prep_desc = '0;
  reg [1:0] cfg_log2p = '0;
  wire prep_done;
  reg go = 1'b0;
  reg flush = 1'b0;
  wire m_fr_valid, m_fr_first, m_fr_last;
  wire [31:0] m_fr_data0, m_fr_data1;
  wire [127:0] m_fr_desc;
  wire [7:0] m_fr_exp;
  wire [1:0] m_mem_req;
  wire [33:0] m_mem_addr;
  reg [63:0] s_mem_rdata;
  reg s_vcmd_valid = 1'b0;
  wire s_vcmd_ready;
  reg [31:0] s_vcmd_fcw = '0;
  reg [3:0] s_vcmd_log2n = '0;
  reg [1:0] s_vcmd_log2k = '0;
  reg [1:0] s_vcmd_log2p = '0;
  wire m_vs_valid, m_vs_first, m_vs_last;
  wire [31:0] m_vs_data0, m_vs_data1;
  wire [15:0] m_vs_index;

  xt_wipe dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_prep_valid(s_prep_valid),
      .s_prep_ready(s_prep_ready),
      .s_prep_desc(s_prep_desc),
      .cfg_log2p(cfg_log2p),
      .prep_done(prep_done),
      .go(go),
      .flush(flush),
      .m_fr_valid(m_fr_valid),
      .m_fr_first(m_fr_first),
      .m_fr_last(m_fr_last),
      .m_fr_data0(m_fr_data0),
      .m_fr_data1(m_fr_data1),
      .m_fr_desc(m_fr_desc),
      .m_fr_exp(m_fr_exp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .s_mem_rdata(s_mem_rdata),
      .s_vcmd_valid(s_vcmd_valid),
      .s_vcmd_ready(s_vcmd_ready),
      .s_vcmd_fcw(s_vcmd_fcw),
      .s_vcmd_log2n(s_vcmd_log2n),
      .s_vcmd_log2k(s_vcmd_log2k),
      .s_vcmd_log2p(s_vcmd_log2p),
      .m_vs_valid(m_vs_valid),
      .m_vs_first(m_vs_first),
      .m_vs_last(m_vs_last),
      .m_vs_data0(m_vs_data0),
      .m_vs_data1(m_vs_data1),
      .m_vs_index(m_vs_index)
  );

  always #1 clk = ~clk;

  // Case data
  reg [31:0] capture[0:2*LANE_WORDS-1];
  reg [63:0] expect_fr[0:MAX_FRAMES*MAX_BEATS-1];
  reg [63:0] expect_vs[0:MAX_VBEATS-1];
  reg [127:0] plan_desc[0:MAX_FRAMES-1];
  integer plan_gap[0:MAX_FRAMES-1];
  integer nframes, log2n, log2k, log2p, flush_frame;
  integer vflush_after;
  integer withdraw_frame;
  reg [31:0] vfcw;
  integer n_points;
  integer v_beats;
  string cases;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Memory channels 1 and 2 into either lane, read data three cycles after the request
  reg [31:0] rd_pipe0[0:2];
  reg [31:0] rd_pipe1[0:2];
  integer req_count = 0;

  always @(posedge clk) begin
    rd_pipe0[0] <= m_mem_req[0] ? capture[{m_mem_addr[16], m_mem_addr[12:0]}] : 32'd0;
    rd_pipe1[0] <= m_mem_req[1] ? capture[{m_mem_addr[33], m_mem_addr[29:17]}] : 32'd0;
    rd_pipe0[1] <= rd_pipe0[0];
    rd_pipe1[1] <= rd_pipe1[0];
    rd_pipe0[2] <= rd_pipe0[1];
    rd_pipe1[2] <= rd_pipe1[1];
    if (rst_n && m_mem_req[0] && m_mem_addr[15:0] >= 16'h2000)
      fail($sformatf("channel 1 read outside the capture: %h", m_mem_addr[16:0]));
    if (rst_n && m_mem_req[1] && m_mem_addr[32:17] >= 16'h2000)
      fail($sformatf("channel 2 read outside the capture: %h", m_mem_addr[33:17]));
    if (rst_n && m_mem_req == 2'b11 && m_mem_addr[16:12] == m_mem_addr[33:29])
      fail($sformatf("both channels read bank %h", m_mem_addr[16:12]));
    if (m_mem_req != 0) req_count <= req_count + 1;
  end

  always @(*) s_mem_rdata = {rd_pipe1[2], rd_pipe0[2]};

  // Frame monitor
  integer go_cycle[0:MAX_FRAMES-1];
  integer mon_frame = 0;
  integer mon_beat = 0;
  reg mon_need_first = 1'b1;
  reg flushed[0:MAX_FRAMES-1];
  integer frames_done = 0;
  integer vs_beats = 0;
  integer vs_accept_cycle = 0;
  reg vs_flushed = 1'b0;
  integer vflush_cycle = -1;
  reg [63:0] got;

  always @(negedge clk) begin
    if (rst_n && m_fr_valid) begin
      if (m_fr_first) begin
        if (mon_beat != 0) begin
          if (!flushed[mon_frame]) fail("new frame before the last beat");
          mon_frame = mon_frame + 1;
          mon_beat  = 0;
        end
        if (cycle - go_cycle[mon_frame] != `XT_GO_LATENCY)
          fail($sformatf(
               "frame %0d first beat %0d cycles after go", mon_frame, cycle - go_cycle[mon_frame]));
        checks = checks + 1;
      end else if (mon_need_first) begin
        fail("beat without a first beat");
      end
      mon_need_first = 1'b0;
      got = {m_fr_data0, m_fr_data1};
      if (got !== expect_fr[mon_frame*n_points+mon_beat])
        fail($sformatf(
             "frame %0d beat %0d: got %h expected %h",
             mon_frame,
             mon_beat,
             got,
             expect_fr[mon_frame*n_points+mon_beat]
             ));
      if (m_fr_desc !== plan_desc[mon_frame]) fail("descriptor changed");
      if (m_fr_exp !== 8'hF5) fail("frame exponent is not -11");
      if (m_fr_last !== (mon_beat == n_points - 1)) fail("last flag at the wrong beat");
      checks   = checks + 1;
      mon_beat = mon_beat + 1;
      if (mon_beat == n_points) begin
        mon_beat = 0;
        mon_frame = mon_frame + 1;
        frames_done = frames_done + 1;
        mon_need_first = 1'b1;
        $display("frame %0d checked at cycle %0d", mon_frame - 1, cycle);
      end
    end else if (rst_n && (m_fr_first || m_fr_last || m_fr_data0 != 0 || m_fr_data1 != 0 ||
                           m_fr_desc != 0 || m_fr_exp != 0)) begin
      fail("frame outputs not zero while not valid");
    end
    if (rst_n && !m_fr_valid && mon_beat != 0 && !flushed[mon_frame]) fail("gap inside a frame");
  end

  // Verify stream monitor
  always @(negedge clk) begin
    if (rst_n && m_vs_valid) begin
      if (vs_beats == 0) begin
        if (!m_vs_first) fail("verify stream starts without first");
        if (cycle - vs_accept_cycle != (1 << log2k) + 10)
          fail($sformatf("verify latency %0d", cycle - vs_accept_cycle));
        $display("verify stream starts %0d cycles after the command", cycle - vs_accept_cycle);
      end else if (m_vs_first) fail("verify first flag repeated");
      got = {m_vs_data0, m_vs_data1};
      if (got !== expect_vs[vs_beats])
        fail($sformatf("verify beat %0d: got %h expected %h", vs_beats, got, expect_vs[vs_beats]));
      if (m_vs_index !== 16'(2 * vs_beats)) fail("verify index");
      if (m_vs_last !== (vs_beats == v_beats - 1)) fail("verify last flag");
      checks   = checks + 1;
      vs_beats = vs_beats + 1;
    end else if (rst_n && vs_beats != 0 && vs_beats != v_beats && !vs_flushed) begin
      fail("gap in the verify stream");
    end
  end

  // Nothing may leave or be read in the quiesce window after a verify stream is flushed
  always @(negedge clk) begin
    if (rst_n && vflush_cycle >= 0 && cycle > vflush_cycle && cycle <= vflush_cycle + QUIESCE) begin
      if (m_mem_req != 0)
        fail($sformatf("memory request %0d cycles after the flush", cycle - vflush_cycle));
      if (m_vs_valid)
        fail($sformatf("verify beat %0d cycles after the flush", cycle - vflush_cycle));
      checks = checks + 1;
    end
  end

  // Stimulus
  integer fd, f, code, next_go;
  initial begin
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("VFLUSH=%d", vflush_after)) vflush_after = -1;
    if (!$value$plusargs("WITHDRAW=%d", withdraw_frame)) withdraw_frame = -1;
    $readmemh({cases, "/capture.hex"}, capture);
    $readmemh({cases, "/expect_fr.hex"}, expect_fr);
    $readmemh({cases, "/expect_vs.hex"}, expect_vs);
    fd = $fopen({cases, "/plan.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no plan in %s", cases);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d %d %h %d", nframes, log2n, log2k, log2p, vfcw, flush_frame);
    for (f = 0; f < nframes; f = f + 1) begin
      code = $fscanf(fd, "%h %d", plan_desc[f], plan_gap[f]);
      flushed[f] = 1'b0;
    end
    $fclose(fd);
    n_points  = 1 << log2n;
    v_beats   = ((1 << log2p) + 1) << (log2n + log2k);
    cfg_log2p = log2p[1:0];
    $display("wipe test: N %0d K %0d P %0d, %0d frames", n_points, 1 << log2k, 1 << log2p, nframes);

    repeat (5) @(negedge clk);
    rst_n   = 1'b1;
    next_go = cycle + 20;
    for (f = 0; f < nframes; f = f + 1) begin
      // Hand over the next frame
      while (!s_prep_ready) @(negedge clk);
      s_prep_valid = 1'b1;
      s_prep_desc  = plan_desc[f];
      @(negedge clk);
      s_prep_valid = 1'b0;
      s_prep_desc  = '0;
      // Stop as the search does: offer the next descriptor while this one is held, withdraw it,
      // wait until the frame before has left, flush, and hand this frame over again
      if (f == withdraw_frame) begin
        s_prep_valid = 1'b1;
        s_prep_desc  = ~plan_desc[f];
        repeat (3) @(negedge clk);
        if (s_prep_ready) fail("holding register empty while a frame is held");
        s_prep_valid = 1'b0;
        s_prep_desc  = '0;
        while (mon_frame != f || !mon_need_first) @(negedge clk);
        repeat (2) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        $display("descriptor withdrawn, frame %0d flushed before its go at cycle %0d", f, cycle);
        while (!s_prep_ready) @(negedge clk);
        s_prep_valid = 1'b1;
        s_prep_desc  = plan_desc[f];
        @(negedge clk);
        s_prep_valid = 1'b0;
        s_prep_desc = '0;
        next_go = cycle;
      end
      // Start it at its slot
      while (!prep_done || cycle < next_go) @(negedge clk);
      // A flush empties the holding register, so the frame after it cannot follow back to back
      if (cycle != next_go && plan_gap[f] == 0 && f != 0 && f != flush_frame + 1 &&
          f != withdraw_frame)
        fail("frame could not start back to back");
      go = 1'b1;
      go_cycle[f] = cycle;
      @(negedge clk);
      go = 1'b0;
      next_go = go_cycle[f] + n_points + plan_gap[f];
      if (f == flush_frame) begin
        repeat (n_points / 2) @(negedge clk);
        flushed[f] = 1'b1;
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        mon_need_first = 1'b1;
        $display("frame %0d flushed at cycle %0d", f, cycle);
        next_go = cycle + 3;
      end
    end
    // Cut a verify stream with a flush, as an abort in verification does. The sequencer verifies
    // only once every frame has left, so wait for the last beat, which the flush would also cut.
    if (vflush_after >= 0) begin
      while (frames_done != nframes - (flush_frame >= 0 ? 1 : 0) || !s_vcmd_ready) @(negedge clk);
      s_vcmd_valid = 1'b1;
      s_vcmd_fcw = vfcw;
      s_vcmd_log2n = log2n[3:0];
      s_vcmd_log2k = log2k[1:0];
      s_vcmd_log2p = log2p[1:0];
      vs_accept_cycle = cycle;
      repeat (vflush_after) begin
        @(negedge clk);
        s_vcmd_valid = 1'b0;
      end
      flush = 1'b1;
      vs_flushed = 1'b1;
      vflush_cycle = cycle;
      @(negedge clk);
      flush = 1'b0;
      s_vcmd_valid = 1'b0;
      $display("verify stream flushed %0d cycles after its command, after %0d beats", vflush_after,
               vs_beats);
      repeat (QUIESCE) @(negedge clk);
      if (!s_vcmd_ready) fail("verify port not ready after the flush");
      if (!s_prep_ready) fail("holding register not empty after the flush");
      vs_beats   = 0;
      vs_flushed = 1'b0;
    end

    // Drain, then stream the capture for verification
    while (!s_vcmd_ready) @(negedge clk);
    s_vcmd_valid = 1'b1;
    s_vcmd_fcw = vfcw;
    s_vcmd_log2n = log2n[3:0];
    s_vcmd_log2k = log2k[1:0];
    s_vcmd_log2p = log2p[1:0];
    vs_accept_cycle = cycle;
    @(negedge clk);
    s_vcmd_valid = 1'b0;
    if (prep_done) fail("prep_done high while verifying");
    while (vs_beats < v_beats) @(negedge clk);
    repeat (30) @(negedge clk);
    if (m_mem_req != 0) fail("requests after the verify stream");
    if (frames_done != nframes - (flush_frame >= 0 ? 1 : 0))
      fail($sformatf("%0d frames completed", frames_done));
    $display("%0d checks, %0d memory request cycles", checks, req_count);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors, %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(2 * WATCHDOG);
    $display("TEST FAILED: watchdog");
    $finish;
  end
endmodule
