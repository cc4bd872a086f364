// Sample ingress testbench
`include "xt_defs.vh"

module tb_xt_ingress;
  localparam TW = `XT_TIME_W;
  localparam LATENCY = 4;
  localparam RING = 8;

  localparam MODE_REQUANT = 0;
  localparam MODE_CAPTURE = 1;
  localparam MODE_DROP = 2;
  localparam MODE_ABORT = 3;
  localparam MODE_RESET = 4;
  localparam MODE_RESTART = 5;
  localparam START_GUARD = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg tvalid = 1'b0;
  wire tready;
  reg [15:0] tdata = '0;
  reg [3:0] tuser = '0;
  reg tlast = 1'b0;
  reg [2:0] requant_shift = '0;
  reg cap_arm = 1'b0;
  reg [2:0] cap_link = '0;
  reg [3:0] cap_log2n = 4'd10;
  reg [1:0] cap_log2k = '0;
  reg [1:0] cap_log2p = '0;
  reg cap_abort = 1'b0;
  wire cap_start;
  wire [TW-1:0] cap_time;
  wire cap_half;
  wire cap_done;
  wire cap_drop;
  wire slot_start;
  wire [2:0] slot_link;
  wire [TW-1:0] sample_time;
  wire sat_event;
  wire m_trk_valid;
  wire [15:0] m_trk_sample;
  wire [2:0] m_trk_link;
  wire m_trk_active;
  wire m_trk_first;
  wire m_trk_last;
  wire [TW-1:0] m_trk_time;
  wire m_mem_req;
  wire m_mem_we;
  wire [16:0] m_mem_addr;
  wire [31:0] m_mem_wdata;

  always #1 clk = ~clk;

  xt_ingress dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axis_sample_tvalid(tvalid),
      .s_axis_sample_tready(tready),
      .s_axis_sample_tdata (tdata),
      .s_axis_sample_tuser (tuser),
      .s_axis_sample_tlast (tlast),
      .requant_shift       (requant_shift),
      .cap_arm             (cap_arm),
      .cap_link            (cap_link),
      .cap_log2n           (cap_log2n),
      .cap_log2k           (cap_log2k),
      .cap_log2p           (cap_log2p),
      .cap_abort           (cap_abort),
      .cap_start           (cap_start),
      .cap_time            (cap_time),
      .cap_half            (cap_half),
      .cap_done            (cap_done),
      .cap_drop            (cap_drop),
      .slot_start          (slot_start),
      .slot_link           (slot_link),
      .sample_time         (sample_time),
      .sat_event           (sat_event),
      .m_trk_valid         (m_trk_valid),
      .m_trk_sample        (m_trk_sample),
      .m_trk_link          (m_trk_link),
      .m_trk_active        (m_trk_active),
      .m_trk_first         (m_trk_first),
      .m_trk_last          (m_trk_last),
      .m_trk_time          (m_trk_time),
      .m_mem_req           (m_mem_req),
      .m_mem_we            (m_mem_we),
      .m_mem_addr          (m_mem_addr),
      .m_mem_wdata         (m_mem_wdata)
  );

  // Expected outputs of one cycle
  typedef struct {
    bit trk_valid;
    bit [15:0] trk_sample;
    bit [2:0] trk_link;
    bit trk_active;
    bit trk_first;
    bit trk_last;
    bit [TW-1:0] trk_time;
    bit sat;
    bit cap_start;
    bit [TW-1:0] cap_time;
    bit cap_half;
    bit cap_done;
    bit cap_drop;
    bit mem_req;
    bit [16:0] mem_addr;
    bit [31:0] mem_wdata;
  } expect_t;

  expect_t expected[RING];
  reg [7:0] requant_table[0:2047];

  // Settings
  int mode;
  int seed;
  int gap_pct;
  int captures_wanted;
  int fixed_log2n;
  int fixed_log2k;
  int fixed_log2p;
  string cases;

  // Model state
  longint cycle = 0;
  bit [TW-1:0] model_time = '0;
  bit prev_active = 0;
  bit [2:0] prev_link = '0;
  bit prev_last = 0;
  int model_shift = 0;
  bit running = 0;
  int run_n;
  int run_k;
  int run_p;
  int run_link;
  int run_index;
  bit [7:0] run_samples[$];
  bit [TW-1:0] held_cap_time = '0;
  longint guard_end = -1;
  bit [2:0] held_slot_link = '0;

  // Scoreboard of the words written by the design
  bit [31:0] image[int];
  int image_writes = 0;
  bit image_open = 0;
  bit [7:0] image_samples[$];
  int image_n;
  int image_k;
  int image_p;

  // Counters
  longint checks = 0;
  int errors = 0;
  int starts_seen = 0;
  int dones_seen = 0;
  int halves_seen = 0;
  int late_ends = 0;
  bit half_open = 0;
  int late_abort_index = -1;
  int late_only;
  int drops_seen = 0;
  int aborts_sent = 0;
  int resets_sent = 0;
  longint sat_seen = 0;
  longint sat_expected = 0;
  longint writes_seen = 0;
  longint beats_sent = 0;
  bit watchdog_armed = 1;
  bit drive_rst = 1'b0;
  longint start_cycle = 0;
  int abort_delay = 0;

  // Sequencer state
  bit seq_busy = 0;
  int rearm_wait = 0;
  int captures_started = 0;
  bit restart_answer = 0;
  bit answer_due = 0;
  int restart_cases = 0;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  task automatic check_equal(input string name, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s is %h, expected %h", name, got, want));
  endtask

  function automatic void clear_slot(int slot);
    expected[slot] = '{default: 0};
  endfunction

  // Drop capture results from the cycle after an abort on
  function automatic void cancel_capture(longint from_cycle);
    for (longint c = from_cycle; c < from_cycle + RING - 1; c++) begin
      expected[c%RING].cap_start = 0;
      expected[c%RING].cap_half  = 0;
      expected[c%RING].cap_done  = 0;
      expected[c%RING].cap_drop  = 0;
      expected[c%RING].mem_req   = 0;
      expected[c%RING].mem_addr  = 0;
      expected[c%RING].mem_wdata = 0;
    end
  endfunction

  // Check the outputs of the current cycle
  task automatic check_outputs();
    int slot;
    slot = cycle % RING;
    check_equal("tready", tready, rst_n);
    check_equal("sample_time", sample_time, model_time);
    check_equal("m_trk_valid", m_trk_valid, expected[slot].trk_valid);
    check_equal("m_trk_sample", m_trk_sample, expected[slot].trk_sample);
    check_equal("m_trk_link", m_trk_link, expected[slot].trk_link);
    check_equal("m_trk_active", m_trk_active, expected[slot].trk_active);
    check_equal("m_trk_first", m_trk_first, expected[slot].trk_first);
    check_equal("m_trk_last", m_trk_last, expected[slot].trk_last);
    check_equal("m_trk_time", m_trk_time, expected[slot].trk_time);
    check_equal("slot_start", slot_start, expected[slot].trk_first);
    if (expected[slot].trk_first) held_slot_link = expected[slot].trk_link;
    check_equal("slot_link", slot_link, held_slot_link);
    check_equal("sat_event", sat_event, expected[slot].sat);
    check_equal("cap_start", cap_start, expected[slot].cap_start);
    if (expected[slot].cap_start) held_cap_time = expected[slot].cap_time;
    check_equal("cap_time", cap_time, held_cap_time);
    check_equal("cap_half", cap_half, expected[slot].cap_half);
    check_equal("cap_done", cap_done, expected[slot].cap_done);
    check_equal("cap_drop", cap_drop, expected[slot].cap_drop);
    check_equal("m_mem_req", m_mem_req, expected[slot].mem_req);
    check_equal("m_mem_we", m_mem_we, expected[slot].mem_req);
    check_equal("m_mem_addr", m_mem_addr, expected[slot].mem_addr);
    check_equal("m_mem_wdata", m_mem_wdata, expected[slot].mem_wdata);
    sat_seen += sat_event;
    sat_expected += expected[slot].sat;
    starts_seen += cap_start;
    dones_seen += cap_done;
    halves_seen += cap_half;
    drops_seen += cap_drop;
    scoreboard();
    clear_slot(slot);
  endtask

  // Collect the written words and check each finished capture
  task automatic scoreboard();
    if (cap_start) begin
      image.delete();
      image_writes = 0;
      image_open   = 1;
      half_open    = 0;
    end
    if (cap_half) begin
      checks++;
      if (!image_open || half_open || !m_mem_req) fail("cap_half outside a capture write or twice");
      half_open = 1;
    end
    if (m_mem_req) begin
      writes_seen++;
      image_writes++;
      checks++;
      if (!image_open) fail("write outside a capture");
      if (image.exists(m_mem_addr)) fail($sformatf("word %h written twice", m_mem_addr));
      image[m_mem_addr] = m_mem_wdata;
    end
    if (cap_drop) begin
      image_open = 0;
      late_ends += half_open;
      half_open = 0;
    end
    if (cap_done) begin
      image_open = 0;
      check_equal("cap_half before cap_done", half_open, 1);
      half_open = 0;
      check_image();
    end
  endtask

  // Place every sample by the layout formula and compare with the image
  task automatic check_image();
    int n;
    int k;
    int total;
    int c;
    int i;
    int m;
    int address;
    int p;
    bit [7:0] got;
    n = image_n;
    k = image_k;
    p = image_p;
    total = 2 * (p + 1) * n * k;
    check_equal("capture words", image_writes, total / 4);
    for (int s = 0; s < total; s++) begin
      address = layout_address(s, n, k, p);
      checks++;
      if (!image.exists(address)) begin
        fail($sformatf("sample %0d: word %h never written", s, address));
        break;
      end
      got = image[address][8*layout_byte(s, n, k, p)+:8];
      if (got !== capture_sample(s)) begin
        fail($sformatf(
             "sample %0d at %h byte %0d is %h, expected %h",
             s,
             address,
             layout_byte(
                 s, n, k, p
             ),
             got,
             capture_sample(
                 s
             )
             ));
        break;
      end
    end
    $display("cycle %0d: capture N=%0d K=%0d P=%0d checked, %0d words", cycle, n, k, p,
             image_writes);
  endtask

  // Capture layout of the interface specification: channel, phase, position, block
  function automatic int layout_address(int s, int n, int k, int p);
    int c;
    int i;
    int m;
    int b;
    c = s / ((p + 1) * n * k);
    i = s % k;
    m = (s % ((p + 1) * n * k)) / k;
    b = m / n;
    return ((b % 2) << 16) | (c * 'h1000 + (b / 2) * (n * k / 4) + i * (n / 4) + (m % n) / 4);
  endfunction

  function automatic int layout_byte(int s, int n, int k, int p);
    return ((s % ((p + 1) * n * k)) / k) % 4;
  endfunction

  // Compare the layout above with the bit-exact model's at every legal size
  task automatic check_layout_model();
    int fd;
    int count;
    int log2n;
    int log2k;
    int log2p;
    int s;
    int lane;
    int address;
    int byte_index;
    int half;
    int done;
    int n;
    int k;
    int p;
    fd = $fopen({cases, "/layout.txt"}, "r");
    if (fd == 0) begin
      fail("no model layout");
      return;
    end
    void'($fscanf(fd, "%d", count));
    for (int line = 0; line < count; line++) begin
      void'($fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          log2n,
          log2k,
          log2p,
          s,
          lane,
          address,
          byte_index,
          half,
          done
      ));
      n = 1 << log2n;
      k = 1 << log2k;
      p = 1 << log2p;
      check_equal($sformatf("layout of sample %0d at N %0d K %0d P %0d", s, n, k, p),
                  layout_address(s, n, k, p), (lane << 16) | address);
      check_equal("layout byte", layout_byte(s, n, k, p), byte_index);
      check_equal("sample of cap_half", (p + 1) * n * k - 1, half);
      check_equal("sample of cap_done", 2 * (p + 1) * n * k - 1, done);
    end
    $fclose(fd);
    if (count == 0) fail("empty model layout");
    $display("capture layout agrees with the model at %0d samples", count);
  endtask

  function automatic bit [7:0] capture_sample(int s);
    return (s < image_samples.size()) ? image_samples[s] : 8'hxx;
  endfunction

  // Advance the model with the inputs of this cycle
  task automatic model_step();
    int slot;
    bit first;
    bit active;
    bit [2:0] link;
    bit [7:0] entry_i;
    bit [7:0] entry_q;
    bit [7:0] sample;
    bit in_capture;
    int run_total;
    slot = (cycle + LATENCY) % RING;

    if (!rst_n) begin
      for (int n = 1; n < RING; n++) clear_slot((cycle + n) % RING);
      model_time = '0;
      prev_active = 0;
      prev_link = '0;
      prev_last = 0;
      model_shift = 0;
      running = 0;
      held_cap_time = '0;
      held_slot_link = '0;
      image_open = 0;
      guard_end = -1;
      return;
    end

    // An abort in the cycle after a start beat keeps that start from guarding the next ones
    if (cap_abort) begin
      cancel_capture(cycle + 1);
      running = 0;
      image_open = 0;
      if (start_cycle == cycle - 1) guard_end = -1;
    end

    if (!tvalid) return;

    // Slot decode and requantization
    active = tuser[3];
    link   = tuser[2:0];
    first  = active && (!prev_active || prev_link != link || prev_last);
    if (first) model_shift = (requant_shift > 4) ? 4 : requant_shift;
    entry_i = requant_table[model_shift*256+tdata[7:0]];
    entry_q = requant_table[model_shift*256+tdata[15:8]];
    sample = {entry_q[3:0], entry_i[3:0]};
    expected[slot].trk_valid = 1;
    expected[slot].trk_sample = tdata;
    expected[slot].trk_link = link;
    expected[slot].trk_active = active;
    expected[slot].trk_first = first;
    expected[slot].trk_last = active && tlast;
    expected[slot].trk_time = model_time;
    expected[slot].sat = active && (entry_i[4] || entry_q[4]);

    // Capture membership
    in_capture = 0;
    if (running) begin
      if (active && !first && link == run_link) in_capture = 1;
      else begin
        expected[slot].cap_drop = 1;
        running = 0;
      end
    end else if (first && cap_arm && link == cap_link && cycle > guard_end) begin
      running = 1;
      guard_end = cycle + START_GUARD;
      run_n = 1 << cap_log2n;
      run_k = 1 << cap_log2k;
      run_p = 1 << cap_log2p;
      run_link = link;
      run_index = 0;
      run_samples.delete();
      start_cycle = cycle;
      abort_delay = ($urandom_range(3) != 0) ? $urandom_range(1, 6) : 0;
      if (late_only) abort_delay = 0;
      // Abort some captures near or after the end of channel 1, every one with +late_abort=1
      late_abort_index = -1;
      if ($urandom_range(2) == 0 || late_only) begin
        late_abort_index = (run_p + 1) * run_n * run_k + $urandom_range(8) - 4;
        if ($urandom_range(1) != 0) late_abort_index += $urandom_range(run_n * run_k);
      end
      expected[slot].cap_start = 1;
      expected[slot].cap_time = model_time;
      in_capture = 1;
    end

    // Capture layout
    if (in_capture) begin
      run_samples.push_back(sample);
      run_total = 2 * (run_p + 1) * run_n * run_k;
      if (layout_byte(run_index, run_n, run_k, run_p) == 3) begin
        expected[slot].mem_req = 1;
        expected[slot].mem_addr = layout_address(run_index, run_n, run_k, run_p);
        expected[slot].mem_wdata = {
          sample,
          run_samples[run_index-run_k],
          run_samples[run_index-2*run_k],
          run_samples[run_index-3*run_k]
        };
      end
      if (run_index == run_total - 1) begin
        expected[slot].cap_done = 1;
        running = 0;
        image_samples = run_samples;
        image_n = run_n;
        image_k = run_k;
        image_p = run_p;
      end else if (tlast) begin
        expected[slot].cap_drop = 1;
        running = 0;
      end else if (run_index == run_total / 2 - 1) begin
        expected[slot].cap_half = 1;
      end
      run_index++;
    end

    prev_active = active;
    prev_link   = link;
    prev_last   = tlast;
    model_time++;
  endtask

  // Act as the sequencer for the capture command
  task automatic sequencer();
    bit random_abort;
    bit early_abort;
    bit late_abort;
    cap_abort = 1'b0;
    // Lower cap_arm in the cycle after cap_start, as the sequencer does, or keep it high
    if (mode == MODE_RESTART) begin
      if (answer_due) cap_arm = 1'b0;
      answer_due = cap_start && restart_answer;
      return;
    end
    if (cap_start) begin
      cap_arm = 1'b0;
      captures_started++;
    end
    if (cap_done || cap_drop) begin
      seq_busy   = 0;
      rearm_wait = $urandom_range(200);
    end
    if (!seq_busy && captures_started < captures_wanted) begin
      if (rearm_wait > 0) rearm_wait--;
      else begin
        seq_busy  = 1;
        cap_arm   = 1'b1;
        cap_log2n = (fixed_log2n > 0) ? fixed_log2n : 10 + $urandom_range(3);
        cap_log2p = (fixed_log2p >= 0) ? fixed_log2p : $urandom_range(2);
        cap_log2k = (fixed_log2k >= 0) ? fixed_log2k : $urandom_range(2);
        // Keep K*P within 4 and N*K*P within 16,384
        while (cap_log2k + cap_log2p > 2 || cap_log2n + cap_log2k + cap_log2p > 14) begin
          if (cap_log2k > 0 && fixed_log2k < 0) cap_log2k--;
          else if (cap_log2p > 0) cap_log2p--;
          else cap_log2k--;
        end
      end
    end
    // Abort now and then while a capture is armed or running
    random_abort = ($urandom_range(7999) == 0) && !late_only;
    early_abort  = (abort_delay > 0) && (cycle - start_cycle == abort_delay);
    late_abort   = running && (run_index == late_abort_index);
    if (mode == MODE_ABORT && seq_busy && (random_abort || early_abort || late_abort)) begin
      late_ends += half_open;
      half_open = 0;
      cap_abort = 1'b1;
      cap_arm = 1'b0;
      seq_busy = 0;
      rearm_wait = $urandom_range(50);
      aborts_sent++;
      captures_started++;
    end
  endtask

  // One clock cycle with the given beat
  task automatic tick(input bit valid, input bit [15:0] data, input bit [3:0] user, input bit last);
    @(negedge clk);
    check_outputs();
    sequencer();
    rst_n  = drive_rst;
    tvalid = valid;
    tdata  = data;
    tuser  = user;
    tlast  = last;
    model_step();
    cycle++;
  endtask

  // Send one beat after random idle cycles
  task automatic send(input bit [15:0] data, input bit [3:0] user, input bit last);
    while ($urandom_range(99) < gap_pct) tick(0, $urandom(), $urandom(), $urandom());
    tick(1, data, user, last);
    beats_sent++;
  endtask

  // Hold reset with random stimulus on the bus
  task automatic reset_for(input int count);
    drive_rst = 1'b0;
    for (int n = 0; n < count; n++) tick($urandom_range(1), $urandom(), $urandom(), $urandom());
    drive_rst = 1'b1;
    seq_busy  = 0;
    cap_arm   = 1'b0;
  endtask

  // One slot of a link; ends with tlast, a link change or an idle beat
  task automatic send_slot(input int link, input int length, input bit with_last);
    for (int n = 0; n < length; n++)
      send($urandom(), {1'b1, link[2:0]}, with_last && n == length - 1);
  endtask

  task automatic send_idle(input int count);
    for (int n = 0; n < count; n++) send($urandom(), {1'b0, 3'($urandom())}, $urandom_range(1));
  endtask

  // Slot starts of the armed link in the cycles after a start whose slot ended at once
  task automatic run_restarts();
    int fd;
    int count;
    int answer;
    int first_len;
    int ender;
    int ender_len;
    int starts_wanted;
    int starts_before;
    bit [2:0] other;
    fd = $fopen({cases, "/restart.txt"}, "r");
    if (fd == 0) begin
      fail("no restart cases");
      return;
    end
    void'($fscanf(fd, "%d", count));
    cap_link = 3'd2;
    other = 3'd5;
    for (int line = 0; line < count; line++) begin
      if ($fscanf(
              fd, "%d %d %d %d %d", answer, first_len, ender, ender_len, starts_wanted
          ) != 5) begin
        fail($sformatf("restart case %0d unreadable", line));
        break;
      end
      restart_answer = answer[0];
      answer_due = 0;
      cap_arm = 1'b1;
      starts_before = starts_seen;

      // Drive the beats of the case in consecutive cycles
      for (int n = 0; n < 4; n++) tick(1, $urandom(), {1'b0, other}, 1'b0);
      for (int n = 0; n < first_len; n++) begin
        tick(1, $urandom(), {1'b1, cap_link}, ender == 0 && n == first_len - 1);
      end
      for (int n = 0; n < ender_len; n++) tick(1, $urandom(), {ender != 2, other}, 1'b0);
      for (int n = 0; n < 8; n++) tick(1, $urandom(), {1'b1, cap_link}, n == 7);
      for (int n = 0; n < 12; n++) tick(1, $urandom(), {1'b0, other}, 1'b0);
      beats_sent += 24 + first_len + ender_len;

      check_equal($sformatf(
                  "capture starts with %s, first slot %0d beats, %0d beats of %s",
                  answer ? "cap_arm answered" : "cap_arm held",
                  first_len,
                  ender_len,
                  (ender == 2) ? "idle" : (ender == 0) ? "another link after tlast" : "another link"
                  ), starts_seen - starts_before, starts_wanted);
      restart_cases++;
    end
    $fclose(fd);
    cap_arm = 1'b0;
    $display("%0d restart cases", restart_cases);
  endtask

  // Capture length of the command now in force
  function automatic int capture_length();
    return (2 + (2 << cap_log2p)) << (cap_log2n + cap_log2k);
  endfunction

  // Every 8-bit value at every shift, twice, with shift changes inside slots
  task automatic run_requant();
    for (int shift = 0; shift < 8; shift++) begin
      requant_shift = shift;
      send_idle(3);
      for (int x = 0; x < 256; x++) begin
        send({8'(255 - x), 8'(x)}, {1'b1, 3'(shift)}, x == 255);
        // Change the register inside the slot, which must not apply yet
        if (x == 100) requant_shift = 7 - shift;
        if (x == 200) requant_shift = shift;
      end
      for (int x = 0; x < 256; x++) send({8'(x), 8'(x + 37)}, {1'b1, 3'(shift + 1)}, 1'b0);
      send_idle(2);
    end
  endtask

  // Slots of the target link long enough to complete, between other traffic
  task automatic run_captures(input bit short_slots);
    int length;
    int kind;
    int guard;
    guard = 0;
    while (captures_started < captures_wanted && guard < 200) begin
      guard++;
      send_idle($urandom_range(20));
      if ($urandom_range(3) == 0)
        send_slot((cap_link + 1) % 8, $urandom_range(1, 40), $urandom_range(1));
      send_idle($urandom_range(5));
      length = capture_length();
      if (short_slots) length = $urandom_range(1, length - 1);
      else length = length + $urandom_range(0, 50);
      if (short_slots && $urandom_range(3) == 0) length = $urandom_range(1, 8);
      // End some slots on the last sample of channel 1 or just after it
      if (short_slots && $urandom_range(3) == 0) length = capture_length() / 2 + $urandom_range(1);
      kind = $urandom_range(2);
      requant_shift = $urandom_range(7);
      send_slot(cap_link, length, kind == 0);
      // End the slot by a link change or an idle beat
      if (kind == 1) send_slot((cap_link + 3) % 8, $urandom_range(1, 10), 1'b1);
      if (mode == MODE_RESET && $urandom_range(1) == 0) begin
        // Reset in the middle of a running capture
        send_idle(2);
        cap_arm  = 1'b1;
        seq_busy = 1;
        send_slot(cap_link, $urandom_range(1, 1000), 1'b0);
        resets_sent++;
        reset_for($urandom_range(1, 4));
        // Accept a slot start in the first cycle out of reset
        cap_arm  = 1'b1;
        seq_busy = 1;
        tick(1, $urandom(), {1'b1, cap_link}, 1'b0);
        beats_sent++;
        send_slot(cap_link, capture_length() + 5, 1'b1);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%d", mode)) mode = MODE_CAPTURE;
    if (!$value$plusargs("gap=%d", gap_pct)) gap_pct = 20;
    if (!$value$plusargs("captures=%d", captures_wanted)) captures_wanted = 3;
    if (!$value$plusargs("log2n=%d", fixed_log2n)) fixed_log2n = 0;
    if (!$value$plusargs("log2k=%d", fixed_log2k)) fixed_log2k = -1;
    if (!$value$plusargs("log2p=%d", fixed_log2p)) fixed_log2p = 0;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("late_abort=%d", late_only)) late_only = 0;
    void'($urandom(seed));
    if (mode == MODE_REQUANT) captures_wanted = 0;
    $display("ingress test, mode %0d, seed %0d, gap %0d%%, %0d captures", mode, seed, gap_pct,
             captures_wanted);
    $readmemh({cases, "/requant.hex"}, requant_table);
    if (requant_table[2047] !== 8'h00 && requant_table[2047] !== 8'h0f)
      fail("requantization table not loaded");
    check_layout_model();
    for (int s = 0; s < RING; s++) clear_slot(s);
    cap_link = 3'($urandom_range(7));

    // Reset with traffic on the bus
    reset_for(5);

    case (mode)
      MODE_REQUANT: begin
        captures_wanted = 0;
        run_requant();
      end
      MODE_DROP: run_captures(1);
      MODE_RESTART: run_restarts();
      default: run_captures(0);
    endcase

    // Drain the pipeline
    for (int n = 0; n < 10; n++) tick(0, '0, '0, 1'b0);

    $display("%0d beats, %0d checks, %0d starts, %0d done, %0d dropped, %0d aborts, %0d resets",
             beats_sent, checks, starts_seen, dones_seen, drops_seen, aborts_sent, resets_sent);
    $display("%0d words written, %0d saturated samples", writes_seen, sat_seen);
    $display("%0d captures with channel 1 complete, %0d of them ended by a drop or an abort",
             halves_seen, late_ends);
    if (mode == MODE_REQUANT && sat_seen == 0) fail("no saturation seen");
    check_equal("saturated sample count", sat_seen, sat_expected);
    if ((mode == MODE_CAPTURE || mode == MODE_RESET) && dones_seen == 0) fail("no capture done");
    if (mode == MODE_DROP && drops_seen == 0) fail("no capture dropped");
    if (mode == MODE_ABORT && aborts_sent == 0) fail("no abort sent");
    if ((mode == MODE_DROP || mode == MODE_ABORT) && late_ends == 0)
      fail("no capture ended after channel 1 was complete");
    if (mode == MODE_RESET && resets_sent == 0) fail("no reset sent");
    if (mode == MODE_RESTART && restart_cases == 0) fail("no restart case run");
    watchdog_armed = 0;
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d mismatches", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(2 * 3000000);
    if (watchdog_armed) begin
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
