// Excision unit testbench
`timescale 1ns / 1ps
`include "xt_defs.vh"

module tb_xt_excise;
  localparam LANE_WORDS = 57344;
  localparam MAX_EPOCHS = 4;
  localparam MAX_BEATS = MAX_EPOCHS * 49152;
  localparam MAX_POINTS = 2 * MAX_BEATS;
  localparam CAPTURE_WORDS = 2 * 8192;
  localparam MAX_FRAMES = 12;
  localparam WATCHDOG = 3000000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg flush = 1'b0;
  reg s_cmd_valid = 1'b0;
  wire s_cmd_ready;
  reg [1:0] s_cmd_pass = 2'd0;
  reg [3:0] s_cmd_log2n = 4'd0;
  reg [1:0] s_cmd_log2k = 2'd0;
  reg [1:0] s_cmd_log2p = 2'd0;
  reg [7:0] s_cmd_thr = 8'd0;
  reg [3:0] s_cmd_frame = 4'd0;
  reg [1:0] s_cmd_phase = 2'd0;
  reg [15:0] s_cmd_base0 = 16'd0;
  reg [127:0] s_cmd_desc = '0;
  wire [3:0] m_done;
  reg s_wipe_valid = 1'b0;
  reg s_wipe_first = 1'b0;
  reg s_wipe_last = 1'b0;
  reg [31:0] s_wipe_data0 = '0;
  reg [31:0] s_wipe_data1 = '0;
  reg [127:0] s_wipe_desc = '0;
  reg [7:0] s_wipe_exp = '0;
  wire m_fr_valid, m_fr_first, m_fr_last;
  wire [31:0] m_fr_data0, m_fr_data1;
  wire [127:0] m_fr_desc;
  wire [7:0] m_fr_exp;
  reg s_eng_valid = 1'b0;
  reg s_eng_first = 1'b0;
  reg s_eng_last = 1'b0;
  reg [31:0] s_eng_data0 = '0;
  reg [31:0] s_eng_data1 = '0;
  reg [12:0] s_eng_index = '0;
  reg [127:0] s_eng_desc = '0;
  reg [7:0] s_eng_exp = '0;
  wire [4:0] m_mem_req;
  wire [84:0] m_mem_addr;
  reg [159:0] s_mem_rdata;
  wire m_cap_req, m_cap_we;
  wire [16:0] m_cap_addr;
  wire [31:0] m_cap_wdata;
  wire [4:0] res_shift;
  wire [14:0] res_zeroed;

  xt_excise dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_pass(s_cmd_pass),
      .s_cmd_log2n(s_cmd_log2n),
      .s_cmd_log2k(s_cmd_log2k),
      .s_cmd_log2p(s_cmd_log2p),
      .s_cmd_thr(s_cmd_thr),
      .s_cmd_frame(s_cmd_frame),
      .s_cmd_phase(s_cmd_phase),
      .s_cmd_base0(s_cmd_base0),
      .s_cmd_desc(s_cmd_desc),
      .flush(flush),
      .m_done(m_done),
      .s_wipe_valid(s_wipe_valid),
      .s_wipe_first(s_wipe_first),
      .s_wipe_last(s_wipe_last),
      .s_wipe_data0(s_wipe_data0),
      .s_wipe_data1(s_wipe_data1),
      .s_wipe_desc(s_wipe_desc),
      .s_wipe_exp(s_wipe_exp),
      .m_fr_valid(m_fr_valid),
      .m_fr_first(m_fr_first),
      .m_fr_last(m_fr_last),
      .m_fr_data0(m_fr_data0),
      .m_fr_data1(m_fr_data1),
      .m_fr_desc(m_fr_desc),
      .m_fr_exp(m_fr_exp),
      .s_eng_valid(s_eng_valid),
      .s_eng_first(s_eng_first),
      .s_eng_last(s_eng_last),
      .s_eng_data0(s_eng_data0),
      .s_eng_data1(s_eng_data1),
      .s_eng_index(s_eng_index),
      .s_eng_desc(s_eng_desc),
      .s_eng_exp(s_eng_exp),
      .m_mem_req(m_mem_req),
      .m_mem_addr(m_mem_addr),
      .s_mem_rdata(s_mem_rdata),
      .m_cap_req(m_cap_req),
      .m_cap_we(m_cap_we),
      .m_cap_addr(m_cap_addr),
      .m_cap_wdata(m_cap_wdata),
      .res_shift(res_shift),
      .res_zeroed(res_zeroed)
  );

  always #1 clk = ~clk;

  // Case data
  reg [63:0] wipe_beats[0:MAX_BEATS-1];
  reg [63:0] window_beats[0:MAX_BEATS-1];
  reg [63:0] kept_beats[0:MAX_BEATS-1];
  reg [31:0] spectrum_words[0:MAX_POINTS-1];
  reg [31:0] time_words[0:MAX_POINTS-1];
  reg [31:0] capture_words[0:MAX_EPOCHS*CAPTURE_WORDS-1];
  reg [7:0] forward_exp[0:MAX_FRAMES-1];
  reg [7:0] inverse_exp[0:MAX_FRAMES-1];
  reg [44:0] expect_power[0:MAX_FRAMES-1];
  reg [44:0] expect_floor[0:MAX_FRAMES-1];
  integer expect_count[0:MAX_FRAMES-1];
  integer expect_zeroed[0:MAX_FRAMES-1];
  integer expect_shift, expect_largest, expect_gain;
  integer log2n, log2k, log2p, thr, epochs, n_points, k_phases, per_phase, frames;
  integer epoch = 0;
  string cases;

  integer cycle = 0;
  integer checks = 0;
  integer errors = 0;

  task automatic fail(input string what);
    errors = errors + 1;
    if (errors <= 20 || what.substr(0, 7) != "capture") $display("ERROR at cycle %0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  function automatic integer buffer_base(input integer t);
    buffer_base = 16'h2000 + t * ((n_points > 4096) ? n_points : 4096);
  endfunction

  function automatic integer frame_beat(input integer t, input integer b);
    frame_beat = (epoch * frames + t) * n_points + b;
  endfunction

  function automatic integer frame_point(input integer t, input integer p);
    frame_point = (epoch * frames + t) * 2 * n_points + p;
  endfunction

  // Shared memory: five read channels, three cycles of latency
  reg [31:0] mem[0:2*LANE_WORDS-1];
  reg [159:0] rd_pipe[0:2];
  integer ch;
  reg [16:0] a;

  always @(posedge clk) begin
    for (ch = 0; ch < 5; ch = ch + 1) begin
      a = m_mem_addr[ch*17+:17];
      rd_pipe[0][ch*32+:32] <= m_mem_req[ch] ? mem[a[16]*LANE_WORDS+a[15:0]] : 32'd0;
      if (rst_n && m_mem_req[ch]) begin
        if (a[15:0] < 16'h2000 || a[15:0] >= 16'hE000)
          fail($sformatf("channel %0d reads outside the frame buffers: %h", ch, a));
        if (ch < 2 && a[16] != ch[0]) fail($sformatf("channel %0d reads the other lane", ch));
      end
      if (rst_n && !m_mem_req[ch] && a != 17'd0)
        fail($sformatf("idle channel %0d drives address %h", ch, a));
    end
    rd_pipe[1] <= rd_pipe[0];
    rd_pipe[2] <= rd_pipe[1];
  end

  always @(*) s_mem_rdata = rd_pipe[2];

  // Capture writes, each checked against the model
  integer cap_writes = 0;
  reg [31:0] cap_expect;

  always @(posedge clk) begin
    if (rst_n && m_cap_req) begin
      if (!m_cap_we) fail("capture request without a write");
      if (m_cap_addr[15:0] >= 16'h2000) fail($sformatf("capture write outside the capture: %h", m_cap_addr));
      else begin
        cap_expect = capture_words[epoch*CAPTURE_WORDS+m_cap_addr[16]*8192+m_cap_addr[12:0]];
        if (m_cap_wdata !== cap_expect)
          fail($sformatf("capture word %h: got %h expected %h", m_cap_addr, m_cap_wdata, cap_expect));
        checks = checks + 1;
      end
      mem[m_cap_addr[16]*LANE_WORDS+m_cap_addr[15:0]] <= m_cap_wdata;
      cap_writes <= cap_writes + 1;
    end else if (rst_n && (m_cap_we || m_cap_addr != 0 || m_cap_wdata != 0))
      fail("capture channel not idle");
  end

  // Done pulses
  integer power_dones = 0;
  integer scan_dones = 0;
  integer inverse_dones = 0;
  integer pack_dones = 0;
  integer done_events = 0;

  always @(posedge clk) begin
    if (rst_n && !flush) begin
      if (m_done[0]) power_dones <= power_dones + 1;
      if (m_done[1]) scan_dones <= scan_dones + 1;
      if (m_done[2]) inverse_dones <= inverse_dones + 1;
      if (m_done[3]) pack_dones <= pack_dones + 1;
      if (m_done != 0) done_events <= done_events + 1;
    end
  end

  // Engine model: replay the model's output frames in the engine's order and store them
  integer engine_queue[$];
  integer queue_cycle[$];
  reg [127:0] frame_desc[0:2*MAX_FRAMES-1];
  reg forward_written[0:MAX_FRAMES-1];
  reg inverse_written[0:MAX_FRAMES-1];
  reg kill = 1'b0;

  function automatic integer bitreverse(input integer value, input integer width);
    integer b;
    bitreverse = 0;
    for (b = 0; b < width; b = b + 1) if (value[b]) bitreverse = bitreverse | (1 << (width - 1 - b));
  endfunction

  task automatic engine_play(input integer job);
    integer t, inverse, j, k, base, wait_cycles;
    reg [31:0] w0, w1;
    t = job % MAX_FRAMES;
    inverse = job / MAX_FRAMES;
    base = buffer_base(t);
    wait_cycles = $urandom_range(1, 24);
    repeat (wait_cycles) @(negedge clk);
    for (j = 0; j < n_points && !kill; j = j + 1) begin
      k = bitreverse(j, log2n);
      if (inverse) begin
        w0 = time_words[frame_point(t, k)];
        w1 = time_words[frame_point(t, k+n_points)];
      end else begin
        w0 = spectrum_words[frame_point(t, k)];
        w1 = spectrum_words[frame_point(t, k+n_points)];
      end
      s_eng_valid = 1'b1;
      s_eng_first = j == 0;
      s_eng_last = j == n_points - 1;
      s_eng_index = k;
      s_eng_data0 = w0;
      s_eng_data1 = w1;
      s_eng_desc = frame_desc[job];
      s_eng_exp = inverse ? inverse_exp[t] : forward_exp[t];
      mem[base+k] = w0;
      mem[LANE_WORDS+base+k] = w1;
      @(negedge clk);
    end
    s_eng_valid = 1'b0;
    s_eng_first = 1'b0;
    s_eng_last = 1'b0;
    s_eng_data0 = '0;
    s_eng_data1 = '0;
    s_eng_desc = '0;
    s_eng_exp = '0;
    if (!kill) begin
      if (inverse) inverse_written[t] = 1'b1;
      else forward_written[t] = 1'b1;
    end
  endtask

  // Frame monitor on the engine input
  integer mon_beat = 0;
  integer mon_job = 0;
  integer inverse_accept[0:MAX_FRAMES-1];
  integer forward_frames = 0;
  integer inverse_frames = 0;
  reg [63:0] got, want;

  always @(negedge clk) begin
    if (!rst_n || kill) mon_beat = 0;
    else if (m_fr_valid) begin
      if (m_fr_first) begin
        if (mon_beat != 0) fail("new frame before the last beat");
        if (m_fr_desc[`XT_DESC_KIND] != `XT_KIND_E) fail("a frame of another kind came out");
        mon_job = m_fr_desc[`XT_DESC_PHASE] * per_phase + m_fr_desc[`XT_DESC_FRAME] +
            (m_fr_desc[`XT_DESC_INVERSE] ? MAX_FRAMES : 0);
        if (m_fr_desc[`XT_DESC_INVERSE] && cycle - inverse_accept[mon_job%MAX_FRAMES] != `XT_GO_LATENCY)
          fail($sformatf("inverse frame %0d first beat %0d cycles after its command", mon_job % MAX_FRAMES,
                         cycle - inverse_accept[mon_job%MAX_FRAMES]));
      end else if (mon_beat == 0) fail("beat without a first beat");
      got = {m_fr_data1, m_fr_data0};
      want = (mon_job >= MAX_FRAMES) ? kept_beats[frame_beat(mon_job%MAX_FRAMES, mon_beat)] :
          window_beats[frame_beat(mon_job, mon_beat)];
      if (got !== want)
        fail($sformatf("%s frame %0d beat %0d: got %h expected %h",
                       (mon_job >= MAX_FRAMES) ? "inverse" : "forward", mon_job % MAX_FRAMES, mon_beat, got,
                       want));
      if (m_fr_desc !== frame_desc[mon_job]) fail("descriptor changed");
      if (m_fr_exp !== ((mon_job >= MAX_FRAMES) ? forward_exp[mon_job%MAX_FRAMES] : 8'hF5))
        fail($sformatf("frame %0d exponent %h", mon_job, m_fr_exp));
      if (m_fr_last !== (mon_beat == n_points - 1)) fail("last flag at the wrong beat");
      checks = checks + 1;
      mon_beat = mon_beat + 1;
      if (mon_beat == n_points) begin
        mon_beat = 0;
        engine_queue.push_back(mon_job);
        if (mon_job >= MAX_FRAMES) inverse_frames = inverse_frames + 1;
        else forward_frames = forward_frames + 1;
      end
    end else begin
      if (mon_beat != 0) fail("gap inside a frame");
      if (m_fr_first || m_fr_last || m_fr_data0 != 0 || m_fr_data1 != 0 || m_fr_desc != 0 || m_fr_exp != 0)
        fail("frame outputs not zero while not valid");
    end
  end

  // Commands, issued one at a time from a queue
  typedef struct {
    integer pass;
    integer t;
  } command_t;
  command_t command_queue[$];

  task automatic issue(input command_t c);
    integer i, f;
    i = c.t / per_phase;
    f = c.t % per_phase;
    s_cmd_valid = 1'b1;
    s_cmd_pass = c.pass;
    s_cmd_log2n = log2n;
    s_cmd_log2k = log2k;
    s_cmd_log2p = log2p;
    s_cmd_thr = thr;
    s_cmd_phase = i;
    s_cmd_frame = (c.pass == 3) ? 4'd0 : f;
    s_cmd_base0 = (c.pass == 3) ? buffer_base(per_phase * i) : buffer_base(c.t);
    s_cmd_desc = (c.pass == 2) ? frame_desc[MAX_FRAMES+c.t] : {$urandom(), $urandom(), $urandom(), $urandom()};
    #0.2;
    while (!s_cmd_ready && !kill) begin
      @(negedge clk);
      #0.2;
    end
    if (c.pass == 2) inverse_accept[c.t] = cycle;
    @(negedge clk);
    s_cmd_valid = 1'b0;
    s_cmd_pass  = 2'd0;
    s_cmd_desc  = '0;
  endtask

  // Descriptors of the excision frames
  function automatic [127:0] make_desc(input integer t, input integer inverse);
    reg [127:0] d;
    d = {$urandom(), $urandom(), $urandom(), $urandom()};
    d[`XT_DESC_KIND] = `XT_KIND_E;
    d[`XT_DESC_CHAN] = 1'b0;
    d[`XT_DESC_PHASE] = t / per_phase;
    d[`XT_DESC_LOG2N] = log2n;
    d[`XT_DESC_LOG2K] = log2k;
    d[`XT_DESC_INVERSE] = inverse;
    d[`XT_DESC_STEP] = t % per_phase;
    d[`XT_DESC_BIN] = 8'd0;
    d[`XT_DESC_WBASE] = buffer_base(t);
    make_desc = d;
  endfunction

  // Wipe frames: the excision frames in the issue order, with other kinds between them
  task automatic wipe_frame(input integer t, input integer other);
    integer b;
    reg [127:0] d;
    d = other ? {$urandom(), $urandom(), $urandom(), $urandom()} : frame_desc[t];
    if (other) begin
      d[`XT_DESC_KIND] = $urandom_range(0, 2);
      d[`XT_DESC_LOG2N] = log2n;
    end
    for (b = 0; b < n_points && !kill; b = b + 1) begin
      s_wipe_valid = 1'b1;
      s_wipe_first = b == 0;
      s_wipe_last  = b == n_points - 1;
      s_wipe_desc  = d;
      s_wipe_exp   = 8'hF5;
      if (other) begin
        s_wipe_data0 = $urandom();
        s_wipe_data1 = $urandom();
      end else begin
        {s_wipe_data1, s_wipe_data0} = wipe_beats[frame_beat(t, b)];
      end
      @(negedge clk);
    end
    s_wipe_valid = 1'b0;
    s_wipe_first = 1'b0;
    s_wipe_last  = 1'b0;
    s_wipe_data0 = '0;
    s_wipe_data1 = '0;
    s_wipe_desc  = '0;
    s_wipe_exp   = '0;
  endtask

  function automatic bit phase_written(input integer phase);
    integer f;
    phase_written = 1'b1;
    for (f = 0; f < per_phase; f = f + 1)
    if (!inverse_written[per_phase*phase+f]) phase_written = 1'b0;
  endfunction

  // One activation; returns early when killed
  integer kill_event;

  task automatic activation();
    integer t;
    command_t c;
    for (t = 0; t < frames; t = t + 1) begin
      forward_written[t] = 1'b0;
      inverse_written[t] = 1'b0;
      frame_desc[t] = make_desc(t, 0);
      frame_desc[MAX_FRAMES+t] = make_desc(t, 1);
    end
    engine_queue.delete();
    command_queue.delete();
    c.pass = 0;
    c.t = 0;
    issue(c);
    fork
      // Forward frames in the order of the specification
      begin
        integer fw, iw;
        for (fw = 0; fw < per_phase && !kill; fw = fw + 1)
        for (iw = 0; iw < k_phases && !kill; iw = iw + 1) begin
          repeat ($urandom_range(0, 3) == 0 ? $urandom_range(1, 40) : 0) @(negedge clk);
          if ($urandom_range(0, 5) == 0) wipe_frame(0, 1);
          wipe_frame(per_phase * iw + fw, 0);
        end
      end
      // Engine
      begin
        while (!kill && (forward_frames + inverse_frames < 2 * frames || engine_queue.size() != 0)) begin
          if (engine_queue.size() != 0) engine_play(engine_queue.pop_front());
          else @(negedge clk);
        end
      end
      // Scans after their own forward frame
      begin
        integer fs, is, ts;
        command_t cs;
        for (fs = 0; fs < per_phase && !kill; fs = fs + 1)
        for (is = 0; is < k_phases && !kill; is = is + 1) begin
          while (!forward_written[per_phase*is+fs] && !kill) @(negedge clk);
          repeat ($urandom_range(0, 6)) @(negedge clk);
          cs.pass = 1;
          cs.t = per_phase * is + fs;
          command_queue.push_back(cs);
        end
        // Inverse frames once every scan has ended
        while (scan_dones < frames && !kill) @(negedge clk);
        for (ts = 0; ts < frames && !kill; ts = ts + 1) begin
          cs.pass = 2;
          cs.t = ts;
          command_queue.push_back(cs);
        end
      end
      // Pack passes after the inverse frames of a phase
      begin
        integer ip;
        command_t cp;
        for (ip = 0; ip < k_phases && !kill; ip = ip + 1) begin
          while (!phase_written(ip) && !kill) @(negedge clk);
          repeat ($urandom_range(0, 10)) @(negedge clk);
          cp.pass = 3;
          cp.t = per_phase * ip;
          command_queue.push_back(cp);
        end
      end
      // Command port
      begin
        while (!kill && pack_dones < k_phases) begin
          if (command_queue.size() != 0) issue(command_queue.pop_front());
          else @(negedge clk);
        end
      end
    join
  endtask

  // Reset or flush in the middle of an activation
  task automatic interrupt(input integer use_reset);
    while (done_events < kill_event) @(negedge clk);
    repeat ($urandom_range(0, n_points)) @(negedge clk);
    $display("%s at cycle %0d after %0d done pulses", use_reset ? "reset" : "flush", cycle, done_events);
    kill = 1'b1;
    if (use_reset) begin
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
    end else begin
      flush = 1'b1;
      @(negedge clk);
      flush = 1'b0;
    end
  endtask

  // Stimulus
  integer fd, code, e, t, lane, w, cut, use_reset, s_shift, s_largest, s_gain, fi, ff;
  integer ex, ey, cnt, zed;
  reg [44:0] sp, fp;
  reg [31:0] word_want;
  initial begin
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("CUT=%d", cut)) cut = 0;
    fd = $fopen({cases, "/plan.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: no plan in %s", cases);
      $finish;
    end
    code = $fscanf(fd, "%d %d %d %d %d", log2n, log2k, thr, epochs, log2p);
    n_points = 1 << log2n;
    k_phases = 1 << log2k;
    per_phase = (2 << log2p) + 1;
    frames = per_phase * k_phases;
    $readmemh({cases, "/wipe.hex"}, wipe_beats);
    $readmemh({cases, "/window.hex"}, window_beats);
    $readmemh({cases, "/kept.hex"}, kept_beats);
    $readmemh({cases, "/spectrum.hex"}, spectrum_words);
    $readmemh({cases, "/time.hex"}, time_words);
    $readmemh({cases, "/capture.hex"}, capture_words);
    $display("excision test: N %0d K %0d P %0d thr %0d, %0d activations", n_points, k_phases,
             1 << log2p, thr, epochs);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (e = 0; e < epochs; e = e + 1) begin
      epoch = e;
      code = $fscanf(fd, "%d %d %d", expect_shift, expect_largest, expect_gain);
      for (t = 0; t < frames; t = t + 1) begin
        code = $fscanf(fd, "%d %d %h %h %h %h %d %d", fi, ff, ex, ey, sp, fp, cnt, zed);
        forward_exp[per_phase*fi+ff] = ex;
        inverse_exp[per_phase*fi+ff] = ey;
        expect_power[per_phase*fi+ff] = sp;
        expect_floor[per_phase*fi+ff] = fp;
        expect_count[per_phase*fi+ff] = cnt;
        expect_zeroed[per_phase*fi+ff] = zed;
      end
      for (w = 0; w < 2 * LANE_WORDS; w = w + 1) if (w % LANE_WORDS < 16'h2000) mem[w] = 32'hDEAD0000 + w;
      // An interrupted first try, then the full activation
      if (cut != 0 && e == 0) begin
        use_reset = cut == 2;
        kill_event = done_events + $urandom_range(1, 3 * frames);
        fork
          activation();
          interrupt(use_reset);
        join
        while (engine_queue.size() != 0) void'(engine_queue.pop_front());
        repeat (4) @(negedge clk);
        kill = 1'b0;
        if (m_fr_valid || m_mem_req != 0 || m_cap_req || m_done != 0) fail("outputs busy after the interrupt");
        checks = checks + 1;
      end
      power_dones = 0;
      scan_dones = 0;
      inverse_dones = 0;
      pack_dones = 0;
      forward_frames = 0;
      inverse_frames = 0;
      cap_writes = 0;
      @(negedge clk);
      activation();
      repeat (30) @(negedge clk);
      // Every stage of the activation
      if (power_dones != frames || scan_dones != frames || inverse_dones != frames || pack_dones != k_phases)
        fail($sformatf("done pulses %0d %0d %0d %0d", power_dones, scan_dones, inverse_dones, pack_dones));
      if (cap_writes != ((2 << log2p) + 2) * n_points * k_phases / 4)
        fail($sformatf("%0d capture writes", cap_writes));
      for (t = 0; t < frames; t = t + 1) begin
        if (dut.power_reg[t] !== expect_power[t])
          fail($sformatf("frame %0d power sum %h expected %h", t, dut.power_reg[t], expect_power[t]));
        if (dut.floor_reg[t] !== expect_floor[t])
          fail($sformatf("frame %0d floor sum %h expected %h", t, dut.floor_reg[t], expect_floor[t]));
        if (dut.count_reg[t] !== expect_count[t][14:0])
          fail($sformatf("frame %0d floor count %0d expected %0d", t, dut.count_reg[t], expect_count[t]));
        checks = checks + 3;
      end
      for (lane = 0; lane < 2; lane = lane + 1)
      for (w = 0; w < 8192; w = w + 1) begin
        // Lane 0 holds the even blocks 0 to P of a channel, lane 1 the odd ones
        if (w % 4096 < (lane == 0 ? (1 << log2p) / 2 + 1 : ((1 << log2p) + 1) / 2) * n_points * k_phases / 4)
        begin
          word_want = capture_words[e*CAPTURE_WORDS+lane*8192+w];
          if (mem[lane*LANE_WORDS+w] !== word_want)
            fail($sformatf("cleaned capture lane %0d word %h: %h expected %h", lane, w,
                           mem[lane*LANE_WORDS+w], word_want));
          checks = checks + 1;
        end
      end
      if (res_shift !== expect_shift[4:0])
        fail($sformatf("shift %0d expected %0d", res_shift, expect_shift));
      if (res_zeroed !== expect_largest[14:0])
        fail($sformatf("largest zeroed count %0d expected %0d", res_zeroed, expect_largest));
      checks = checks + 2;
      $display("activation %0d at cycle %0d: shift %0d, largest zeroed %0d, %0d errors so far", e, cycle,
               res_shift, res_zeroed, errors);
      repeat ($urandom_range(0, 50)) @(negedge clk);
    end
    $fclose(fd);
    $display("%0d checks", checks);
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
