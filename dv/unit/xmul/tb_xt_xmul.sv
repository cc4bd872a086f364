// Product unit testbench
`include "xt_defs.vh"

module tb_xt_xmul;
  localparam LANE_WORDS = 57344;
  localparam MAX_SPECS = 12;
  localparam MAX_FRAMES = 16;
  localparam MAX_POINTS = 8192;
  localparam WATCHDOG = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg s_prep_valid = 1'b0;
  wire s_prep_ready;
  reg [127:0] s_prep_desc = '0;
  wire prep_done;
  reg go = 1'b0;
  reg flush = 1'b0;
  reg [1:0] cfg_log2p = 2'd0;
  reg s_eng_valid = 1'b0;
  reg s_eng_first = 1'b0;
  reg s_eng_last = 1'b0;
  reg [127:0] s_eng_desc = '0;
  reg [7:0] s_eng_exp = '0;
  reg [15:0] s_eng_max = '0;
  wire [9:0] m_mem_req;
  wire [169:0] m_mem_addr;
  reg [319:0] s_mem_rdata;
  wire m_fr_valid, m_fr_first, m_fr_last;
  wire [31:0] m_fr_data0, m_fr_data1;
  wire [127:0] m_fr_desc;
  wire [  7:0] m_fr_exp;

  xt_xmul dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_prep_valid(s_prep_valid),
      .s_prep_ready(s_prep_ready),
      .s_prep_desc(s_prep_desc),
      .prep_done(prep_done),
      .go(go),
      .flush(flush),
      .cfg_log2p(cfg_log2p),
      .s_eng_valid(s_eng_valid),
      .s_eng_first(s_eng_first),
      .s_eng_last(s_eng_last),
      .s_eng_desc(s_eng_desc),
      .s_eng_exp(s_eng_exp),
      .s_eng_max(s_eng_max),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .s_mem_rdata(s_mem_rdata),
      .m_fr_valid(m_fr_valid),
      .m_fr_first(m_fr_first),
      .m_fr_last(m_fr_last),
      .m_fr_data0(m_fr_data0),
      .m_fr_data1(m_fr_data1),
      .m_fr_desc(m_fr_desc),
      .m_fr_exp(m_fr_exp)
  );

  always #1 clk = ~clk;

  // Case data
  reg [31:0] mem[0:2*LANE_WORDS-1];
  reg [31:0] load_words[0:MAX_SPECS*2*MAX_POINTS-1];
  reg [63:0] expect_data[0:MAX_FRAMES*MAX_POINTS-1];
  reg [127:0] frame_desc[0:MAX_FRAMES-1];
  reg [7:0] frame_exp[0:MAX_FRAMES-1];
  integer frame_gap[0:MAX_FRAMES-1];
  integer log2n, log2k, log2p, log2kp, epochs, n_points;
  string  cases;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 10) $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Memory channels 5 to 14, read data three cycles after the request
  reg [319:0] rd_pipe[0:2];
  integer ch;
  reg [16:0] a;

  always @(posedge clk) begin
    for (ch = 0; ch < 10; ch = ch + 1) begin
      a = m_mem_addr[ch*17+:17];
      rd_pipe[0][ch*32+:32] <= m_mem_req[ch] ? mem[a[16]*LANE_WORDS+a[15:0]] : 32'd0;
      if (rst_n && m_mem_req[ch]) begin
        if (a[16] != ch[0]) fail($sformatf("channel %0d reads the other lane", ch + 5));
        if (a[15:0] < 16'h2000 || a[15:0] >= 16'hE000)
          fail($sformatf("channel %0d reads outside the spectra: %h", ch + 5, a));
        if (ch < 8 && ch / 2 >= (1 << log2kp))
          fail($sformatf("channel %0d of an unused term", ch + 5));
      end
      if (rst_n && !m_mem_req[ch] && a != 17'd0)
        fail($sformatf("idle channel %0d drives address %h", ch + 5, a));
    end
    if (rst_n && m_mem_req != 0 && m_mem_req != {2'b11, 8'((1 << (2 << log2kp)) - 1)})
      fail($sformatf("requests %b for K*P %0d", m_mem_req, 1 << log2kp));
    rd_pipe[1] <= rd_pipe[0];
    rd_pipe[2] <= rd_pipe[1];
  end

  always @(*) s_mem_rdata = rd_pipe[2];

  // Frame monitor
  integer go_cycle[0:MAX_FRAMES-1];
  integer mon_frame = 0;
  integer mon_beat = 0;
  integer frames_done = 0;
  reg [63:0] got;

  always @(negedge clk) begin
    if (rst_n && m_fr_valid) begin
      if (m_fr_first) begin
        if (mon_beat != 0) fail("new frame before the last beat");
        if (cycle - go_cycle[mon_frame] != `XT_GO_LATENCY)
          fail($sformatf(
               "frame %0d first beat %0d cycles after go", mon_frame, cycle - go_cycle[mon_frame]));
        checks = checks + 1;
      end else if (mon_beat == 0) fail("beat without a first beat");
      got = {m_fr_data0, m_fr_data1};
      if (got !== expect_data[mon_frame*n_points+mon_beat])
        fail($sformatf(
             "frame %0d beat %0d: got %h expected %h",
             mon_frame,
             mon_beat,
             got,
             expect_data[mon_frame*n_points+mon_beat]
             ));
      if (m_fr_data0[31:16] == 16'h8000 || m_fr_data0[15:0] == 16'h8000 ||
          m_fr_data1[31:16] == 16'h8000 || m_fr_data1[15:0] == 16'h8000)
        fail("product component at -32768");
      if (m_fr_desc !== frame_desc[mon_frame]) fail("descriptor changed");
      if (m_fr_exp !== frame_exp[mon_frame])
        fail($sformatf("exponent %h expected %h", m_fr_exp, frame_exp[mon_frame]));
      if (m_fr_last !== (mon_beat == n_points - 1)) fail("last flag at the wrong beat");
      checks   = checks + 1;
      mon_beat = mon_beat + 1;
      if (mon_beat == n_points) begin
        mon_beat = 0;
        mon_frame = mon_frame + 1;
        frames_done = frames_done + 1;
      end
    end else if (rst_n) begin
      if (mon_beat != 0) fail("gap inside a frame");
      if (m_fr_first || m_fr_last || m_fr_data0 != 0 || m_fr_data1 != 0 || m_fr_desc != 0 ||
          m_fr_exp != 0)
        fail("frame outputs not zero while not valid");
    end
  end

  // Engine output frame carrying a record
  task automatic engine_frame(input [1:0] kind, input [15:0] base, input [7:0] exp,
                              input [15:0] peak);
    s_eng_valid = 1'b1;
    s_eng_first = 1'b1;
    s_eng_desc = {$urandom(), $urandom(), $urandom(), $urandom()};
    s_eng_desc[`XT_DESC_KIND] = kind;
    s_eng_desc[`XT_DESC_WBASE] = base;
    s_eng_exp = exp;
    s_eng_max = $urandom();
    @(negedge clk);
    s_eng_first = 1'b0;
    s_eng_last  = 1'b1;
    s_eng_max   = peak;
    @(negedge clk);
    s_eng_valid = 1'b0;
    s_eng_last  = 1'b0;
    s_eng_desc  = '0;
    s_eng_exp   = '0;
    s_eng_max   = '0;
    @(negedge clk);
  endtask

  task automatic hand_over(input [127:0] desc);
    while (!s_prep_ready) @(negedge clk);
    s_prep_valid = 1'b1;
    s_prep_desc  = desc;
    @(negedge clk);
    s_prep_valid = 1'b0;
    s_prep_desc  = '0;
  endtask

  // Stop as the search does: offer another descriptor while frame f is held, withdraw it, wait
  // until the frame before has left, flush, and hand frame f over again
  task automatic withdraw(input integer f);
    s_prep_valid = 1'b1;
    s_prep_desc  = ~frame_desc[f];
    repeat (3) @(negedge clk);
    if (s_prep_ready) fail("holding register empty while a frame is held");
    s_prep_valid = 1'b0;
    s_prep_desc  = '0;
    while (mon_frame != f || mon_beat != 0) @(negedge clk);
    repeat (2) @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    $display("descriptor withdrawn, frame %0d flushed before its go at cycle %0d", f, cycle);
    hand_over(frame_desc[f]);
  endtask

  // Stimulus
  integer fd, code, e, s, f, w, nspec, nframes, kind, next_go, frame_base, withdraw_frame;
  reg [15:0] base, peak;
  reg [7:0] exp;
  reg [127:0] desc;
  reg [15:0] spec_base[0:MAX_SPECS-1];
  reg [7:0] spec_exp[0:MAX_SPECS-1];
  reg [15:0] spec_peak[0:MAX_SPECS-1];
  integer spec_kind[0:MAX_SPECS-1];
  initial begin
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("WITHDRAW=%d", withdraw_frame)) withdraw_frame = -1;
    fd = $fopen({cases, "/plan.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no plan in %s", cases);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d %d", log2n, log2k, log2p, epochs);
    n_points = 1 << log2n;
    log2kp = log2k + log2p;
    $display("product test: N %0d K %0d P %0d, %0d epochs", n_points, 1 << log2k, 1 << log2p, epochs);
    cfg_log2p = 2'(log2p);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    frame_base = 0;
    for (e = 0; e < epochs; e = e + 1) begin
      code = $fscanf(fd, "%d %d", nspec, nframes);
      for (s = 0; s < nspec; s = s + 1)
      code = $fscanf(fd, "%d %h %h %h", spec_kind[s], spec_base[s], spec_exp[s], spec_peak[s]);
      for (f = 0; f < nframes; f = f + 1)
      code = $fscanf(fd, "%h %d %h", frame_desc[frame_base+f], frame_gap[frame_base+f],
                     frame_exp[frame_base+f]);
      // Wait for the previous epoch to drain, then store the new spectra
      while (mon_frame < frame_base) @(negedge clk);
      $readmemh($sformatf("%s/mem_%0d.hex", cases, e), load_words);
      $readmemh($sformatf("%s/expect_%0d.hex", cases, e), expect_data, frame_base * n_points,
                (frame_base + nframes) * n_points - 1);
      for (s = 0; s < nspec; s = s + 1)
      for (w = 0; w < 2 * n_points; w = w + 1)
      mem[(w/n_points)*LANE_WORDS+spec_base[s]+(w%n_points)] = load_words[s*2*n_points+w];
      // Prepare the first frame before its records arrive
      if (e > 0) hand_over(frame_desc[frame_base]);
      for (s = 0; s < nspec; s = s + 1)
      engine_frame(spec_kind[s][1:0], spec_base[s], spec_exp[s], spec_peak[s]);
      // A Y frame on the engine output leaves the records alone
      engine_frame(`XT_KIND_Y, spec_base[0], 8'h55, 16'h0001);
      $display("epoch %0d: %0d spectra stored, %0d product frames", e, nspec, nframes);
      next_go = cycle + 2;
      for (f = frame_base; f < frame_base + nframes; f = f + 1) begin
        if (!(e > 0 && f == frame_base)) hand_over(frame_desc[f]);
        if (f == withdraw_frame) begin
          withdraw(f);
          next_go = cycle;
        end
        while (!prep_done || cycle < next_go) @(negedge clk);
        if (cycle != next_go && f != frame_base && frame_gap[f-1] == 0 && f != withdraw_frame)
          fail("frame could not start back to back");
        go = 1'b1;
        go_cycle[f] = cycle;
        @(negedge clk);
        go = 1'b0;
        next_go = go_cycle[f] + n_points + frame_gap[f];
      end
      frame_base = frame_base + nframes;
    end
    $fclose(fd);
    while (mon_frame < frame_base) @(negedge clk);
    repeat (20) @(negedge clk);
    if (m_mem_req != 0) fail("requests after the last frame");
    if (frames_done != frame_base) fail($sformatf("%0d frames completed", frames_done));
    $display("%0d frames, %0d checks", frames_done, checks);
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
