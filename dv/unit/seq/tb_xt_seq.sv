// Sequencer unit testbench
`include "xt_defs.vh"

module tb_xt_seq;

  localparam int LINKS = 8;
  localparam int S_SEARCH = 6;
  localparam int S_VERIFY = 9;

  // Clock and reset
  bit clk = 1'b0;
  bit rst_n = 1'b0;
  always #1 clk = ~clk;
  longint now = 0;
  always @(posedge clk) now <= now + 1;

  // Test settings
  string test_name;
  int seed;
  int errors = 0;
  int checks = 0;
  int eng_lat = -1;
  int wr_delay = 12;
  int pk_delay = 30;
  int ver_delay = 3000;
  int prep_delay[3] = '{20, 40, 20};
  int slot_len = 40000;
  longint cap_cycles = 0;
  int slot_gap = 200;
  int slot_links[$];
  longint watchdog = 4000000;

  // DUT ports
  logic job_submit = 0;
  logic [`XT_JOB_W-1:0] job = '0;
  logic job_abort = 0;
  logic [2:0] job_abort_link = 0;
  logic [LINKS*`XT_CODE_CFG_W-1:0] code_cfg_all = '0;
  wire job_answer, job_accept;
  wire [`XT_REASON_W-1:0] job_reason;
  wire [LINKS*3-1:0] link_state;
  wire engine_busy;
  wire res_valid;
  wire [`XT_RES_W-1:0] res;
  wire cap_arm;
  wire [2:0] cap_link;
  wire [3:0] cap_log2n;
  wire [1:0] cap_log2k;
  wire [1:0] cap_log2p;
  wire [1:0] cfg_log2p;
  wire cap_abort;
  logic cap_start = 0, cap_half = 0, cap_done = 0, cap_drop = 0;
  logic [47:0] cap_time = 0;
  wire [`XT_BANKS*3-1:0] bank_owner;
  logic [5:0] mem_err_pulse = 0;
  wire [2:0] m_prep_valid;
  logic [2:0] s_prep_ready;
  wire [3*128-1:0] m_prep_desc;
  logic [2:0] s_prep_done;
  wire [2:0] m_go, m_flush;
  wire [`XT_JOB_W-1:0] job_active;
  wire [79:0] code_cfg_active;
  wire eng_in_valid, eng_in_first, eng_in_last;
  wire [31:0] eng_in_data0, eng_in_data1;
  wire [127:0] eng_in_desc;
  wire [  7:0] eng_in_exp;
  logic eng_valid = 0, eng_first = 0, eng_last = 0;
  logic [127:0] eng_desc = 0;
  logic done_valid = 0;
  logic [127:0] done_desc = 0;
  logic cell_valid = 0, cell_candidate = 0;
  logic [15:0] cell_step = 0;
  logic [ 7:0] cell_bin = 0;
  wire verify_grant, verify_abort;
  logic vdone_valid = 0, vdone_confirmed = 0;
  logic [2:0] src_valid = 0, src_first = 0, src_last = 0;
  logic [7:0] cell_bin_hold = 0;
  logic [3*128-1:0] src_desc = '0;

  // Tracker side, idle in these tests
  logic [`XT_LINKS-1:0] trk_tracked = '0;
  logic ho_done = 1'b0;
  wire ho_valid;
  wire [`XT_HO_W-1:0] ho_cmd;

  xt_seq dut (
      .clk(clk),
      .rst_n(rst_n),
      .job_submit(job_submit),
      .job(job),
      .job_abort(job_abort),
      .job_abort_link(job_abort_link),
      .code_cfg_all(code_cfg_all),
      .trk_tracked(trk_tracked),
      .ho_valid(ho_valid),
      .ho_cmd(ho_cmd),
      .ho_done(ho_done),
      .job_answer(job_answer),
      .job_accept(job_accept),
      .job_reason(job_reason),
      .link_state(link_state),
      .engine_busy(engine_busy),
      .res_valid(res_valid),
      .res(res),
      .cap_arm(cap_arm),
      .cap_link(cap_link),
      .cap_log2n(cap_log2n),
      .cap_log2k(cap_log2k),
      .cap_log2p(cap_log2p),
      .cap_abort(cap_abort),
      .cap_start(cap_start),
      .cap_time(cap_time),
      .cap_half(cap_half),
      .cap_done(cap_done),
      .cap_drop(cap_drop),
      .bank_owner(bank_owner),
      .mem_err_pulse(mem_err_pulse),
      .m_prep_valid(m_prep_valid),
      .s_prep_ready(s_prep_ready),
      .m_prep_desc(m_prep_desc),
      .s_prep_done(s_prep_done),
      .m_go(m_go),
      .m_flush(m_flush),
      .job_active(job_active),
      .code_cfg_active(code_cfg_active),
      .cfg_log2p(cfg_log2p),
      .s_fr_valid(eng_in_valid),
      .s_fr_last(eng_in_last),
      .s_eng_valid(eng_valid),
      .s_eng_last(eng_last),
      .s_done_valid(done_valid),
      .s_done_desc(done_desc),
      .s_cell_valid(cell_valid),
      .s_cell_step(cell_step),
      .s_cell_bin(cell_bin),
      .s_cell_candidate(cell_candidate),
      .verify_grant(verify_grant),
      .verify_abort(verify_abort),
      .s_vdone_valid(vdone_valid),
      .s_vdone_confirmed(vdone_confirmed),
      .s_vdone_chips(25'h123456),
      .s_vdone_frac(8'h5A),
      .s_vdone_segment(8'hFD),
      .s_vdone_ns(3'd3),
      .s_vdone_bin(cell_bin_hold),
      .s_vdone_fcw(32'hCAFE0001),
      .s_vdone_metric(32'h00BEEF00)
  );

  xt_frame_mux u_mux (
      .clk(clk),
      .rst_n(rst_n),
      .s_fr_valid(src_valid),
      .s_fr_first(src_first),
      .s_fr_last(src_last),
      .s_fr_data0('0),
      .s_fr_data1('0),
      .s_fr_desc(src_desc),
      .s_fr_exp('0),
      .m_fr_valid(eng_in_valid),
      .m_fr_first(eng_in_first),
      .m_fr_last(eng_in_last),
      .m_fr_data0(eng_in_data0),
      .m_fr_data1(eng_in_data1),
      .m_fr_desc(eng_in_desc),
      .m_fr_exp(eng_in_exp)
  );

  // Report a failed check
  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", now, msg);
  endtask

  task automatic check(input bit ok, input string msg);
    checks++;
    if (!ok) fail(msg);
  endtask

  // Current job settings, as the model sees them
  int j_link, j_log2n, j_f, j_log2k, j_nth, j_bins;
  longint j_step, j_win, j_span, j_ref, j_len, j_budget;
  longint j_center, j_stepfcw;
  int j_log2p;
  int j_n, j_k, j_p, j_kp, j_s, j_slots_max;
  bit j_kept;

  function automatic longint umod(longint a, longint m);
    longint r = a % m;
    if (r < 0) r += m;
    return r;
  endfunction

  function automatic logic [`XT_JOB_W-1:0] make_job(
      int link, int log2n, int f, int log2k, int nth, longint step, longint win, longint span,
      longint ref_time, longint center, longint stepfcw, int nbins, int excl, int thr,
      longint budget, int log2p = 0);
    logic [`XT_JOB_W-1:0] v = '0;
    v[`XT_JOB_LINK] = link[2:0];
    v[`XT_JOB_LOG2N] = log2n[3:0];
    v[`XT_JOB_F] = f[5:0];
    v[`XT_JOB_LOG2K] = log2k[1:0];
    v[`XT_JOB_NTH] = nth[2:0];
    v[`XT_JOB_STEP] = step[24:0];
    v[`XT_JOB_WIN_START] = win[24:0];
    v[`XT_JOB_WIN_SPAN] = span[24:0];
    v[`XT_JOB_REF_TIME] = ref_time[47:0];
    v[`XT_JOB_CENTER_FCW] = center[31:0];
    v[`XT_JOB_STEP_FCW] = stepfcw[31:0];
    v[`XT_JOB_BINS] = nbins[7:0];
    v[`XT_JOB_EXCL] = excl[13:0];
    v[`XT_JOB_PEAK_THR] = thr[15:0];
    v[`XT_JOB_CONF_THR] = 32'd1000;
    v[`XT_JOB_BUDGET] = budget[31:0];
    v[`XT_JOB_LOG2P] = log2p[1:0];
    return v;
  endfunction

  // Unpack a job into the model settings
  task automatic take_job(input logic [`XT_JOB_W-1:0] v);
    j_link = v[`XT_JOB_LINK];
    j_log2n = v[`XT_JOB_LOG2N];
    j_f = v[`XT_JOB_F];
    j_log2k = v[`XT_JOB_LOG2K];
    j_nth = v[`XT_JOB_NTH];
    j_step = v[`XT_JOB_STEP];
    j_win = v[`XT_JOB_WIN_START];
    j_span = v[`XT_JOB_WIN_SPAN];
    j_ref = v[`XT_JOB_REF_TIME];
    j_center = v[`XT_JOB_CENTER_FCW];
    j_stepfcw = v[`XT_JOB_STEP_FCW];
    j_bins = v[`XT_JOB_BINS];
    j_budget = v[`XT_JOB_BUDGET];
    j_log2p = v[`XT_JOB_LOG2P];
    j_len = code_cfg_all[j_link*80+55+:25];
    j_n = 1 << j_log2n;
    j_k = 1 << j_log2k;
    j_p = 1 << j_log2p;
    j_kp = j_k * j_p;
    j_s = int'((j_span + j_step - 1) / j_step);
    // Slots from the top down to the bank after the last spectrum, the folded spectra packed
    if (j_p == 1) begin
      case (j_log2k)
        0: j_slots_max = (j_log2n == 13) ? 3 : 7;
        1: j_slots_max = (j_log2n == 13) ? 2 : 5;
        default: j_slots_max = 4;
      endcase
    end else begin
      int size_banks = (j_n > 4096) ? j_n / 4096 : 1;
      j_slots_max = (12 - 2 * j_kp * size_banks) / size_banks;
    end
    j_kept = (j_s <= j_slots_max);
  endtask

  function automatic int bin_value(int k);
    if (k == 0) return 0;
    if (k % 2 == 1) return (k + 1) / 2;
    return -k / 2;
  endfunction

  // Window start at the capture
  longint w_now;
  function automatic longint window_at(longint ctime);
    longint e = ctime - j_ref;
    longint mag = (e < 0) ? -e : e;
    longint r = umod(mag >> j_log2k, j_len);
    return (e < 0) ? umod(umod(j_win, j_len) - r, j_len) : umod(umod(j_win, j_len) + r, j_len);
  endfunction

  function automatic longint code_base(int s);
    longint off = (j_nth <= 3) ? j_n : 0;
    return umod(w_now + off + longint'(s) * j_step, j_len);
  endfunction

  function automatic int slot_of(int s);
    return j_kept ? s : (s % 2);
  endfunction

  function automatic int slot_base(int slot);
    int size = (j_n > 4096) ? j_n : 4096;
    return 'hE000 - (slot + 1) * size;
  endfunction

  // Spectrum of channel c and term u = p*K + i
  function automatic int x_base(int c, int u);
    int size = (j_n > 4096) ? j_n : 4096;
    if (j_p == 1) return 'h2000 + u * ('h8000 >> j_log2k) + c * ('h4000 >> j_log2k);
    return 'h2000 + (c * j_kp + u) * size;
  endfunction

  function automatic int term_of(logic [127:0] d);
    return int'(d[4:3]) + int'(d[53:52]) * j_k;
  endfunction

  // Banks of one buffer
  function automatic bit owner_is(int base, int words, int code);
    int first = base >> 12;
    int count = (words + 4095) >> 12;
    bit ok = 1;
    for (int b = first; b < first + count; b++) begin
      if (bank_owner[b*3+:3] != code[2:0]) ok = 0;
      if (bank_owner[(b+14)*3+:3] != code[2:0]) ok = 0;
    end
    return ok;
  endfunction

  // Expected frames of an undisturbed pass
  logic [127:0] expect_q[$];
  bit compare_frames = 0;

  function automatic logic [127:0] frame(int kind, int chan, int phase, int step, int bin,
                                         int wbase, int hbase, longint cbase, longint fcw,
                                         bit inverse, int window = 0);
    logic [127:0] d = '0;
    d[1:0] = kind[1:0];
    d[2] = chan[0];
    d[4:3] = phase[1:0];
    d[8:5] = j_log2n[3:0];
    d[10:9] = j_log2k[1:0];
    d[11] = inverse;
    d[27:12] = step[15:0];
    d[35:28] = bin[7:0];
    d[51:36] = wbase[15:0];
    d[67:52] = hbase[15:0];
    d[92:68] = cbase[24:0];
    d[124:93] = fcw[31:0];
    d[127:125] = j_link[2:0];
    if (kind == 0) d[53:52] = window[1:0];
    return d;
  endfunction

  // Replicas issued during the capture, all of them when the capture is long enough
  function automatic logic [127:0] prefill_frame(int s);
    return frame(1, 0, 0, s, 0, slot_base(slot_of(s)), 0, code_base(s), j_center, 0);
  endfunction

  task automatic build_expected(int prefilled);
    bit have[int];
    expect_q.delete();
    for (int t = 0; t < prefilled; t++) have[t] = 1;
    for (int k = 0; k < j_bins; k++) begin
      int bin = bin_value(k);
      longint fcw = j_center + longint'(bin) * j_stepfcw;
      if (!j_kept) have.delete();
      for (int c = 0; c < 2; c++)
      for (int u = 0; u < j_kp; u++)
      expect_q.push_back(frame(0, c, u % j_k, 0, bin, x_base(c, u), 0, 0, fcw, 0, u / j_k));
      for (int s = 0; s < j_s; s++) begin
        for (int t = s; t <= s + 1 && t < j_s; t++) begin
          if (!have.exists(t)) begin
            have[t] = 1;
            expect_q.push_back(frame(1, 0, 0, t, bin, slot_base(slot_of(t)), 0, code_base(t), fcw, 0
                               ));
          end
        end
        for (int c = 0; c < 2; c++)
        expect_q.push_back(frame(2, c, 0, s, bin, 0, slot_base(slot_of(s)), code_base(s), fcw, 1));
      end
    end
  endtask

  // Ingress model: slots and captures
  longint slot_start_time = 0;
  int slot_index = 0;
  int slot_link_now = 0;
  bit in_slot = 0;
  bit capturing = 0;
  longint cap_begin = 0;
  longint cap_length = 0;
  int activations = 0;
  int drops = 0;
  longint last_cap_time = 0;
  int arm_other_link = 0;
  longint cap_done_time = 0;
  bit half_sent = 0;
  int start_drops = 0;

  always @(posedge clk) begin
    cap_start <= 0;
    cap_half  <= 0;
    cap_done  <= 0;
    cap_drop  <= 0;
    if (rst_n && slot_links.size() > 0) begin
      if (!in_slot && now >= slot_start_time) begin
        in_slot <= 1;
        slot_link_now <= slot_links[slot_index%slot_links.size()];
        if (cap_arm && !capturing && cap_link == slot_links[slot_index%slot_links.size()]) begin
          cap_start <= 1;
          cap_time <= now[47:0] + 48'h1000;
          last_cap_time <= now + 'h1000;
          activations <= activations + 1;
          if (start_drops > 0) begin
            // A slot of one beat with tlast drops the capture with its start
            start_drops <= start_drops - 1;
            cap_drop <= 1;
            drops <= drops + 1;
          end else begin
            capturing <= 1;
            cap_begin <= now;
            cap_length <= (cap_cycles > 0) ? cap_cycles :
                2 * ((longint'(1) << cap_log2p) + 1) * (longint'(1) << cap_log2n) *
                (longint'(1) << cap_log2k);
            half_sent <= 0;
          end
        end
      end else if (in_slot && now >= slot_start_time + slot_len) begin
        in_slot <= 0;
        slot_index <= slot_index + 1;
        slot_start_time <= now + slot_gap;
        if (capturing && !cap_abort) begin
          capturing <= 0;
          cap_drop <= 1;
          drops <= drops + 1;
        end
      end
      if (capturing) begin
        if (cap_abort) capturing <= 0;
        else if (now >= cap_begin + cap_length) begin
          capturing <= 0;
          cap_done <= 1;
          cap_done_time <= now + 1;
        end else if (!half_sent && now >= cap_begin + cap_length / 2) begin
          // Channel 1 complete
          cap_half  <= 1;
          half_sent <= 1;
        end else if (now > cap_begin + 1) begin
          checks++;
          if (!owner_is(0, 8192, `XT_PORT_INGRESS))
            fail("capture banks not owned by the ingress port");
        end
      end
    end
  end

  // Frame sources
  bit held[3];
  logic [127:0] held_desc[3];
  int prep_count[3];
  bit streaming[3];
  longint go_times[3][$];
  logic [127:0] go_descs[3][$];
  longint last_go = -1;
  logic [127:0] last_go_desc;
  int go_count = 0;
  longint ready_time = 0;
  bit skip_spacing = 1;
  bit pre_open = 0;
  int pre_count = 0;
  longint visit_time[$];

  // Product inputs, as the writer left them
  bit x_pending[8];
  int x_bin[8];
  bit x_written[8];
  bit h_pending[8];
  int h_step[8];
  bit h_written[8];
  longint input_time = 0;

  // Frame issue log for the rate figures
  longint bin_go[$];

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      s_prep_ready[k] = !held[k];
      s_prep_done[k]  = held[k] && (prep_count[k] == 0);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < 3; k++) begin
        held[k] <= 0;
        prep_count[k] <= 0;
        streaming[k] = 0;
      end
      src_valid <= 0;
      src_first <= 0;
      src_last  <= 0;
      src_desc  <= '0;
    end else begin
      for (int k = 0; k < 3; k++) begin
        if (prep_count[k] > 0) prep_count[k] <= prep_count[k] - 1;
        if (m_prep_valid[k] && s_prep_ready[k]) begin
          held[k] <= 1;
          held_desc[k] <= m_prep_desc[k*128+:128];
          prep_count[k] <= prep_delay[k];
          checks++;
          if (m_prep_desc[k*128+:2] != ((k == 0) ? 0 : (k == 1) ? 1 : 2))
            fail("descriptor sent to the wrong source");
        end
        if (m_flush[k]) begin
          held[k] <= 0;
          checks++;
          if (streaming[k]) fail("flush while a frame streams");
        end
        if (m_go[k]) begin
          logic [127:0] d;
          d = held_desc[k];
          checks++;
          if (!(held[k] && prep_count[k] == 0)) fail("go without a prepared frame");
          held[k] <= 0;
          go_times[k].push_back(now);
          go_descs[k].push_back(d);
          on_go(d);
        end
        // Stream the started frames, 16 cycles after go
        src_valid[k] <= 0;
        src_first[k] <= 0;
        src_last[k] <= 0;
        src_desc[k*128+:128] <= '0;
        while (go_times[k].size() > 0 && now - go_times[k][0] >= 16 + j_n) begin
          void'(go_times[k].pop_front());
          void'(go_descs[k].pop_front());
        end
        foreach (go_times[k][e]) begin
          longint t;
          t = now - go_times[k][e];
          if (t >= 16 && t < 16 + j_n) begin
            src_valid[k] <= 1;
            src_first[k] <= (t == 16);
            src_last[k] <= (t == 16 + j_n - 1);
            src_desc[k*128+:128] <= (t == 16) ? go_descs[k][e] : '0;
          end
          if (t >= 1) check_reads(k, go_descs[k][e]);
        end
        streaming[k] = (go_times[k].size() > 0);
      end
    end
  end

  task automatic check_reads(int k, logic [127:0] d);
    checks++;
    if (k == 0) begin
      if (!owner_is(0, 1, `XT_PORT_WIPE))
        fail("capture not owned by the wipe port while X streams");
    end else if (k == 2) begin
      for (int u = 0; u < j_kp; u++) begin
        if (!owner_is(x_base(d[2], u), j_n, `XT_PORT_PRODUCT))
          fail("spectrum not owned by the product port");
      end
      if (!owner_is(d[67:52], j_n, `XT_PORT_PRODUCT))
        fail("replica slot not owned by the product port");
    end
  endtask

  // Check one started frame
  task automatic on_go(logic [127:0] d);
    int kind = d[1:0];
    int chan = d[2];
    int phase = d[4:3];
    int step = d[27:12];
    int slot;
    bit prefilled_go = 0;
    go_count++;
    checks++;
    if (last_go >= 0 && now - last_go < j_n)
      fail($sformatf("go spacing %0d below N", now - last_go));
    if (!skip_spacing && last_go >= 0) begin
      longint earliest = last_go + j_n;
      if (kind == 2 && input_time > earliest) earliest = input_time;
      if (now > earliest + 6)
        fail($sformatf("go %0d cycles late (kind %0d step %0d)", now - earliest, kind, step));
    end
    // Replicas ahead of the first spectrum of the activation
    if (pre_open && kind == 1) begin
      checks++;
      if (!j_kept) fail("replica issued during the capture of a job that does not keep it");
      if (compare_frames && d != prefill_frame(pre_count))
        fail(
            $sformatf(
            "replica %0d of the capture: expected %h got %h", pre_count, prefill_frame(pre_count), d
            ));
      if (pre_count == 0 && now > last_cap_start + 300)
        fail($sformatf("first replica %0d cycles after the capture start", now - last_cap_start));
      pre_count++;
      prefilled_go = 1;
    end
    if (pre_open && kind == 0) begin
      int floor_count = int'((cap_length - 300) / j_n);
      pre_open = 0;
      checks++;
      if (j_kept && pre_count < ((floor_count < j_s) ? floor_count : j_s))
        fail($sformatf("%0d replicas during a capture of %0d cycles", pre_count, cap_length));
      checks++;
      if (now > cap_done_time + 60 && now > last_go + j_n + 6)
        fail($sformatf("first spectrum %0d cycles after the capture end", now - cap_done_time));
      if (compare_frames) build_expected(pre_count);
    end
    skip_spacing = 0;
    last_go = now;
    last_go_desc = d;
    if (kind == 0 && chan == 0 && term_of(d) == 0) bin_go.push_back(now);
    if (compare_frames && !prefilled_go) begin
      checks++;
      if (expect_q.size() == 0) fail("more frames than expected");
      else begin
        logic [127:0] e = expect_q.pop_front();
        if (e != d) fail($sformatf("frame %0d: expected %h got %h", go_count, e, d));
      end
    end
    // Check the descriptor arithmetic
    if (kind != 0) begin
      checks++;
      if (d[92:68] != code_base(step) [24:0]) fail($sformatf("code base of step %0d wrong", step));
    end
    checks++;
    if (d[124:93] != 32'(j_center + longint'($signed(d[35:28])) * j_stepfcw))
      fail("carrier word wrong");
    slot = slot_of(step);
    if (kind == 0) begin
      x_pending[chan*4+term_of(d)] = 1;
      x_written[chan*4+term_of(d)] = 0;
    end else if (kind == 1) begin
      h_pending[slot] = 1;
      h_written[slot] = 0;
    end else begin
      checks++;
      for (int i = 0; i < j_kp; i++) begin
        if (x_pending[chan*4+i] || !x_written[chan*4+i] || x_bin[chan*4+i] != $signed(d[35:28]))
          fail("product started prior its spectra were written");
      end
      if (h_pending[slot] || !h_written[slot] || h_step[slot] != step)
        fail($sformatf("product of step %0d started prior its replica was written", step));
      if (!d[11]) fail("product frame without inverse");
    end
  endtask

  // Engine model
  longint eng_due[$];
  logic [127:0] eng_q[$];
  longint eng_out_start = -1;
  logic [127:0] eng_out_desc;
  int eng_in_flight = 0;

  always @(posedge clk) begin
    if (rst_n && eng_in_valid && eng_in_first) begin
      eng_due.push_back(now + eng_lat);
      eng_q.push_back(eng_in_desc);
    end
  end

  always @(posedge clk) begin
    eng_valid <= 0;
    eng_first <= 0;
    eng_last  <= 0;
    eng_desc  <= '0;
    if (eng_out_start < 0 && eng_due.size() > 0 && now >= eng_due[0]) begin
      void'(eng_due.pop_front());
      eng_out_desc  = eng_q.pop_front();
      eng_out_start = now;
    end
    if (eng_out_start >= 0) begin
      longint t;
      t = now - eng_out_start;
      eng_valid <= 1;
      eng_first <= (t == 0);
      eng_last  <= (t == j_n - 1);
      eng_desc  <= eng_out_desc;
      if (t == j_n - 1) eng_out_start = -1;
    end
  end

  // Writer model
  longint wr_due[$];
  logic [127:0] wr_q[$];

  always @(posedge clk) begin
    done_valid <= 0;
    if (rst_n && eng_valid && eng_desc[1:0] != 2) begin
      checks++;
      if (!owner_is(eng_desc[51:36], j_n, `XT_PORT_ENGINE))
        fail("write to a bank not owned by the engine output port");
      if (eng_last) begin
        wr_due.push_back(now + wr_delay);
        wr_q.push_back(eng_desc);
      end
    end
    if (wr_due.size() > 0 && now >= wr_due[0]) begin
      logic [127:0] d;
      void'(wr_due.pop_front());
      d = wr_q.pop_front();
      done_valid <= 1;
      done_desc  <= d;
      if (d[1:0] == 0) begin
        x_pending[d[2]*4+term_of(d)] = 0;
        x_written[d[2]*4+term_of(d)] = 1;
        x_bin[d[2]*4+term_of(d)] = $signed(d[35:28]);
      end else begin
        h_pending[slot_of(d[27:12])] = 0;
        h_written[slot_of(d[27:12])] = 1;
        h_step[slot_of(d[27:12])] = d[27:12];
      end
      input_time = now + 4;
    end
  end

  // Peak and verifier model
  int cand_bin = 999;
  int cand_step = 0;
  int cand_times = 0;
  bit cand_confirm = 0;
  bit verifying = 0;
  bit granted = 0;
  longint grant_time = 0;
  longint pk_due[$];
  logic [127:0] pk_q[$];
  int candidates = 0;
  int false_alarms = 0;
  int ignored = 0;
  typedef struct {
    int bin;
    int step;
  } cell_t;
  cell_t ledger[$];
  int activation_cells = 0;
  int min_activation_cells = 1 << 30;

  always @(posedge clk) begin
    cell_valid <= 0;
    cell_candidate <= 0;
    vdone_valid <= 0;
    if (rst_n && eng_valid && eng_last && eng_desc[1:0] == 2) begin
      pk_due.push_back(now + pk_delay);
      pk_q.push_back(eng_desc);
    end
    if (pk_due.size() > 0 && now >= pk_due[0]) begin
      logic [127:0] d;
      void'(pk_due.pop_front());
      d = pk_q.pop_front();
      if (d[2]) begin
        cell_valid <= 1;
        cell_step <= d[27:12];
        cell_bin <= d[35:28];
        cell_candidate <= ($signed(
            d[35:28]
        ) == cand_bin && d[27:12] == cand_step && cand_times > 0 && !verifying);
      end
    end
    // Follow the cell results as the sequencer takes them
    if (rst_n && cell_valid) begin
      if (dut.state_reg == S_SEARCH) begin
        if (cell_candidate) begin
          verifying <= 1;
          candidates++;
          cand_times--;
          cell_bin_hold <= cell_bin;
        end else begin
          cell_t c;
          c.bin  = $signed(cell_bin);
          c.step = cell_step;
          ledger.push_back(c);
          visit_time.push_back(now);
          activation_cells++;
        end
      end else ignored++;
    end
    if (rst_n && verify_grant) begin
      checks++;
      if (!verifying) fail("grant without a candidate");
      if (eng_due.size() != 0 || eng_out_start >= 0 || src_valid != 0 || streaming[0] ||
          streaming[1] || streaming[2] || wr_due.size() != 0)
        fail("grant prior the engine drained");
      granted <= 1;
      grant_time <= now;
    end
    if (granted) begin
      checks++;
      if (!owner_is(0, 1, `XT_PORT_WIPE))
        fail("capture not owned by the wipe port during verification");
      if (verify_abort) begin
        granted   <= 0;
        verifying <= 0;
      end else if (now >= grant_time + ver_delay) begin
        granted <= 0;
        verifying <= 0;
        vdone_valid <= 1;
        vdone_confirmed <= cand_confirm;
        if (!cand_confirm) begin
          cell_t c;
          c.bin  = $signed(cell_bin_hold);
          c.step = cand_step;
          ledger.push_back(c);
          visit_time.push_back(now);
          activation_cells++;
          false_alarms++;
        end
      end
    end
  end

  // Results and activations
  logic [`XT_RES_W-1:0] last_res;
  int results = 0;
  longint last_cap_start = 0;
  longint res_time = 0;
  longint act_start[$];
  longint act_done[$];
  longint act_end[$];
  logic [3:0] prev_state = 0;
  always @(posedge clk) begin
    prev_state <= dut.state_reg;
    if (rst_n && cap_start) act_start.push_back(now);
    if (rst_n && cap_done) act_done.push_back(now + 1);
    if (rst_n && prev_state == 4'd11 && dut.state_reg == 4'd0) act_end.push_back(now);
  end
  always @(posedge clk) begin
    if (rst_n && cap_start) begin
      last_cap_start <= now;
      if (activations > 1 && activation_cells < min_activation_cells && j_budget != 0)
        min_activation_cells <= activation_cells;
      activation_cells <= 0;
      w_now = window_at(cap_time);
    end
    if (rst_n && res_valid) begin
      last_res <= res;
      results  <= results + 1;
      res_time <= now;
      $display("result at cycle %0d: link %0d state %0d", now, res[`XT_RES_LINK],
               res[`XT_RES_STATE]);
      checks++;
      // A job that ends prior its capture start reports no time
      if ((res[`XT_RES_STATE] != `XT_JSTATE_ABORTED && res[`XT_RES_STATE] != `XT_JSTATE_REJECTED &&
           res[`XT_RES_STATE] != `XT_JSTATE_ERROR) || res[`XT_RES_CYCLES] != 0) begin
        if (res[`XT_RES_TIME] != last_cap_time[47:0]) fail("result time is not the capture time");
        if (res[`XT_RES_CYCLES] + 3 < 32'(now - last_cap_start) ||
            res[`XT_RES_CYCLES] > 32'(now - last_cap_start))
          fail($sformatf(
               "result cycles %0d, expected about %0d", res[`XT_RES_CYCLES], now - last_cap_start));
      end
    end
  end

  // Fold factor of the armed job to the capture, and of the job that owns the engine
  always @(posedge clk) begin
    if (rst_n && cap_start) begin
      checks++;
      if (cap_log2p != j_log2p[1:0] || cfg_log2p != j_log2p[1:0])
        fail("fold factor outputs are not those of the activated job");
    end
  end

  // Ownership invariants
  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 14; b++) begin
        if (bank_owner[b*3+:3] != bank_owner[(b+14)*3+:3]) fail("lane banks with different owners");
        if (bank_owner[b*3+:3] > 5) fail("illegal owner code");
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    if (now > watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", now);
      $finish;
    end
  end

  // Register-side helpers
  task automatic set_code(int link, longint length, int degree);
    code_cfg_all[link*80+:25] = 25'h0010004;
    code_cfg_all[link*80+25+:5] = degree[4:0];
    code_cfg_all[link*80+30+:25] = 25'h1FFFF;
    code_cfg_all[link*80+55+:25] = length[24:0];
  endtask

  task automatic submit(input logic [`XT_JOB_W-1:0] v, input int expect_reason);
    int waited = 0;
    @(negedge clk);
    job = v;
    job_submit = 1;
    @(negedge clk);
    job_submit = 0;
    while (!job_answer) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (waited > 3) fail("answer later than four cycles");
    if (expect_reason == 0 && !job_accept)
      fail($sformatf("job rejected with reason %0d", job_reason));
    if (expect_reason != 0 && (job_accept || job_reason != expect_reason[`XT_REASON_W-1:0]))
      fail($sformatf(
           "expected reason %0d, got accept %0d reason %0d", expect_reason, job_accept, job_reason
           ));
  endtask

  task automatic abort_link(int link);
    @(negedge clk);
    job_abort = 1;
    job_abort_link = link[2:0];
    @(negedge clk);
    job_abort = 0;
  endtask

  task automatic wait_result(int link, int state);
    int prior = results;
    while (results == prior) @(negedge clk);
    checks++;
    if (last_res[`XT_RES_LINK] != link[2:0] || last_res[`XT_RES_STATE] != state[2:0])
      fail($sformatf(
           "result link %0d state %0d, expected link %0d state %0d",
           last_res[`XT_RES_LINK],
           last_res[`XT_RES_STATE],
           link,
           state
           ));
    checks++;
    if (link_state[link*3+:3] != state[2:0]) fail("link state does not show the outcome");
  endtask

  // Check that the ledger is the grid order from the first cell, each cell once
  task automatic check_ledger(int count);
    int k = 0;
    int s = 0;
    checks++;
    if (ledger.size() != count)
      fail($sformatf("%0d cells visited, expected %0d", ledger.size(), count));
    for (int n = 0; n < ledger.size() && n < count; n++) begin
      if (ledger[n].bin != bin_value(k) || ledger[n].step != s) begin
        fail($sformatf(
             "visit %0d is cell (%0d,%0d), expected (%0d,%0d)",
             n,
             ledger[n].bin,
             ledger[n].step,
             bin_value(
                 k
             ),
             s
             ));
        break;
      end
      s++;
      if (s == j_s) begin
        s = 0;
        k++;
      end
    end
  endtask

  task automatic reset_models();
    ledger.delete();
    bin_go.delete();
    skip_spacing = 1;
    last_go = -1;
    go_count = 0;
    for (int b = 0; b < 8; b++) begin
      x_pending[b] = 0;
      x_written[b] = 0;
    end
    for (int b = 0; b < 8; b++) begin
      h_pending[b] = 0;
      h_written[b] = 0;
    end
  endtask

  // Clear the product model at each activation, as the sequencer does
  always @(posedge clk) begin
    if (rst_n && cap_start) begin
      for (int b = 0; b < 8; b++) h_written[b] = 0;
      skip_spacing = 1;
      pre_open = 1;
      pre_count = 0;
    end
    if (dut.sched_restart || dut.sched_search) skip_spacing = 1;
  end

  // Standard job for the scheduling tests
  task automatic run_search(int link, int log2n, int f, int log2k, int nth, longint step,
                            longint span, int nbins, bit compare, int expect_state,
                            longint budget = 0, int log2p = 0);
    logic [`XT_JOB_W-1:0] v;
    v = make_job(
        link,
        log2n,
        f,
        log2k,
        nth,
        step,
        1000,
        span,
        'h800,
        'h1000_0000,
        'h0010_0000,
        nbins,
        16,
        256,
        budget,
        log2p
    );
    take_job(v);
    if (eng_lat < 0) eng_lat = 2 * j_n + 100;
    reset_models();
    submit(v, 0);
    compare_frames = 0;
    @(posedge cap_start);
    @(negedge clk);
    @(negedge clk);
    if (compare) begin
      expect_q.delete();
      compare_frames = 1;
    end
    wait_result(link, expect_state);
    compare_frames = 0;
    if (compare) begin
      checks++;
      if (expect_q.size() != 0)
        fail($sformatf("%0d expected frames never started", expect_q.size()));
    end
    $display(
        "job on link %0d: P = %0d, %0d frames, %0d cells visited, S = %0d, kept %0d, %0d replicas during the last capture",
        link, j_p, go_count, ledger.size(), j_s, j_kept, pre_count);
  endtask


  // Handoff, tracked links and the handoff step limit
  localparam int HANDOFF_LOG2N[5] = '{10, 10, 11, 12, 13};
  localparam int HANDOFF_LOG2K[5] = '{0, 2, 1, 2, 1};

  task automatic test_tracking();
    logic [`XT_JOB_W-1:0] v;
    logic [`XT_HO_W-1:0] cmd;
    int cap_words;

    // Handoff step limit 2^(31 - log2N - log2K): one above is refused, the limit is accepted
    foreach (HANDOFF_LOG2N[i]) begin
      int log2n = HANDOFF_LOG2N[i];
      int log2k = HANDOFF_LOG2K[i];
      longint limit = longint'(1) << (31 - log2n - log2k);
      $display("handoff step limit at N = %0d, K = %0d: 0x%08h", 1 << log2n, 1 << log2k, limit);
      v = make_job(1, log2n, 6, log2k, 2, 4096, 1000, 16000, 'h800, 'h1000_0000, 0, 3, 16, 256, 0);
      v[`XT_JOB_HANDOFF] = 1'b1;
      v[`XT_JOB_STEP_FCW] = limit[31:0] + 1'b1;
      submit(v, 15);
      v[`XT_JOB_STEP_FCW] = 32'hFFFF_FFFF;
      submit(v, 15);
      v[`XT_JOB_STEP_FCW] = limit[31:0];
      v[`XT_JOB_LINK] = 3'd2;
      submit(v, 0);
      abort_link(2);
      wait_result(2, `XT_JSTATE_ABORTED);
    end

    // The limit applies to handoff jobs only
    v = make_job(2, 10, 6, 0, 2, 4096, 1000, 16000, 'h800, 'h1000_0000, 'hFFFF_FFFF, 3, 16, 256, 0);
    submit(v, 0);
    abort_link(2);
    wait_result(2, `XT_JSTATE_ABORTED);

    // The aborted job must not start afterwards
    repeat (3 * slot_len) begin
      @(negedge clk);
      if (cap_arm && cap_link == 3'd2) begin
        fail("a job aborted while queued was armed");
        break;
      end
    end
    checks++;
    if (link_state[2*3+:3] != `XT_JSTATE_ABORTED) fail("aborted job left its state");

    // A tracked link refuses jobs
    trk_tracked[5] = 1'b1;
    v[`XT_JOB_LINK] = 3'd5;
    v[`XT_JOB_HANDOFF] = 1'b0;
    submit(v, 14);
    trk_tracked[5] = 1'b0;

    // Detection with handoff: the capture goes to the tracker port with the command
    cand_bin = 0;
    cand_step = 1;
    cand_times = 1;
    cand_confirm = 1;
    v = make_job(1, 10, 6, 0, 2, 4096, 1000, 16000, 'h800, 'h1000_0000, 'h0004_0000, 3, 16, 256, 0);
    v[`XT_JOB_HANDOFF] = 1'b1;
    take_job(v);
    reset_models();
    submit(v, 0);

    // Queue a job for link 4 behind it, then let link 4 become tracked
    v[`XT_JOB_LINK] = 3'd4;
    v[`XT_JOB_HANDOFF] = 1'b0;
    submit(v, 0);
    fork
      begin
        while (!ho_valid) @(negedge clk);
        cmd = ho_cmd;
      end
      wait_result(1, `XT_JSTATE_DETECTED);
    join
    checks++;
    if (cmd[`XT_HO_LINK] != 3'd1 || cmd[`XT_HO_LOG2N] != 4'd10 || cmd[`XT_HO_LOG2K] != 2'd0 ||
        cmd[`XT_HO_CHIPS] != last_res[`XT_RES_CHIPS] || cmd[`XT_HO_FRAC] != last_res[`XT_RES_FRAC] ||
        cmd[`XT_HO_FCW] != last_res[`XT_RES_FCW] || cmd[`XT_HO_TIME] != last_res[`XT_RES_TIME] ||
        cmd[`XT_HO_CFG] != code_cfg_all[80*1+:80])
      fail("handoff command fields differ from the result");
    trk_tracked[4] = 1'b1;
    cap_words = 4 * (1 << 10) / 4;
    repeat (4) @(negedge clk);
    checks++;
    if (!owner_is(0, cap_words / 2, `XT_PORT_TRACKER)) fail("capture banks not with the tracker");
    repeat (2000) @(negedge clk);
    checks++;
    if (link_state[4*3+:3] != `XT_JSTATE_QUEUED)
      fail("job activated while the tracker held the capture");
    if (!owner_is(0, cap_words / 2, `XT_PORT_TRACKER)) fail("capture released before ho_done");

    // Release: the queued job of the now tracked link is refused at activation
    @(negedge clk);
    ho_done = 1'b1;
    @(negedge clk);
    ho_done = 1'b0;
    wait_result(4, `XT_JSTATE_REJECTED);
    checks++;
    if (last_res[`XT_RES_REASON] != `XT_REASON_TRACKED) fail("refusal without reason 14");
    repeat (10) @(negedge clk);
    if (bank_owner != '0) fail("banks kept after the handoff pass");
  endtask

  // Fold factor checks, and the coverage at P for reason 7
  task automatic accept_and_abort(input logic [`XT_JOB_W-1:0] v);
    submit(v, 0);
    abort_link(int'(v[`XT_JOB_LINK]));
    wait_result(int'(v[`XT_JOB_LINK]), `XT_JSTATE_ABORTED);
  endtask

  task automatic test_reject_fold(input logic [`XT_JOB_W-1:0] good);
    logic [`XT_JOB_W-1:0] v;
    $display("fold factor checks");
    // Reason 17: P above 4, K*P above 4, N*K*P above 16,384
    v = good;
    v[`XT_JOB_LOG2P] = 3;
    submit(v, 17);
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_LOG2K] = 2;
    submit(v, 17);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_LOG2K] = 1;
    v[`XT_JOB_LOG2N] = 10;
    v[`XT_JOB_STEP] = 2048;
    submit(v, 17);
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_LOG2K] = 1;
    submit(v, 17);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_STEP] = 16384;
    submit(v, 17);
    // Reason 18: Nth of 3 or 4 above P = 1
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_NTH] = 3;
    submit(v, 18);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_NTH] = 4;
    submit(v, 18);
    // Reason 19: F of 2P or less
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_F] = 4;
    submit(v, 19);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_F] = 8;
    submit(v, 19);
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_F] = 2;
    v[`XT_JOB_STEP] = 4096;
    submit(v, 19);
    // Reason 20: excision frames of a phase above 24,576 words
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h40;
    submit(v, 20);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_STEP] = 8192;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h40;
    submit(v, 20);
    // Reason 7 at the coverage (F - 2P) * N
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_STEP] = 24577;
    submit(v, 7);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_STEP] = 8193;
    submit(v, 7);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_F] = 9;
    v[`XT_JOB_STEP] = 4097;
    submit(v, 7);
    // Lower reasons first: no C(F, Nth), the thresholds, and 7 ahead of 20
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_NTH] = 4;
    v[`XT_JOB_F] = 4;
    submit(v, 5);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_NTH] = 1;
    v[`XT_JOB_STEP] = 8192;
    v[`XT_JOB_PEAK_THR] = 0;
    submit(v, 8);
    v = good;
    v[`XT_JOB_LOG2P] = 3;
    v[`XT_JOB_NTH] = 3;
    v[`XT_JOB_F] = 3;
    submit(v, 17);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h40;
    submit(v, 7);
    // Limits that are accepted
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_STEP] = 24576;
    accept_and_abort(v);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_F] = 9;
    v[`XT_JOB_STEP] = 4096;
    accept_and_abort(v);
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_F] = 5;
    v[`XT_JOB_NTH] = 1;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_LOG2K] = 1;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h40;
    accept_and_abort(v);
    v = good;
    v[`XT_JOB_LOG2P] = 1;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_STEP] = 49152;
    accept_and_abort(v);
    v = good;
    v[`XT_JOB_LOG2P] = 2;
    v[`XT_JOB_LOG2N] = 11;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h40;
    accept_and_abort(v);
  endtask

  // Test bodies
  task automatic test_reject();
    logic [`XT_JOB_W-1:0] good;
    logic [`XT_JOB_W-1:0] v;
    set_code(3, 131071, 3);
    set_code(4, 131071, 26);
    good = make_job(2, 12, 10, 0, 2, 32768, 0, 131071, 0, 0, 1, 4, 16, 256, 0);
    take_job(good);
    v = good;
    v[`XT_JOB_LOG2N] = 9;
    submit(v, 1);
    v = good;
    v[`XT_JOB_LOG2N] = 14;
    submit(v, 1);
    v = good;
    v[`XT_JOB_F] = 0;
    submit(v, 2);
    v = good;
    v[`XT_JOB_F] = 33;
    submit(v, 2);
    v = good;
    v[`XT_JOB_LOG2K] = 3;
    submit(v, 3);
    v = good;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_LOG2K] = 2;
    submit(v, 3);
    v = good;
    v[`XT_JOB_NTH] = 0;
    submit(v, 4);
    v = good;
    v[`XT_JOB_NTH] = 5;
    submit(v, 4);
    v = good;
    v[`XT_JOB_NTH] = 4;
    v[`XT_JOB_F] = 4;
    submit(v, 5);
    v = good;
    v[`XT_JOB_NTH] = 3;
    v[`XT_JOB_F] = 2;
    submit(v, 5);
    v = good;
    v[`XT_JOB_NTH] = 2;
    v[`XT_JOB_F] = 1;
    submit(v, 5);
    v = good;
    v[`XT_JOB_STEP] = 0;
    submit(v, 6);
    v = good;
    v[`XT_JOB_STEP] = 32769;
    submit(v, 7);
    v = good;
    v[`XT_JOB_NTH] = 4;
    v[`XT_JOB_STEP] = 24577;
    submit(v, 7);
    v = good;
    v[`XT_JOB_F] = 2;
    v[`XT_JOB_STEP] = 4097;
    submit(v, 7);
    v = good;
    v[`XT_JOB_NTH] = 1;
    v[`XT_JOB_PEAK_THR] = 0;
    submit(v, 8);
    v = good;
    v[`XT_JOB_BINS] = 0;
    submit(v, 10);
    v = good;
    v[`XT_JOB_WIN_SPAN] = 0;
    submit(v, 11);
    v = good;
    v[`XT_JOB_WIN_SPAN] = 131072;
    submit(v, 11);
    v = good;
    v[`XT_JOB_EXCL] = 4096;
    submit(v, 13);
    v = good;
    v[`XT_JOB_LINK] = 3;
    submit(v, 12);
    v = good;
    v[`XT_JOB_LINK] = 4;
    v[`XT_JOB_WIN_SPAN] = 1;
    submit(v, 12);
    v = good;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h3F;
    submit(v, 16);
    v = good;
    v[`XT_JOB_EXCISE] = 1'b1;
    v[`XT_JOB_EXC_THR] = 8'h00;
    submit(v, 16);
    v[`XT_JOB_F] = 0;
    submit(v, 2);
    test_reject_fold(good);
    // Boundary pairs that are accepted, then the busy link
    v = good;
    v[`XT_JOB_F] = 2;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_LINK] = 5;
    submit(v, 0);
    v = good;
    v[`XT_JOB_LINK] = 5;
    submit(v, 9);
    v = good;
    v[`XT_JOB_NTH] = 4;
    v[`XT_JOB_F] = 5;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_LINK] = 6;
    submit(v, 0);
    v = good;
    v[`XT_JOB_F] = 3;
    v[`XT_JOB_NTH] = 3;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_LINK] = 7;
    submit(v, 0);
    v = good;
    v[`XT_JOB_F] = 1;
    v[`XT_JOB_NTH] = 1;
    v[`XT_JOB_STEP] = 4096;
    v[`XT_JOB_LINK] = 0;
    submit(v, 0);
    v = good;
    v[`XT_JOB_EXCL] = 4095;
    submit(v, 0);
    v = good;
    v[`XT_JOB_LINK] = 1;
    v[`XT_JOB_LOG2N] = 13;
    v[`XT_JOB_LOG2K] = 1;
    v[`XT_JOB_STEP] = 65536;
    submit(v, 0);
    checks++;
    if (link_state[2*3+:3] != `XT_JSTATE_QUEUED) fail("accepted job not queued");
    // Abort the queued jobs
    for (int l = 0; l < 8; l++) begin
      if (link_state[l*3+:3] == `XT_JSTATE_QUEUED) begin
        abort_link(l);
        wait_result(l, `XT_JSTATE_ABORTED);
      end
    end
  endtask

  // Rate settings: engine latency of xt_fft, captures at 40 MS/s on a 533 MHz clock
  localparam longint RATE_TARGET = 64000;
  task automatic rate_setup();
    set_code(3, 131071, 17);
    if (eng_lat < 0) eng_lat = 4096 + 6 * 13 - 3;
    cap_cycles = (4 * 4096 * 533 + 39) / 40;
    slot_links = '{3};
    slot_len   = int'(cap_cycles) + 4000;
    watchdog   = 8000000;
  endtask

  task automatic check_rate(string what, longint cycles);
    checks++;
    $display("RATE %s: %0d cycles per bin (target %0d)", what, cycles, RATE_TARGET);
    if (cycles > RATE_TARGET)
      fail($sformatf("%s %0d cycles per bin above the target", what, cycles));
  endtask

  task automatic test_rate(int nth);
    longint step = (nth == 4) ? 24576 : 32768;
    longint first_bin, steady, total;
    rate_setup();
    run_search(3, 12, 10, 0, nth, step, 131071, 5, 1, `XT_JSTATE_NOT_FOUND);
    check_ledger(j_s * j_bins);
    first_bin = bin_go[1] - cap_done_time;
    steady = bin_go[2] - bin_go[1];
    total = 0;
    for (int k = 1; k < bin_go.size(); k++) total += bin_go[k] - bin_go[k-1];
    $display(
        "RATE N=4096 F=10 K=1 L=131071 Nth=%0d S=%0d engine latency %0d, capture %0d cycles, %0d replicas during the capture",
        nth, j_s, eng_lat, cap_cycles, pre_count);
    check_rate($sformatf("Nth=%0d first bin (capture end to second bin)", nth), first_bin);
    check_rate($sformatf("Nth=%0d steady bin", nth), steady);
    $display("RATE Nth=%0d mean over %0d bins from the capture end: %0d cycles", nth,
             bin_go.size() - 1, (bin_go[bin_go.size()-1] - cap_done_time) / (bin_go.size() - 1));
    checks++;
    if (pre_count != j_s) fail("replicas not all computed during the capture");
    for (int k = 3; k < bin_go.size(); k++) begin
      checks++;
      if (bin_go[k] - bin_go[k-1] != steady) fail("steady bins differ");
    end
    // A one-bin job, capture end to its result
    run_search(3, 12, 10, 0, nth, step, 131071, 1, 1, `XT_JSTATE_NOT_FOUND);
    check_ledger(j_s);
    check_rate($sformatf("Nth=%0d one-bin job (capture end to result)", nth),
               res_time - cap_done_time);
  endtask

  // Search rate of a folded job at N = 4,096, F = 10, K = 1, Nth = 2, step C(F, Nth, P)
  task automatic test_rate_fold(int log2p);
    int p = 1 << log2p;
    longint step = longint'(10 - 2 * p) * 4096;
    longint formula, steady, first_bin;
    rate_setup();
    cap_cycles = (2 * (p + 1) * 4096 * 533 + 39) / 40;
    slot_len   = int'(cap_cycles) + 4000;
    watchdog   = 12000000;
    run_search(3, 12, 10, 0, 2, step, 131071, 4, 1, `XT_JSTATE_NOT_FOUND, 0, log2p);
    check_ledger(j_s * j_bins);
    formula = (j_kept ? (2 * j_kp + 2 * j_s) : (2 * j_kp + 3 * j_s)) * longint'(j_n);
    first_bin = bin_go[1] - cap_done_time;
    steady = bin_go[2] - bin_go[1];
    $display(
        "RATE N=4096 F=10 K=1 Nth=2 P=%0d: C = %0d chips, S = %0d, kept %0d, chips covered per bin %0d, capture %0d cycles",
        p, step, j_s, j_kept, longint'(j_s) * step, cap_cycles);
    $display("RATE P=%0d first bin %0d, steady bin %0d cycles, formula %0d, stall %0d", p,
             first_bin, steady, formula, steady - formula);
    checks++;
    if (steady < formula || steady > formula + j_n)
      fail($sformatf("steady bin %0d cycles, formula %0d plus at most N", steady, formula));
    for (int k = 3; k < bin_go.size(); k++) begin
      checks++;
      if (bin_go[k] - bin_go[k-1] != steady) fail("steady bins differ");
    end
  endtask

  // Detection with handoff of a folded job: the command carries P
  task automatic test_handoff_fold();
    logic [`XT_JOB_W-1:0] v;
    logic [ `XT_HO_W-1:0] cmd;
    cand_bin = 0;
    cand_step = 1;
    cand_times = 1;
    cand_confirm = 1;
    v = make_job(1, 10, 6, 0, 2, 2048, 1000, 8000, 'h800, 'h1000_0000, 'h0004_0000, 3, 16, 256, 0,
                 1);
    v[`XT_JOB_HANDOFF] = 1'b1;
    take_job(v);
    reset_models();
    submit(v, 0);
    fork
      begin
        while (!ho_valid) @(negedge clk);
        cmd = ho_cmd;
      end
      wait_result(1, `XT_JSTATE_DETECTED);
    join
    checks++;
    if (cmd[`XT_HO_LINK] != 3'd1 || cmd[`XT_HO_LOG2N] != 4'd10 || cmd[`XT_HO_LOG2K] != 2'd0 ||
        cmd[`XT_HO_LOG2P] != 2'd1 || cmd[`XT_HO_CHIPS] != last_res[`XT_RES_CHIPS] ||
        cmd[`XT_HO_TIME] != last_res[`XT_RES_TIME] || cmd[`XT_HO_CFG] != code_cfg_all[80*1+:80])
      fail("handoff command fields differ from the folded job");
    checks++;
    if (!owner_is(0, 8192, `XT_PORT_TRACKER)) fail("capture banks not with the tracker");
    repeat (100) @(negedge clk);
    ho_done = 1'b1;
    @(negedge clk);
    ho_done = 1'b0;
    repeat (20) @(negedge clk);
    checks++;
    if (bank_owner != '0) fail("banks kept after the handoff pass");
  endtask

  // A pass split into activations of two bins each
  task automatic test_rate_split(int nth);
    longint step = (nth == 4) ? 24576 : 32768;
    longint two_bins, budget, sum_visit, sum_end;
    int acts, first_act;
    rate_setup();
    // Time a two-bin job to place the budget between the last two visits
    run_search(3, 12, 10, 0, nth, step, 131071, 2, 1, `XT_JSTATE_NOT_FOUND);
    check_ledger(j_s * j_bins);
    two_bins = visit_time[visit_time.size()-1] - cap_done_time;
    budget   = (cap_done_time - last_cap_start) + two_bins - j_n;
    $display("two-bin job: last visit %0d cycles after the capture end, budget %0d", two_bins,
             budget);
    first_act = act_start.size();
    visit_time.delete();
    run_search(3, 12, 10, 0, nth, step, 131071, 6, 0, `XT_JSTATE_NOT_FOUND, budget);
    check_ledger(j_s * j_bins);
    acts = act_start.size() - first_act;
    checks++;
    if (acts != 3) fail($sformatf("%0d activations, expected 3", acts));
    sum_visit = 0;
    sum_end   = 0;
    for (int a = 0; a < acts && a < 3; a++) begin
      longint done_at = act_done[first_act+a];
      longint last_visit = 0;
      int count = 0;
      foreach (visit_time[v]) begin
        if (visit_time[v] > done_at && (a == acts - 1 || visit_time[v] < act_start[first_act+a+1]))
        begin
          last_visit = visit_time[v];
          count++;
        end
      end
      checks++;
      if (count != 2 * j_s) fail($sformatf("activation %0d visited %0d cells", a, count));
      $display("activation %0d: last visit %0d, banks released %0d cycles after the capture end",
               a, last_visit - done_at, act_end[first_act+a] - done_at);
      sum_visit += last_visit - done_at;
      sum_end += act_end[first_act+a] - done_at;
    end
    check_rate($sformatf(
               "Nth=%0d split pass of two-bin activations (capture end to last visit)", nth),
               sum_visit / j_bins);
    check_rate($sformatf(
               "Nth=%0d split pass of two-bin activations (capture end to bank release)", nth),
               sum_end / j_bins);
  endtask

  // A capture dropped in the cycle of its start, with a job of another link queued behind
  localparam int START_DROP_LIMIT = 200;

  task automatic test_start_drop();
    logic [`XT_JOB_W-1:0] first_job;
    logic [`XT_JOB_W-1:0] second_job;
    int waited;
    slot_len = 8000;
    first_job =
        make_job(2, 10, 3, 0, 2, 1024, 1000, 2048, 'h800, 'h1000_0000, 'h0010_0000, 1, 16, 256, 0);
    second_job = first_job;
    second_job[`XT_JOB_LINK] = 3'd3;
    take_job(first_job);
    reset_models();
    start_drops = 1;
    submit(first_job, 0);
    submit(second_job, 0);

    // Wait for the start that drops, then for the next queued link to be armed
    while (drops == 0) @(negedge clk);
    $display("capture of link 2 started and dropped at cycle %0d", now);
    waited = 0;
    while (!(cap_arm && cap_link == 3'd3) && waited < START_DROP_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!(cap_arm && cap_link == 3'd3)) begin
      fail($sformatf(
           "link 3 not armed within %0d cycles of the drop, link 2 in state %0d",
           START_DROP_LIMIT,
           link_state[2*3+:3]
           ));
      return;
    end
    $display("link 3 armed %0d cycles after the drop", waited);
    repeat (4) @(negedge clk);
    checks++;
    if (link_state[2*3+:3] != `XT_JSTATE_QUEUED) fail("link 2 not queued after the drop");
    checks++;
    if (bank_owner[0+:6] != {`XT_PORT_INGRESS, `XT_PORT_INGRESS} || engine_busy)
      fail("capture banks or engine not ready for the next job");
    take_job(second_job);
    reset_models();
    wait_result(3, `XT_JSTATE_NOT_FOUND);
    check_ledger(j_s * j_bins);

    // The first job resumes at its first cell on a later slot of link 2
    take_job(first_job);
    reset_models();
    wait_result(2, `XT_JSTATE_NOT_FOUND);
    check_ledger(j_s * j_bins);
    checks++;
    if (drops != 1 || activations != 3)
      fail($sformatf("%0d drops and %0d activations, expected 1 and 3", drops, activations));
  endtask

  // Abort or error at each cycle after the pick
  localparam int WINDOW_OFFSETS = 8;
  localparam int WINDOW_LIMIT = 200;
  localparam int WINDOW_QUIET = 2000;

  task automatic end_at_offset(int offset, bit use_error);
    logic [`XT_JOB_W-1:0] v;
    int expect_state;
    int prior;
    int met_state;
    longint hit;
    bit taken = 0;
    expect_state = use_error ? `XT_JSTATE_ERROR : `XT_JSTATE_ABORTED;
    v = make_job(2, 10, 3, 0, 2, 1024, 1000, 4096, 'h800, 'h1000_0000, 'h0010_0000, 2, 16, 256, 0);
    take_job(v);
    reset_models();
    prior = results;

    // Find the pick cycle while the job is submitted
    fork
      submit(v, 0);
      begin
        do @(negedge clk); while (!(dut.can_pick && dut.pick_link == 3'd2));
      end
    join

    // Raise the abort or the error offset cycles after the pick
    repeat (offset) @(negedge clk);
    met_state = dut.state_reg;
    hit = now;
    if (use_error) mem_err_pulse = 6'b000100;
    else begin
      job_abort = 1;
      job_abort_link = 3'd2;
    end
    @(negedge clk);
    job_abort = 0;
    mem_err_pulse = 0;

    // Wait a bounded time for the result
    repeat (WINDOW_LIMIT) begin
      if (results != prior) begin
        taken = 1;
        break;
      end
      @(negedge clk);
    end
    checks++;
    if (!taken) begin
      fail($sformatf(
           "%s at pick + %0d (state %0d): no result within %0d cycles, link state %0d, cap_arm %0d",
           use_error ? "error" : "abort",
           offset,
           met_state,
           WINDOW_LIMIT,
           link_state[2*3+:3],
           cap_arm
           ));
      // End the job that ran on
      prior = results;
      if (use_error) begin
        mem_err_pulse = 6'b000100;
        @(negedge clk);
        mem_err_pulse = 0;
      end else abort_link(2);
      while (results == prior) @(negedge clk);
      repeat (100) @(negedge clk);
      return;
    end
    $display("%s at pick + %0d (state %0d): result state %0d after %0d cycles",
             use_error ? "error" : "abort", offset, met_state, last_res[`XT_RES_STATE], now - hit);
    checks++;
    if (last_res[`XT_RES_LINK] != 3'd2 || last_res[`XT_RES_STATE] != expect_state[2:0])
      fail($sformatf(
           "pick + %0d: result link %0d state %0d, expected link 2 state %0d",
           offset,
           last_res[`XT_RES_LINK],
           last_res[`XT_RES_STATE],
           expect_state
           ));
    checks++;
    if (link_state[2*3+:3] != expect_state[2:0])
      fail($sformatf(
           "pick + %0d: link state %0d does not show the outcome", offset, link_state[2*3+:3]));

    // The ended job must not arm or capture afterwards
    prior = results;
    repeat (WINDOW_QUIET) begin
      @(negedge clk);
      if (cap_arm || cap_start || results != prior) begin
        fail($sformatf("pick + %0d: job went on after its end", offset));
        break;
      end
    end
    checks++;
    if (bank_owner != '0 || engine_busy || capturing)
      fail($sformatf("pick + %0d: banks, engine or capture kept after the end", offset));
  endtask

  task automatic test_end_window(bit use_error);
    // An error ends only an armed or active job, so it starts one cycle after the pick
    for (int offset = use_error ? 1 : 0; offset < WINDOW_OFFSETS; offset++)
      end_at_offset(offset, use_error);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "order_k1_kept";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("eng_lat=%d", eng_lat));
    $display("sequencer test %s, seed %0d", test_name, seed);
    void'($urandom(seed));
    for (int l = 0; l < 8; l++) set_code(l, 131071, 17);
    slot_links = '{1, 2, 3, 5};
    repeat (5) @(negedge clk);
    rst_n = 1;
    repeat (5) @(negedge clk);

    case (test_name)
      "reject": test_reject();
      "tracking": test_tracking();
      "order_k1_kept": begin
        run_search(1, 10, 6, 0, 2, 4096, 16000, 3, 1, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 4) fail("configuration is not S = 4 kept");
      end
      "order_k1_notkept": begin
        run_search(1, 10, 3, 0, 3, 1024, 9 * 1024, 3, 1, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (j_kept) fail("configuration keeps the replica");
      end
      "order_k2_kept": begin
        run_search(2, 10, 6, 1, 4, 2048, 8000, 3, 1, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 4) fail("configuration is not S = 4 kept");
      end
      "order_k2_notkept": begin
        run_search(2, 10, 6, 1, 1, 1024, 6 * 1024, 4, 1, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (j_kept) fail("configuration keeps the replica");
      end
      "order_k4": begin
        run_search(5, 11, 8, 2, 2, 4096, 3 * 4096, 2, 1, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
      end
      "false_alarm": begin
        // Candidate at the first cell, prior the third replica is written
        cand_bin = 1;
        cand_step = 0;
        cand_times = 1;
        cand_confirm = 0;
        run_search(1, 10, 6, 0, 2, 4096, 16000, 3, 0, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (false_alarms != 1) fail("expected one false alarm");
        cand_bin   = 0;
        cand_step  = 0;
        cand_times = 1;
        run_search(2, 10, 6, 0, 2, 4096, 16000, 2, 0, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        cand_bin   = -1;
        cand_step  = 2;
        cand_times = 1;
        run_search(3, 10, 3, 0, 3, 1024, 5 * 1024, 3, 0, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
        checks++;
        if (false_alarms != 3) fail("expected three false alarms");
      end
      "detect": begin
        cand_bin = -1;
        cand_step = 1;
        cand_times = 1;
        cand_confirm = 1;
        run_search(1, 10, 6, 0, 2, 4096, 16000, 3, 0, `XT_JSTATE_DETECTED);
        check_ledger(2 * j_s + 1);
        checks++;
        if (last_res[`XT_RES_CHIPS] != 25'h123456 || last_res[`XT_RES_BIN] != 8'hFF ||
            last_res[`XT_RES_METRIC] != 32'h00BEEF00 || last_res[`XT_RES_NS] != 3)
          fail("detection fields not passed on");
      end
      "budget": begin
        // Budget below one cell plus verification, signal in a late cell
        cand_bin = 1;
        cand_step = 2;
        cand_times = 1;
        cand_confirm = 1;
        slot_len = 20000;
        run_search(1, 10, 6, 0, 2, 4096, 16000, 3, 0, `XT_JSTATE_DETECTED, 6000);
        check_ledger(j_s + 2);
        $display("budget: %0d activations, fewest cells in a resumed activation %0d", activations,
                 min_activation_cells);
        checks++;
        if (activations > j_s + 3) fail("too many activations");
        if (activations < 3) fail("budget did not split the search");
        if (min_activation_cells < 1) fail("an activation completed no cell");
      end
      "abort": begin
        fork
          run_search(2, 10, 6, 0, 2, 4096, 16000, 4, 0, `XT_JSTATE_ABORTED);
          begin
            @(posedge cap_done);
            repeat (30000) @(negedge clk);
            abort_link(2);
          end
        join
        repeat (20) @(negedge clk);
        checks++;
        if (bank_owner != '0) fail("banks kept after abort");
        if (engine_busy) fail("engine busy after abort");
        // Abort during verification
        cand_bin = 0;
        cand_step = 1;
        cand_times = 1;
        cand_confirm = 1;
        fork
          run_search(3, 10, 3, 0, 2, 1024, 4096, 2, 0, `XT_JSTATE_ABORTED);
          begin
            @(posedge verify_grant);
            repeat (100) @(negedge clk);
            abort_link(3);
          end
        join
        repeat (100) @(negedge clk);
        checks++;
        if (bank_owner != '0) fail("banks kept after abort in verification");
        // Abort during the capture
        cand_times = 0;
        fork
          run_search(5, 10, 3, 0, 2, 1024, 4096, 2, 0, `XT_JSTATE_ABORTED);
          begin
            @(posedge cap_start);
            repeat (500) @(negedge clk);
            checks++;
            if (!capturing) fail("capture not running");
            abort_link(5);
          end
        join
        repeat (100) @(negedge clk);
        checks++;
        if (bank_owner != '0 || capturing) fail("capture or banks kept after abort in capture");
      end
      "abort_at_go": begin
        // Abort in the cycle of a product go with the next product descriptor queued, so that the
        // stop withdraws that descriptor while the product unit still holds the frame it starts
        fork
          run_search(2, 10, 6, 0, 2, 4096, 16000, 4, 0, `XT_JSTATE_ABORTED);
          begin
            bit at_go;
            bit queued;
            @(posedge cap_done);
            do begin
              @(negedge clk);
              at_go = dut.u_sched.go_fire && dut.u_sched.head_src == 2'd2;
              queued = dut.u_sched.q_count_reg >= 3'd2 &&
                  dut.u_sched.q_src_reg[dut.u_sched.q_head_reg+2'd1] == 2'd2;
            end while (!(at_go && queued));
            job_abort = 1;
            job_abort_link = 3'd2;
            @(negedge clk);
            job_abort = 0;
            checks++;
            if (!(dut.sched_stop && m_go[2] && m_prep_valid[2] && !s_prep_ready[2]))
              fail("no product descriptor waiting in the cycle of the stop");
            @(negedge clk);
            checks++;
            if (m_prep_valid[2]) fail("product descriptor not withdrawn by the stop");
            $display("product descriptor withdrawn by the stop at cycle %0d", now);
          end
        join
        repeat (20) @(negedge clk);
        checks++;
        if (bank_owner != '0) fail("banks kept after abort");
        if (engine_busy) fail("engine busy after abort");
      end
      "start_drop": test_start_drop();
      "slot_drop": begin
        // The first slot is too short for the capture
        slot_len = 2000;
        fork
          run_search(1, 10, 3, 0, 2, 1024, 2048, 1, 0, `XT_JSTATE_NOT_FOUND);
          begin
            wait (drops >= 2);
            slot_len = 40000;
          end
        join
        check_ledger(j_s * j_bins);
        checks++;
        if (drops < 2) fail("no capture was dropped");
        $display("slot_drop: %0d drops, %0d activations", drops, activations);
      end
      "blocked": begin
        // A second link waits while the first owns the banks
        logic [`XT_JOB_W-1:0] v;
        bit overlap = 0;
        v = make_job(5, 10, 6, 0, 2, 4096, 0, 16000, 0, 'h1000_0000, 'h10_0000, 2, 16, 256, 0);
        fork
          run_search(1, 10, 6, 0, 2, 4096, 16000, 3, 0, `XT_JSTATE_NOT_FOUND);
          begin
            @(posedge cap_done);
            submit(v, 0);
            while (link_state[1*3+:3] == `XT_JSTATE_ACTIVE) begin
              @(negedge clk);
              if (cap_arm && cap_link == 5) overlap = 1;
            end
          end
        join
        checks++;
        if (overlap) fail("second job armed while the first owned the banks");
        take_job(v);
        reset_models();
        wait_result(5, `XT_JSTATE_NOT_FOUND);
        check_ledger(j_s * j_bins);
      end
      "mem_error": begin
        fork
          run_search(2, 10, 6, 0, 2, 4096, 16000, 4, 0, `XT_JSTATE_ERROR);
          begin
            @(posedge cap_done);
            repeat (15000) @(negedge clk);
            mem_err_pulse = 6'b010000;
            @(negedge clk);
            mem_err_pulse = 0;
          end
        join
        repeat (20) @(negedge clk);
        checks++;
        if (bank_owner != '0) fail("banks kept after an error");
      end
      "order_p2_kept": begin
        // Eight slots above the four packed spectra, the last one in bank 6
        run_search(1, 10, 6, 0, 2, 2048, 16000, 3, 1, `XT_JSTATE_NOT_FOUND, 0, 1);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 8) fail("configuration is not S = 8 kept");
      end
      "order_p2_notkept": begin
        run_search(2, 10, 5, 0, 1, 1024, 9 * 1024, 3, 1, `XT_JSTATE_NOT_FOUND, 0, 1);
        check_ledger(j_s * j_bins);
        checks++;
        if (j_kept) fail("configuration keeps the replica");
      end
      "order_p2_k2": begin
        run_search(3, 10, 6, 1, 2, 2048, 3 * 2048, 3, 1, `XT_JSTATE_NOT_FOUND, 0, 1);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 3) fail("configuration is not S = 3 kept");
      end
      "order_p2_wide": begin
        slot_len = 60000;
        run_search(5, 13, 6, 0, 2, 16384, 2 * 16384, 2, 1, `XT_JSTATE_NOT_FOUND, 0, 1);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 2) fail("configuration is not S = 2 kept");
      end
      "order_p4": begin
        run_search(1, 10, 10, 0, 1, 2048, 4 * 2048, 2, 1, `XT_JSTATE_NOT_FOUND, 0, 2);
        check_ledger(j_s * j_bins);
        checks++;
        if (!j_kept || j_s != 4) fail("configuration is not S = 4 kept");
        run_search(2, 10, 10, 0, 2, 2048, 6 * 2048, 2, 1, `XT_JSTATE_NOT_FOUND, 0, 2);
        check_ledger(j_s * j_bins);
        checks++;
        if (j_kept) fail("configuration keeps the replica");
      end
      "handoff_p2": test_handoff_fold();
      "rate_p2": test_rate_fold(1);
      "rate_p4": test_rate_fold(2);
      "abort_window": test_end_window(0);
      "error_window": test_end_window(1);
      "rate_nth2": test_rate(2);
      "rate_nth4": test_rate(4);
      "rate_split_nth2": test_rate_split(2);
      "rate_split_nth4": test_rate_split(4);
      default: fail({"unknown test ", test_name});
    endcase

    repeat (50) @(negedge clk);
    $display("%0d checks, %0d errors, %0d ignored cell results", checks, errors, ignored);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
