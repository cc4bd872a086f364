// Tracker unit testbench
`include "xt_defs.vh"

package tb_xt_trk_pkg;
  int fifo_depth = `XT_TRK_FIFO_DEPTH;
  int fifo_requests;
  int fifo_drops;
  int fifo_max_fill;
  int fifo_errors;

  // Loop processor answers in the order given, per lane
  bit [`XT_UPD_W-1:0] answers[2][$];
endpackage

// Sample FIFO occupancy from its own ports, for the expected drop count
module tb_xt_trk_fifo_probe (
    input wire clk,
    input wire rst_n,
    input wire s_smp_valid,
    input wire s_smp_active,
    input wire s_smp_last,
    input wire m_valid,
    input wire m_ready
);
  import tb_xt_trk_pkg::*;

  bit open_slot;
  int fill;

  always @(posedge clk) begin
    bit request;
    bit pop;
    if (!rst_n) begin
      open_slot = 1'b0;
      fill = 0;
    end else begin
      request = s_smp_valid && (s_smp_active || open_slot);
      pop = m_valid && m_ready;
      if (s_smp_valid) open_slot = s_smp_active && !s_smp_last;
      if (pop && fill == 0) fifo_errors++;
      // Drop on a full FIFO, whatever leaves in the same cycle
      if (request) begin
        fifo_requests++;
        if (fill >= fifo_depth) fifo_drops++;
        else fill++;
      end
      if (pop && fill > 0) fill--;
      if (fill > fifo_max_fill) fifo_max_fill = fill;
    end
  end
endmodule

bind xt_trk_fifo tb_xt_trk_fifo_probe u_tb_probe (
    .clk(clk),
    .rst_n(rst_n),
    .s_smp_valid(s_smp_valid),
    .s_smp_active(s_smp_active),
    .s_smp_last(s_smp_last),
    .m_valid(m_valid),
    .m_ready(m_ready)
);

// Loop processor answers from its own ports
module tb_xt_trk_answer_probe (
    input wire                 clk,
    input wire                 rst_n,
    input wire                 m_upd_valid,
    input wire                 m_upd_lane,
    input wire [`XT_UPD_W-1:0] m_upd
);
  import tb_xt_trk_pkg::*;

  always @(posedge clk) begin
    if (rst_n && m_upd_valid) answers[m_upd_lane].push_back(m_upd);
  end
endmodule

bind xt_trk_loop tb_xt_trk_answer_probe u_tb_answer_probe (
    .clk(clk),
    .rst_n(rst_n),
    .m_upd_valid(m_upd_valid),
    .m_upd_lane(m_upd_lane),
    .m_upd(m_upd)
);

module tb_xt_trk #(
    parameter int LINKS = `XT_LINKS
);
  import tb_xt_trk_pkg::*;

  localparam int LINK_W = (LINKS > 4) ? `XT_LINK_W : (LINKS > 2) ? 2 : 1;
  localparam int CFG_W = `XT_TRK_CFG_W;
  localparam int STATUS_W = `XT_TRK_STATUS_W;
  localparam int STATE_W = `XT_TSTATE_W;
  localparam int MEM_WORDS = 1 << `XT_MEM_AW;
  localparam int DRAIN = 6000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Tracker ports
  logic s_smp_valid;
  logic [`XT_SAMPLE_TDATA_W-1:0] s_smp_data;
  logic [LINK_W-1:0] s_smp_link;
  logic s_smp_active;
  logic s_smp_first;
  logic s_smp_last;
  logic [`XT_TIME_W-1:0] s_smp_time;
  logic [`XT_TIME_W-1:0] sample_count;
  logic time_strobe;
  logic s_ho_valid;
  logic [`XT_HO_W-1:0] s_ho_cmd;
  logic ho_done;
  logic mem_req;
  logic [`XT_MEM_AW-1:0] mem_addr;
  logic [`XT_WORD_W-1:0] mem_rdata;
  logic trk_jreq_valid;
  logic trk_jreq_ready;
  logic [`XT_CODE_CFG_W-1:0] trk_jreq_cfg;
  logic [`XT_CODE_W-1:0] trk_jreq_phase;
  logic [LINKS*CFG_W-1:0] trk_cfg;
  logic stop_valid;
  logic [LINK_W-1:0] stop_link;
  logic [LINKS*STATE_W-1:0] link_state;
  logic [LINKS*STATUS_W-1:0] link_status;
  logic m_rec_valid;
  logic m_rec_ready;
  logic [255:0] m_rec_data;
  logic drop_pulse;
  logic overlap_pulse;
  logic lost_pulse;

  // Jump engine with its other two clients idle
  logic [`XT_JUMP_CLIENTS-1:0] jreq_valid;
  logic [`XT_JUMP_CLIENTS-1:0] jreq_ready;
  logic [`XT_JUMP_CLIENTS*`XT_CODE_CFG_W-1:0] jreq_cfg;
  logic [`XT_JUMP_CLIENTS*`XT_CODE_W-1:0] jreq_phase;
  logic [`XT_JUMP_CLIENTS-1:0] jresp_valid;
  logic [`XT_CODE_W-1:0] jresp_state;
  logic [`XT_CODE_W-1:0] jresp_phase;

  assign jreq_valid = {2'b00, trk_jreq_valid};
  assign jreq_cfg = {{(2 * `XT_CODE_CFG_W) {1'b0}}, trk_jreq_cfg};
  assign jreq_phase = {{(2 * `XT_CODE_W) {1'b0}}, trk_jreq_phase};
  assign trk_jreq_ready = jreq_ready[`XT_JUMP_TRK];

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

  xt_trk #(
      .LINKS(LINKS)
  ) u_trk (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_smp_valid  (s_smp_valid),
      .s_smp_data   (s_smp_data),
      .s_smp_link   (s_smp_link),
      .s_smp_active (s_smp_active),
      .s_smp_first  (s_smp_first),
      .s_smp_last   (s_smp_last),
      .s_smp_time   (s_smp_time),
      .sample_count (sample_count),
      .time_strobe  (time_strobe),
      .s_ho_valid   (s_ho_valid),
      .s_ho_cmd     (s_ho_cmd),
      .ho_done      (ho_done),
      .mem_req      (mem_req),
      .mem_addr     (mem_addr),
      .mem_rdata    (mem_rdata),
      .m_jreq_valid (trk_jreq_valid),
      .m_jreq_ready (trk_jreq_ready),
      .m_jreq_cfg   (trk_jreq_cfg),
      .m_jreq_phase (trk_jreq_phase),
      .jresp_valid  (jresp_valid[`XT_JUMP_TRK]),
      .jresp_state  (jresp_state),
      .trk_cfg      (trk_cfg),
      .stop_valid   (stop_valid),
      .stop_link    (stop_link),
      .link_state   (link_state),
      .link_status  (link_status),
      .m_rec_valid  (m_rec_valid),
      .m_rec_ready  (m_rec_ready),
      .m_rec_data   (m_rec_data),
      .drop_pulse   (drop_pulse),
      .overlap_pulse(overlap_pulse),
      .lost_pulse   (lost_pulse)
  );

  // Bookkeeping
  string cases;
  // Deliberately wrong expectation, to show that a check fires
  string perturb;
  longint cycle = 0;
  longint max_cycles;
  int errors = 0;
  int checks = 0;
  int epoch = 0;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 3000000;
    repeat (max_cycles) @(posedge clk);
    $display("ERROR: watchdog after %0d cycles", max_cycles);
    $display("TEST FAILED");
    $finish;
  end

  // Capture memory, answering three cycles after each request
  logic [`XT_WORD_W-1:0] mem[MEM_WORDS];
  logic [`XT_WORD_W-1:0] read_pipe[3];

  always @(posedge clk) begin
    read_pipe[0] <= mem_req ? mem[mem_addr] : $urandom;
    read_pipe[1] <= read_pipe[0];
    read_pipe[2] <= read_pipe[1];
  end
  assign mem_rdata = read_pipe[2];

  // Handoff pass reads in sample order
  bit pass_open = 0;
  int pass_log2n;
  int pass_log2k;
  int pass_reads;
  int pass_done_count;
  longint pass_start;
  int ho_done_total = 0;
  int reads_total = 0;

  // Pass length: the capture at one sample per cycle, the dump work of its sixteen periods and its start
  localparam int PASS_DUMP_CYCLES = 256;
  localparam int PASS_START_CYCLES = 512;

  function automatic int capture_address(int s, int log2n, int log2k);
    int n = 1 << log2n;
    int k = 1 << log2k;
    int channel = s >> (log2n + log2k + 1);
    int phase = s & (k - 1);
    int position = (s & (2 * n * k - 1)) >> log2k;
    int lane = position >= n;
    return (lane << 16) | (`XT_CAPTURE_BASE + channel * 'h1000 + phase * (n >> 2) +
                           ((position & (n - 1)) >> 2));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (mem_req) begin
        reads_total++;
        check(pass_open, $sformatf("memory read 0x%05h outside a handoff pass", mem_addr));
        if (pass_open) begin
          if (pass_reads < (4 << (pass_log2n + pass_log2k)))
            check(mem_addr == capture_address(pass_reads, pass_log2n, pass_log2k
                  ) + (perturb == "address"), $sformatf(
                  "pass read %0d at 0x%05h, expected 0x%05h",
                  pass_reads,
                  mem_addr,
                  capture_address(
                      pass_reads, pass_log2n, pass_log2k
                  )
                  ));
          pass_reads++;
        end
      end
      if (ho_done) begin
        longint cycles;
        longint bound;
        cycles = cycle - pass_start;
        bound  = (4 << (pass_log2n + pass_log2k)) + 16 * PASS_DUMP_CYCLES + PASS_START_CYCLES;
        ho_done_total++;
        pass_done_count++;
        check(pass_open, "ho_done without a running pass");
        $display("[%0d] ho_done, pass of %0d samples in %0d cycles (bound %0d)", cycle,
                 4 << (pass_log2n + pass_log2k), cycles, bound);
        check(cycles <= bound, $sformatf("pass in %0d cycles, bound %0d", cycles, bound));
        check(pass_reads == (4 << (pass_log2n + pass_log2k)) + (perturb == "reads"), $sformatf(
              "ho_done after %0d pass reads, expected 4NK = %0d",
              pass_reads,
              4 << (pass_log2n + pass_log2k)
              ));
        pass_open = 0;
      end
    end
  end

  // Record sink with random backpressure and stalls
  int stall_left = 0;
  int sink_ready_pct = 70;
  int case_links;

  always @(posedge clk) begin
    if (stall_left > 0) stall_left--;
    m_rec_ready <= (stall_left <= 1) && ($urandom_range(99) < sink_ready_pct);
  end

  // Outputs quiet in reset
  logic rst_n_q = 1'b0;
  always @(posedge clk) begin
    rst_n_q <= rst_n;
    if (!rst_n && !rst_n_q && cycle > 2)
      check(
          (perturb == "quiet") ^ (!m_rec_valid && !mem_req && !trk_jreq_valid && !ho_done && !drop_pulse &&
            !overlap_pulse && !lost_pulse),
          "valid and pulse outputs low in reset");
  end

  // Record handshake
  logic rec_wait = 1'b0;
  logic [255:0] rec_held;
  always @(posedge clk) begin
    if (!rst_n) rec_wait <= 1'b0;
    else begin
      if (rec_wait) check(m_rec_valid && m_rec_data == rec_held, "record held until taken");
      rec_wait <= m_rec_valid && !m_rec_ready;
      rec_held <= m_rec_data;
    end
  end

  // Expected records
  int exp_index[string];
  int exp_first[$];
  int exp_count[$];
  int exp_mode[$];
  int exp_epoch[$];
  longint exp_time[$];
  int exp_link[$];
  bit exp_matched[$];
  bit [63:0] alt_beat0[$];
  bit [63:0] alt_beat1[$];
  bit [63:0] alt_beat2[$];
  bit [63:0] alt_beat3[$];
  bit alt_backward[$];

  // Expected and observed {status, state} sequences of every link and epoch
  int seq_first[string];
  int seq_count[string];
  // Status bits compared, the others are masked off before the sequence is formed
  int seq_mask[string];
  int seq_values[$];
  string obs_key[$];
  int obs_value[$];
  int expect_overlaps;
  int expect_lost;
  int expect_passes;
  int expect_drops;
  int expect_backward;
  int expect_epochs;
  int expect_dumps[2];

  // Expected dumps of each lane in order
  bit [`XT_DUMP_W-1:0] dump_expected[2][$];

  // Expected answers of each lane in order, with the period left open where the model has none
  bit [`XT_UPD_W-1:0] answer_expected[2][$];
  bit answer_period_open[2][$];

  function automatic string record_key(int e, longint t, int link);
    return $sformatf("%0d_%0h_%0d", e, t, link);
  endfunction

  function automatic string seq_key(int e, int link);
    return $sformatf("%0d_%0d", e, link);
  endfunction

  function automatic bit load_expected(string path);
    int fd = $fopen(path, "r");
    string kind;
    if (fd == 0) return 0;
    while ($fscanf(
        fd, "%s", kind
    ) == 1) begin
      if (kind == "x") begin
        int e, link, mode, count;
        longint t;
        void'($fscanf(fd, "%d %h %d %d %d", e, t, link, mode, count));
        exp_index[record_key(e, t, link)] = exp_first.size();
        exp_first.push_back(alt_backward.size());
        exp_count.push_back(count);
        exp_mode.push_back(mode);
        exp_epoch.push_back(e);
        exp_time.push_back(t);
        exp_link.push_back(link);
        exp_matched.push_back(0);
        for (int a = 0; a < count; a++) begin
          bit [63:0] b0, b1, b2, b3;
          int backward;
          void'($fscanf(fd, "%h %h %h %h %d", b0, b1, b2, b3, backward));
          alt_beat0.push_back(b0);
          alt_beat1.push_back(b1);
          alt_beat2.push_back(b2);
          alt_beat3.push_back(b3);
          alt_backward.push_back(backward != 0);
        end
      end else if (kind == "q") begin
        int e, link, count, value, mask;
        string k;
        void'($fscanf(fd, "%d %d %d %h", e, link, count, mask));
        k = seq_key(e, link);
        seq_first[k] = seq_values.size();
        seq_count[k] = count;
        seq_mask[k] = mask;
        for (int v = 0; v < count; v++) begin
          void'($fscanf(fd, "%h", value));
          seq_values.push_back(value);
        end
      end else if (kind == "u") begin
        int lane, link, full, last, first, gen, count, log2t;
        longint t;
        bit [31:0] chip, frac, cphase, m[6], fcw_used, fcw_before, phase_step;
        bit [`XT_DUMP_W-1:0] d;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %h %h %h %h %h %h %h %h %h %h %h %h %h",
            lane,
            link,
            full,
            last,
            first,
            gen,
            count,
            log2t,
            t,
            chip,
            frac,
            cphase,
            m[0],
            m[1],
            m[2],
            m[3],
            m[4],
            m[5],
            fcw_used,
            fcw_before,
            phase_step
        ));
        d = '0;
        d[`XT_DUMP_FCW_USED] = fcw_used;
        d[`XT_DUMP_FCW_BEFORE] = fcw_before;
        d[`XT_DUMP_STEP] = phase_step[`XT_TRK_STEP_W-1:0];
        d[`XT_DUMP_LINK] = link[2:0];
        d[`XT_DUMP_LANE] = lane[0];
        d[`XT_DUMP_FULL] = full[0];
        d[`XT_DUMP_LAST] = last[0];
        d[`XT_DUMP_FIRST] = first[0];
        d[`XT_DUMP_GEN] = gen[`XT_TRK_GEN_W-1:0];
        d[`XT_DUMP_COUNT] = count[`XT_TRK_COUNT_W-1:0];
        d[`XT_DUMP_LOG2T] = log2t[3:0];
        d[`XT_DUMP_TIME] = t[47:0];
        d[`XT_DUMP_CHIP] = chip[`XT_CODE_W-1:0];
        d[`XT_DUMP_FRAC] = frac;
        d[`XT_DUMP_CPHASE] = cphase;
        d[`XT_DUMP_EI] = m[0];
        d[`XT_DUMP_EQ] = m[1];
        d[`XT_DUMP_PI] = m[2];
        d[`XT_DUMP_PQ] = m[3];
        d[`XT_DUMP_LI] = m[4];
        d[`XT_DUMP_LQ] = m[5];
        dump_expected[lane].push_back(d);
      end else if (kind == "w") begin
        int lane, link, log2t;
        bit [35:0] rate;
        bit [31:0] fcw, phase_step;
        bit [`XT_UPD_W-1:0] a;
        void'($fscanf(fd, "%d %d %h %h %d %h", lane, link, rate, fcw, log2t, phase_step));
        a = '0;
        a[`XT_UPD_LINK] = link[2:0];
        a[`XT_UPD_RATE] = rate[`XT_TRK_RATE_W-1:0];
        a[`XT_UPD_FCW] = fcw;
        a[`XT_UPD_LOG2T] = (log2t < 0) ? 4'd0 : log2t[3:0];
        a[`XT_UPD_STEP] = phase_step[`XT_TRK_STEP_W-1:0];
        answer_expected[lane].push_back(a);
        answer_period_open[lane].push_back(log2t < 0);
      end else if (kind == "n") begin
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d",
            expect_overlaps,
            expect_lost,
            expect_passes,
            expect_drops,
            expect_backward,
            expect_epochs,
            expect_dumps[0],
            expect_dumps[1]
        ));
      end else begin
        check(0, {"unknown expectation ", kind});
        break;
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Check every record as it is taken
  int records_seen = 0;
  int overlap_flags = 0;
  int backward_matches = 0;
  longint last_time = -1;
  int last_link = -1;
  int last_epoch = -1;

  function automatic void check_record(bit [255:0] data);
    bit [63:0] b[4];
    longint t;
    int link;
    string k;
    int e;
    bit found = 0;
    bit forward_found = 0;
    bit [63:0] mask;
    for (int i = 0; i < 4; i++) b[i] = data[64*i+:64];
    t = longint'(b[0][47:0]);
    link = b[0][55:53];
    records_seen++;
    if (b[0][49]) overlap_flags++;
    check(b[0][63:56] == `XT_REC_TRK, $sformatf("record type 0x%02h", b[0][63:56]));
    if (epoch == last_epoch && t == last_time)
      check(link > last_link, $sformatf("records of strobe %0d in link order", t));
    last_epoch = epoch;
    last_time = t;
    last_link = link;
    k = record_key(epoch, t, link);
    if (!exp_index.exists(k)) begin
      check(0, $sformatf(
            "unexpected record of link %0d at strobe time %0d (epoch %0d)", link, t, epoch));
      $display("  got      %016h %016h %016h %016h", b[0], b[1], b[2], b[3]);
      return;
    end
    e = exp_index[k];
    check(!exp_matched[e], $sformatf("one record of link %0d at strobe time %0d", link, t));
    exp_matched[e] = 1;
    mask = (exp_mode[e] & 2) ? ~(64'h1 << 49) : ~64'h0;
    for (int a = exp_first[e]; a < exp_first[e] + exp_count[e]; a++) begin
      if ((b[0] & mask) == (alt_beat0[a] & mask) && b[1] == alt_beat1[a] && b[2] == alt_beat2[a] &&
          b[3] == alt_beat3[a]) begin
        found = 1;
        if (!alt_backward[a]) forward_found = 1;
      end
    end
    if (found && !forward_found) backward_matches++;
    check(found, $sformatf(
          "record of link %0d at strobe time %0d matches one of %0d model contexts",
          link,
          t,
          exp_count[e]
          ));
    if (!found) begin
      $display("  got      %016h %016h %016h %016h", b[0], b[1], b[2], b[3]);
      for (int a = exp_first[e]; a < exp_first[e] + exp_count[e]; a++)
      $display(
          "  expected %016h %016h %016h %016h",
          alt_beat0[a],
          alt_beat1[a],
          alt_beat2[a],
          alt_beat3[a]
      );
    end
  endfunction

  // Compare a dump taken by the loop with the model's next dump of its lane
  int dumps_handed[2] = '{0, 0};

  function automatic void check_dump(int lane, bit [`XT_DUMP_W-1:0] got);
    bit [`XT_DUMP_W-1:0] want;
    if (dumps_handed[lane] >= dump_expected[lane].size()) begin
      check(0, $sformatf(
            "lane %0d dump %0d beyond the model's %0d",
            lane,
            dumps_handed[lane],
            dump_expected[lane].size()
            ));
      return;
    end
    want = dump_expected[lane][dumps_handed[lane]];
    check(got == want, $sformatf(
          "lane %0d dump %0d of link %0d matches the model",
          lane,
          dumps_handed[lane],
          want[`XT_DUMP_LINK]
          ));
    if (got != want && errors <= 30) begin
      shortint got_step = got[`XT_DUMP_STEP];
      shortint want_step = want[`XT_DUMP_STEP];
      $display("  got      count %0d t %0d full %0d last %0d first %0d gen %0d time %0d step %0d",
               got[`XT_DUMP_COUNT], got[`XT_DUMP_LOG2T], got[`XT_DUMP_FULL], got[`XT_DUMP_LAST],
               got[`XT_DUMP_FIRST], got[`XT_DUMP_GEN], got[`XT_DUMP_TIME], got_step);
      $display("           phase %0h %08h %08h means %08h %08h %08h %08h %08h %08h",
               got[`XT_DUMP_CHIP], got[`XT_DUMP_FRAC], got[`XT_DUMP_CPHASE], got[`XT_DUMP_EI],
               got[`XT_DUMP_EQ], got[`XT_DUMP_PI], got[`XT_DUMP_PQ], got[`XT_DUMP_LI],
               got[`XT_DUMP_LQ]);
      $display("  expected count %0d t %0d full %0d last %0d first %0d gen %0d time %0d step %0d",
               want[`XT_DUMP_COUNT], want[`XT_DUMP_LOG2T], want[`XT_DUMP_FULL],
               want[`XT_DUMP_LAST], want[`XT_DUMP_FIRST], want[`XT_DUMP_GEN], want[`XT_DUMP_TIME],
               want_step);
      $display("           phase %0h %08h %08h means %08h %08h %08h %08h %08h %08h",
               want[`XT_DUMP_CHIP], want[`XT_DUMP_FRAC], want[`XT_DUMP_CPHASE], want[`XT_DUMP_EI],
               want[`XT_DUMP_EQ], want[`XT_DUMP_PI], want[`XT_DUMP_PQ], want[`XT_DUMP_LI],
               want[`XT_DUMP_LQ]);
    end
  endfunction

  // Compare every answer of the loop processor with the model's answer to the same dump
  int answers_checked[2] = '{0, 0};

  function automatic void check_answer(int lane, bit [`XT_UPD_W-1:0] got);
    bit [`XT_UPD_W-1:0] want;
    bit [`XT_UPD_W-1:0] mask = '1;
    if (answers_checked[lane] >= answer_expected[lane].size()) begin
      check(0, $sformatf("lane %0d answer %0d beyond the model's %0d", lane, answers_checked[lane],
                         answer_expected[lane].size()));
      return;
    end
    want = answer_expected[lane][answers_checked[lane]];
    if (answer_period_open[lane][answers_checked[lane]]) mask[`XT_UPD_LOG2T] = '0;
    check((got & mask) == (want & mask), $sformatf(
          "lane %0d answer %0d to link %0d matches the model", lane, answers_checked[lane],
          want[`XT_UPD_LINK]));
    if ((got & mask) != (want & mask) && errors <= 30) begin
      shortint got_step = got[`XT_UPD_STEP];
      shortint want_step = want[`XT_UPD_STEP];
      $display("  got      rate %09h fcw %08h t %0d step %0d", got[`XT_UPD_RATE], got[`XT_UPD_FCW],
               got[`XT_UPD_LOG2T], got_step);
      $display("  expected rate %09h fcw %08h t %0d step %0d", want[`XT_UPD_RATE],
               want[`XT_UPD_FCW], want[`XT_UPD_LOG2T], want_step);
    end
    answers_checked[lane]++;
  endfunction

  always @(posedge clk) begin
    bit [`XT_UPD_W-1:0] answer;
    for (int lane = 0; lane < 2; lane++) begin
      while (answers[lane].size() > 0) begin
        answer = answers[lane].pop_front();
        if (expect_dumps[lane] >= 0) check_answer(lane, answer);
      end
    end
  end

  // Activity figures
  int jump_requests = 0;
  int record_valid_cycles = 0;
  always @(posedge clk) begin
    if (rst_n) begin
      jump_requests += trk_jreq_valid && trk_jreq_ready;
      record_valid_cycles += m_rec_valid;
      for (int lane = 0; lane < 2; lane++) begin
        if (u_trk.dump_valid[lane] && u_trk.dump_ready[lane]) begin
          if (expect_dumps[lane] >= 0) check_dump(lane, u_trk.dump[lane*`XT_DUMP_W+:`XT_DUMP_W]);
          dumps_handed[lane]++;
        end
      end
    end
  end

  // Cycles in which the live lane holds a sample it was offered
  int live_held = 0;
  int live_held_run = 0;
  int live_held_longest = 0;
  always @(posedge clk) begin
    if (rst_n && u_trk.lane_valid[0] && !u_trk.lane_ready[0]) begin
      live_held++;
      live_held_run++;
      if (live_held_run > live_held_longest) live_held_longest = live_held_run;
    end else live_held_run = 0;
  end

  // Stop armed on a dump: the stop goes out a set number of cycles after the loop takes that dump
  int arm_lane = -1;
  int arm_skip;
  int arm_delay;
  int arm_link;
  int stop_due = -1;
  always @(posedge clk) begin
    if (rst_n && arm_lane >= 0 && u_trk.dump_valid[arm_lane] && u_trk.dump_ready[arm_lane]) begin
      if (arm_skip == 0) begin
        $display("[%0d] lane %0d dump taken by the loop, stop of link %0d in %0d cycles", cycle,
                 arm_lane, arm_link, arm_delay);
        stop_due = arm_delay;
        arm_lane = -1;
      end else arm_skip--;
    end
  end

  // Pulses and link states
  int drops_seen = 0;
  int overlaps_seen = 0;
  int lost_seen = 0;
  int strobes_sent = 0;
  int monitor_epoch = -1;
  longint next_time = 0;
  int last_value[LINKS];

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_rec_valid && m_rec_ready) check_record(m_rec_data);
      drops_seen += drop_pulse;
      overlaps_seen += overlap_pulse;
      lost_seen += lost_pulse;
      check(drops_seen <= fifo_drops, "drop_pulse without a drop on a full FIFO");
      if (epoch != monitor_epoch) begin
        monitor_epoch = epoch;
        foreach (last_value[link]) last_value[link] = -1;
      end
      for (int link = 0; link < LINKS; link++) begin
        int value;
        value = {link_status[STATUS_W*link+:STATUS_W], link_state[STATE_W*link+:STATE_W]};
        if (value != last_value[link]) begin
          obs_key.push_back(seq_key(epoch, link));
          obs_value.push_back(value);
          last_value[link] = value;
        end
      end
    end
  end

  // Stimulus

  // One cycle of stimulus: every input of the cycle is set here, then the clock edge
  task automatic drive(bit valid, bit [15:0] data, bit [7:0] flags, longint t, bit strobe, bit ho,
                       bit stop);
    if (stop_due == 0) begin
      $display("[%0d] armed stop of link %0d", cycle, arm_link);
      stop = 1'b1;
      stop_link <= arm_link[LINK_W-1:0];
      stop_due = -1;
    end else if (stop_due > 0) stop_due--;
    s_smp_valid  <= valid;
    s_smp_data   <= data;
    s_smp_link   <= flags[LINK_W-1:0];
    s_smp_active <= valid && flags[3];
    s_smp_first  <= valid && flags[4];
    s_smp_last   <= valid && flags[5];
    s_smp_time   <= t[47:0];
    sample_count <= t[47:0];
    time_strobe  <= strobe;
    s_ho_valid   <= ho;
    stop_valid   <= stop;
    strobes_sent += strobe;
    @(posedge clk);
  endtask

  // An idle cycle without a beat; the next beat gets time next_time
  task automatic step();
    drive(1'b0, 16'($urandom), 8'($urandom_range(7)), next_time, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic drive_beat(bit [15:0] data, bit [7:0] flags, longint t, bit strobe);
    drive(1'b1, data, flags, t, strobe, 1'b0, 1'b0);
    next_time = t + 1;
  endtask

  task automatic handoff(string line);
    int number, link, log2n, log2k;
    bit [31:0] chips, frac, fcw, cfg1, cfg0, cfg2;
    longint t;
    logic [`XT_HO_W-1:0] cmd;
    string path;
    void'($sscanf(
        line,
        "h %d %d %d %d %h %h %h %h %h %h %h",
        number,
        link,
        log2n,
        log2k,
        chips,
        frac,
        fcw,
        t,
        cfg2,
        cfg1,
        cfg0
    ));
    path = $sformatf("%s/capture%0d.hex", cases, number);
    $readmemh(path, mem);
    cmd = '0;
    cmd[`XT_HO_LINK] = link[2:0];
    cmd[`XT_HO_LOG2N] = log2n[3:0];
    cmd[`XT_HO_LOG2K] = log2k[1:0];
    cmd[`XT_HO_CHIPS] = chips[24:0];
    cmd[`XT_HO_FRAC] = frac[7:0];
    cmd[`XT_HO_FCW] = fcw;
    cmd[`XT_HO_TIME] = t[47:0];
    cmd[`XT_HO_CFG] = {cfg2[15:0], cfg1, cfg0};
    $display("[%0d] handoff of link %0d, N %0d, K %0d, capture time %0d", cycle, link, 1 << log2n,
             1 << log2k, t);
    check(!pass_open, "handoff command while a pass runs");
    pass_open = 1;
    pass_log2n = log2n;
    pass_log2k = log2k;
    pass_reads = 0;
    pass_done_count = 0;
    pass_start = cycle;
    s_ho_cmd <= cmd;
    drive(1'b0, 16'd0, 8'd0, next_time, 1'b0, 1'b1, 1'b0);
  endtask

  task automatic run_commands(string path);
    int fd = $fopen(path, "r");
    string line, command;
    int lines = 0;
    if (fd == 0) begin
      check(0, {"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", command) != 1) continue;
      lines++;
      case (command)
        "m": $display("[%0d] %s", cycle, line.substr(2, line.len() - 2));
        "g": begin
          int link;
          bit [CFG_W-65:0] w2;
          bit [31:0] w1, w0;
          void'($sscanf(line, "g %d %h %h %h", link, w2, w1, w0));
          trk_cfg[CFG_W*link+:CFG_W] <= {w2, w1, w0};
          step();
        end
        "b": begin
          int gap, sa, sb;
          bit [15:0] data;
          bit [7:0] flags;
          longint t;
          void'($sscanf(line, "b %h %h %h %h %d %d", gap, data, flags, t, sa, sb));
          for (int g = gap; g > 0; g--)
          drive(1'b0, 16'($urandom), 8'($urandom_range(7)), t, (sa == g) || (sb == g), 1'b0, 1'b0);
          drive_beat(data, flags, t, (sa == 0) || (sb == 0));
        end
        "i": begin
          int count;
          longint t;
          void'($sscanf(line, "i %h %h", count, t));
          for (int n = 0; n < count; n++) drive_beat($urandom, 8'($urandom_range(7)), t + n, 1'b0);
        end
        "c": begin
          int count;
          void'($sscanf(line, "c %h", count));
          repeat (count) step();
        end
        "h": handoff(line);
        "d": begin
          int limit;
          int waited = 0;
          void'($sscanf(line, "d %h", limit));
          while (pass_open && waited < limit) begin
            step();
            waited++;
          end
          check(!pass_open, $sformatf("ho_done within %0d cycles", limit));
          $display("[%0d] pass done after %0d cycles, %0d reads", cycle, waited, pass_reads);
          // A second ho_done would show here
          repeat (50) step();
          check(pass_done_count == 1, $sformatf("one ho_done per pass, got %0d", pass_done_count));
        end
        "s": begin
          int link;
          void'($sscanf(line, "s %d", link));
          $display("[%0d] stop link %0d", cycle, link);
          stop_link <= link[LINK_W-1:0];
          drive(1'b0, 16'd0, 8'd0, next_time, 1'b0, 1'b0, 1'b1);
        end
        "p": begin
          int count;
          void'($sscanf(line, "p %h", count));
          stall_left = count;
        end
        "a": begin
          void'($sscanf(line, "a %d %d %d %d", arm_link, arm_lane, arm_skip, arm_delay));
          $display("[%0d] stop of link %0d armed on dump %0d of lane %0d", cycle, arm_link,
                   arm_skip, arm_lane);
        end
        "r": begin
          int count;
          void'($sscanf(line, "r %h", count));
          $display("[%0d] reset for %0d cycles", cycle, count);
          rst_n <= 1'b0;
          step();
          // A reset abandons the running pass without ho_done
          pass_open = 0;
          repeat (count - 1) step();
          rst_n <= 1'b1;
          epoch++;
        end
        "e": begin
          repeat (DRAIN) step();
        end
        default: check(0, {"unknown command ", command});
      endcase
    end
    $fclose(fd);
    $display("[%0d] %0d command lines run, %0d strobes sent", cycle, lines, strobes_sent);
  endtask

  // Final comparison
  task automatic final_checks();
    int required = 0;
    int optional_seen = 0;
    foreach (exp_first[e]) begin
      if (exp_mode[e] & 1) optional_seen += exp_matched[e];
      else begin
        required++;
        check(exp_matched[e], $sformatf(
              "record of link %0d at strobe time %0d (epoch %0d) received",
              exp_link[e],
              exp_time[e],
              exp_epoch[e]
              ));
      end
    end
    for (int e = 0; e < expect_epochs; e++) begin
      for (int link = 0; link < LINKS; link++) begin
        string k = seq_key(e, link);
        string got = "";
        string want = "";
        int seen = 0;
        int mask = seq_mask.exists(k) ? seq_mask[k] : -1;
        int value;
        int previous = -1;
        bit same = seq_first.exists(k);
        foreach (obs_key[i]) begin
          if (obs_key[i] == k) begin
            value = obs_value[i] & mask;
            if (seen > 0 && value == previous) continue;
            previous = value;
            got = {got, $sformatf(" %08h", value)};
            if (!same || seen >= seq_count[k] || value != seq_values[seq_first[k]+seen]) same = 0;
            seen++;
          end
        end
        if (seq_first.exists(k)) begin
          if (seen != seq_count[k]) same = 0;
          for (int i = 0; i < seq_count[k]; i++)
          want = {want, $sformatf(" %08h", seq_values[seq_first[k]+i])};
        end
        check(same, $sformatf("epoch %0d link %0d {status, state} sequence", e, link));
        if (!same) begin
          $display("  got     %s", got);
          $display("  expected%s", want);
        end
      end
    end
    check(epoch + 1 == expect_epochs, $sformatf("%0d resets", expect_epochs - 1));
    check(ho_done_total == expect_passes, $sformatf(
          "ho_done pulses %0d, expected %0d", ho_done_total, expect_passes));
    check(lost_seen == expect_lost, $sformatf("lost_pulse %0d, expected %0d", lost_seen, expect_lost
          ));
    check(overlaps_seen == expect_overlaps, $sformatf(
          "overlap_pulse %0d, expected %0d", overlaps_seen, expect_overlaps));
    check(overlap_flags == expect_overlaps, $sformatf(
          "records with the overlap flag %0d, expected %0d", overlap_flags, expect_overlaps));
    check(fifo_errors == 0, "sample FIFO popped while empty");
    check(
        drops_seen == fifo_drops, $sformatf(
        "drop_pulse %0d, FIFO rule %0d drops of %0d entries", drops_seen, fifo_drops, fifo_requests
        ));
    if (expect_drops < 0) check(drops_seen > 0, "the FIFO overflowed");
    else
      check(drops_seen == expect_drops, $sformatf(
            "drop_pulse %0d, expected %0d", drops_seen, expect_drops));
    for (int lane = 0; lane < 2; lane++) begin
      if (expect_dumps[lane] >= 0)
        check(answers_checked[lane] == answer_expected[lane].size(), $sformatf(
              "lane %0d had %0d answers from the loop, expected %0d",
              lane,
              answers_checked[lane],
              answer_expected[lane].size()
              ));
      if (expect_dumps[lane] >= 0)
        check(dumps_handed[lane] == expect_dumps[lane], $sformatf(
              "lane %0d handed %0d dumps to the loop, expected %0d",
              lane,
              dumps_handed[lane],
              expect_dumps[lane]
              ));
    end
    if (expect_backward > 0)
      check(backward_matches >= expect_backward, $sformatf(
            "%0d records propagated backward, at least %0d expected",
            backward_matches,
            expect_backward
            ));
    $display("%0d records checked (%0d required, %0d optional seen), %0d backward", records_seen,
             required, optional_seen, backward_matches);
    $display("%0d jump requests, %0d cycles with a record waiting", jump_requests,
             record_valid_cycles);
    $display(
        "%0d memory reads, %0d passes, %0d lock losses, %0d overlaps, %0d drops, FIFO fill up to %0d",
        reads_total, ho_done_total, lost_seen, overlaps_seen, drops_seen, fifo_max_fill);
    $display(
        "%0d live and %0d handoff dumps, live lane held a sample for %0d cycles, %0d at most in a row",
        dumps_handed[0], dumps_handed[1], live_held, live_held_longest);
    $display("%0d live and %0d handoff answers compared with the model", answers_checked[0],
             answers_checked[1]);
  endtask

  initial begin
    trk_cfg = '0;
    s_ho_cmd = '0;
    stop_link = '0;
    s_smp_time = '0;
    sample_count = '0;
    s_smp_valid = 1'b0;
    time_strobe = 1'b0;
    s_ho_valid = 1'b0;
    stop_valid = 1'b0;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    if (!$value$plusargs("perturb=%s", perturb)) perturb = "";
    if (perturb == "depth") fifo_depth = `XT_TRK_FIFO_DEPTH - 1;
    if (!$value$plusargs("ready=%d", sink_ready_pct)) sink_ready_pct = 70;
    if ($value$plusargs("links=%d", case_links))
      check(case_links == LINKS, $sformatf("cases written for %0d links", case_links));
    else check(LINKS == `XT_LINKS, "cases written for the full link count");
    check(load_expected({cases, "/expected.txt"}), "expectations read");
    $display("%0d expected records, %0d passes, %0d epochs", exp_first.size(), expect_passes,
             expect_epochs);
    repeat (5) step();
    rst_n <= 1'b1;
    run_commands({cases, "/commands.txt"});
    final_checks();
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
