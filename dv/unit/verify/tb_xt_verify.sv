// Verifier testbench
`include "xt_defs.vh"

module tb_xt_verify;

  localparam int CODE_L = 131071;
  localparam int CODE_D = 17;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush = 1'b0;
  logic [`XT_JOB_W-1:0] job = '0;
  logic [`XT_CODE_CFG_W-1:0] code_cfg;
  logic s_pk_valid = 1'b0;
  logic [127:0] s_pk_desc = '0;
  logic [13:0] s_pk_pos0 = '0;
  logic [32:0] s_pk_val0 = '0;
  logic s_pk_pass0 = 1'b0;
  logic [13:0] s_pk_pos1 = '0;
  logic [32:0] s_pk_val1 = '0;
  logic s_pk_pass1 = 1'b0;
  logic [47:0] s_pk_sum = '0;
  logic [7:0] s_pk_exp = '0;
  wire m_cell_valid;
  wire [15:0] m_cell_step;
  wire [7:0] m_cell_bin;
  wire m_cell_candidate;
  logic verify_grant = 1'b0;
  wire m_vcmd_valid;
  logic m_vcmd_ready = 1'b0;
  wire [31:0] m_vcmd_fcw;
  wire [3:0] m_vcmd_log2n;
  wire [1:0] m_vcmd_log2k;
  wire [1:0] m_vcmd_log2p;
  logic s_vs_valid = 1'b0;
  logic s_vs_first = 1'b0;
  logic s_vs_last = 1'b0;
  logic [31:0] s_vs_data0 = '0;
  logic [31:0] s_vs_data1 = '0;
  logic [15:0] s_vs_index = '0;
  wire m_jreq_valid;
  logic m_jreq_ready = 1'b0;
  wire [79:0] m_jreq_cfg;
  wire [24:0] m_jreq_phase;
  logic s_jresp_valid = 1'b0;
  logic [24:0] s_jresp_state = '0;
  logic [24:0] s_jresp_phase = '0;
  wire m_vdone_valid;
  wire m_vdone_confirmed;
  wire [24:0] m_vdone_chips;
  wire [7:0] m_vdone_frac;
  wire [7:0] m_vdone_segment;
  wire [2:0] m_vdone_ns;
  wire [7:0] m_vdone_bin;
  wire [31:0] m_vdone_fcw;
  wire [31:0] m_vdone_metric;

  always #1 clk = ~clk;

  xt_verify dut (.*);

  // Default code: 1 + X^3 + X^17, all-ones start, full period
  initial code_cfg = {25'd131071, 25'h1FFFF, 5'd17, 25'h00010004};

  logic code_bits[0:CODE_L-1];
  logic [31:0] stream_words[3][$];
  logic [31:0] stream_fcw[3];
  int stream_count = 0;
  longint cycle = 0;
  int errors = 0;
  int checks = 0;
  int jump_latency = 40;
  int log2n_now = 10;
  int log2k_now = 0;
  int log2p_now = 0;
  bit verifying = 1'b0;
  string cases;

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  initial begin
    #40000000;
    $display("TEST FAILED: watchdog expired");
    $finish;
  end

  // No cell result while a verification runs
  always @(posedge clk) begin
    if (rst_n && verifying && m_cell_valid) begin
      errors++;
      $display("cell result during verification at cycle %0d", cycle);
    end
  end

  // Jump engine: grant after a short wait, answer after the latency
  initial begin
    int wait_cycles;
    int m;
    logic [24:0] state;
    forever begin
      @(negedge clk);
      if (rst_n && m_jreq_valid) begin
        wait_cycles = $urandom_range(0, 2);
        repeat (wait_cycles) @(negedge clk);
        m_jreq_ready = 1'b1;
        m = int'(m_jreq_phase) % CODE_L;
        if (m_jreq_cfg !== code_cfg) begin
          errors++;
          $display("jump request with a wrong code configuration");
        end
        @(negedge clk);
        m_jreq_ready = 1'b0;
        repeat (jump_latency - 1) @(negedge clk);
        state = '0;
        for (int i = 0; i < CODE_D; i++) state[i] = code_bits[(m+i)%CODE_L];
        s_jresp_valid = 1'b1;
        s_jresp_state = state;
        s_jresp_phase = m[24:0];
        @(negedge clk);
        s_jresp_valid = 1'b0;
      end
    end
  end

  // Wipe verify port: one capture stream per command
  initial begin
    int which;
    int beats;
    forever begin
      @(negedge clk);
      m_vcmd_ready = rst_n;
      if (rst_n && m_vcmd_valid) begin
        @(negedge clk);
        m_vcmd_ready = 1'b0;
        which = -1;
        for (int s = 0; s < stream_count; s++) if (stream_fcw[s] == m_vcmd_fcw) which = s;
        if (which < 0) begin
          errors++;
          $display("verify command with unknown carrier word %h", m_vcmd_fcw);
          which = 0;
        end
        if (int'(m_vcmd_log2n) != log2n_now || int'(m_vcmd_log2k) != log2k_now ||
            int'(m_vcmd_log2p) != log2p_now) begin
          errors++;
          $display("verify command with a wrong capture size");
        end
        repeat ((1 << log2k_now) + 8) @(negedge clk);
        beats = ((1 << log2p_now) + 1) << (log2n_now + log2k_now);
        for (int u = 0; u < beats; u++) begin
          s_vs_valid = 1'b1;
          s_vs_first = (u == 0);
          s_vs_last  = (u == beats - 1);
          s_vs_data0 = stream_words[which][2*u];
          s_vs_data1 = stream_words[which][2*u+1];
          s_vs_index = 16'(2 * u);
          @(negedge clk);
        end
        s_vs_valid = 1'b0;
        s_vs_first = 1'b0;
        s_vs_last  = 1'b0;
        s_vs_data0 = '0;
        s_vs_data1 = '0;
        s_vs_index = '0;
      end
    end
  end

  task automatic send_peak(input logic [127:0] desc, input int p0, input longint v0, input int s0,
                           input int p1, input longint v1, input int s1, input int e);
    @(negedge clk);
    s_pk_valid = 1'b1;
    s_pk_desc  = desc;
    s_pk_pos0  = p0[13:0];
    s_pk_val0  = v0[32:0];
    s_pk_pass0 = s0[0];
    s_pk_pos1  = p1[13:0];
    s_pk_val1  = v1[32:0];
    s_pk_pass1 = s1[0];
    s_pk_exp   = e[7:0];
    s_pk_sum   = 48'h123456;
    @(negedge clk);
    s_pk_valid = 1'b0;
  endtask

  // Ordered groups of the cell against the model
  task automatic check_groups(input int c, input int valid[4], input int ns[4], input int d[4],
                              input int lo[4], input int hi[4]);
    for (int g = 0; g < 4; g++) begin
      checks++;
      if (dut.group_valid[g] !== valid[g][0] ||
          (valid[g] != 0 && (dut.group_ns[3*g+:3] !== 3'(ns[g]) || dut.group_d[13*g+:13] !== 13'(d[g]) ||
                             dut.group_jlo[8*g+:8] !== 8'(lo[g]) || dut.group_jhi[8*g+:8] !== 8'(hi[g])))) begin
        errors++;
        $display(
            "cell %0d group %0d: got valid %0d ns %0d d %0d j %0d..%0d, want %0d %0d %0d %0d..%0d",
            c, g, dut.group_valid[g], dut.group_ns[3*g+:3], dut.group_d[13*g+:13],
            $signed(dut.group_jlo[8*g+:8]), $signed(dut.group_jhi[8*g+:8]), valid[g], ns[g], d[g],
            $signed(8'(lo[g])), $signed(8'(hi[g])));
      end
    end
  endtask

  initial begin
    int fd;
    int code;
    int cells;
    int log2n, log2k, log2p, f, nth, has;
    longint conf;
    int step_fcw, step, bin;
    string tag;
    string name;
    logic [127:0] desc[2];
    int p0[2], s0[2], p1[2], s1[2], e[2];
    longint v0[2], v1[2];
    int r_conf, r_chips, r_frac, r_seg, r_ns, r_bin;
    longint r_fcw, r_metric;
    int nstreams;
    int g_cell_ns;
    int g_valid[4], g_ns[4], g_d[4], g_lo[4], g_hi[4];
    longint start;
    int got_cell;
    int max_cycles;
    int limit;

    max_cycles = 0;
    if (!$value$plusargs("cases=%s", cases)) begin
      $display("TEST FAILED: no +cases directory");
      $finish;
    end
    if (!$value$plusargs("JUMP=%d", jump_latency)) jump_latency = 40;
    $readmemb({cases, "/code.txt"}, code_bits);
    fd = $fopen({cases, "/cells.txt"}, "r");
    if (fd == 0) begin
      $display("TEST FAILED: cannot open %s/cells.txt", cases);
      $finish;
    end
    code = $fscanf(fd, "%h", cells);
    $display("verify test: %0d cells, jump latency %0d", cells, jump_latency);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    for (int c = 0; c < cells; c++) begin
      code = $fscanf(
          fd,
          "%s %h %h %h %h %h %h %h %h %h %h",
          tag,
          log2n,
          log2k,
          f,
          nth,
          conf,
          step_fcw,
          step,
          bin,
          has,
          log2p
      );
      for (int ch = 0; ch < 2; ch++) begin
        code = $fscanf(
            fd,
            "%s %h %h %h %h %h %h %h %h",
            tag,
            desc[ch],
            p0[ch],
            v0[ch],
            s0[ch],
            p1[ch],
            v1[ch],
            s1[ch],
            e[ch]
        );
      end
      code = $fscanf(fd, "%s %h", tag, g_cell_ns);
      for (int g = 0; g < 4; g++) begin
        code = $fscanf(fd, "%h %h %h %h %h", g_valid[g], g_ns[g], g_d[g], g_lo[g], g_hi[g]);
      end
      if (tag != "G") begin
        $display("TEST FAILED: cell %0d has no group line", c);
        $finish;
      end
      log2n_now = log2n;
      log2k_now = log2k;
      log2p_now = log2p;
      job = '0;
      job[`XT_JOB_LOG2N] = log2n[3:0];
      job[`XT_JOB_LOG2K] = log2k[1:0];
      job[`XT_JOB_LOG2P] = log2p[1:0];
      job[`XT_JOB_F] = f[5:0];
      job[`XT_JOB_NTH] = nth[2:0];
      job[`XT_JOB_CONF_THR] = conf[31:0];
      job[`XT_JOB_STEP_FCW] = step_fcw;
      if (has != 0) begin
        code = $fscanf(
            fd,
            "%s %h %h %h %h %h %h %h %h",
            tag,
            r_conf,
            r_chips,
            r_frac,
            r_seg,
            r_ns,
            r_bin,
            r_fcw,
            r_metric
        );
        code = $fscanf(fd, "%h", nstreams);
        stream_count = nstreams;
        for (int s = 0; s < nstreams; s++) begin
          int sd;
          logic [31:0] word;
          code = $fscanf(fd, "%s %h %s", tag, stream_fcw[s], name);
          stream_words[s].delete();
          sd = $fopen({cases, "/", name}, "r");
          while ($fscanf(sd, "%h", word) == 1) stream_words[s].push_back(word);
          $fclose(sd);
        end
      end

      // A lone channel 1 result is never paired
      if (c == 0) send_peak(desc[1], p0[1], v0[1], s0[1], p1[1], v1[1], s1[1], e[1]);
      send_peak(desc[0], p0[0], v0[0], s0[0], p1[0], v1[0], s1[0], e[0]);
      repeat (30) @(negedge clk);
      send_peak(desc[1], p0[1], v0[1], s0[1], p1[1], v1[1], s1[1], e[1]);

      // Cell result
      got_cell = 0;
      for (int t = 0; t < 60; t++) begin
        @(posedge clk);
        if (m_cell_valid) begin
          got_cell++;
          checks++;
          check_groups(c, g_valid, g_ns, g_d, g_lo, g_hi);
          if (m_cell_step !== 16'(step) || m_cell_bin !== 8'(bin) || m_cell_candidate !== has[0]) begin
            errors++;
            $display("cell %0d: got step %0d bin %0d candidate %0d, want %0d %0d %0d", c,
                     m_cell_step, m_cell_bin, m_cell_candidate, step, bin, has);
          end
        end
      end
      if (got_cell != 1) begin
        errors++;
        $display("cell %0d: %0d cell results instead of one", c, got_cell);
      end

      // Verification
      if (has != 0) begin
        @(negedge clk);
        verifying = 1'b1;
        verify_grant = 1'b1;
        start = cycle;
        @(negedge clk);
        verify_grant = 1'b0;
        repeat (100) @(negedge clk);
        // A frame result in flight is ignored
        send_peak(desc[1], p0[1], v0[1], s0[1], p1[1], v1[1], s1[1], e[1]);
        while (!m_vdone_valid) @(posedge clk);
        checks++;
        if (int'(cycle - start) > max_cycles) max_cycles = int'(cycle - start);
        $display(
            "cell %0d: verification took %0d cycles, confirmed %0d chips %0d frac %0d segment %0d bin %0d",
            c, cycle - start, m_vdone_confirmed, m_vdone_chips, m_vdone_frac,
            $signed(m_vdone_segment), $signed(m_vdone_bin));
        if (m_vdone_confirmed !== r_conf[0] || m_vdone_chips !== 25'(r_chips) || m_vdone_frac !== 8'(r_frac) ||
            m_vdone_segment !== 8'(r_seg) || m_vdone_ns !== 3'(r_ns) || m_vdone_bin !== 8'(r_bin) ||
            m_vdone_fcw !== 32'(r_fcw) || m_vdone_metric !== 32'(r_metric)) begin
          errors++;
          $display(
              "cell %0d: got confirmed %0d chips %0d frac %0d seg %0d ns %0d bin %0d fcw %h metric %0d",
              c, m_vdone_confirmed, m_vdone_chips, m_vdone_frac, m_vdone_segment, m_vdone_ns,
              m_vdone_bin, m_vdone_fcw, m_vdone_metric);
          $display(
              "        want confirmed %0d chips %0d frac %0d seg %0d ns %0d bin %0d fcw %h metric %0d",
              r_conf, r_chips, r_frac, r_seg, r_ns, r_bin, r_fcw, r_metric);
        end
        @(negedge clk);
        verifying = 1'b0;
        repeat (20) @(negedge clk);
      end
    end
    $fclose(fd);
    $display("longest verification %0d cycles", max_cycles);
    if ($value$plusargs("MAXCYCLES=%d", limit)) begin
      checks++;
      if (max_cycles > limit) begin
        errors++;
        $display("verification above %0d cycles", limit);
      end
    end
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else if (checks == 0) $display("TEST FAILED: nothing checked");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
