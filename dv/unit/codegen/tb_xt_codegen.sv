// Code generator and jump engine testbench
`include "xt_defs.vh"

module tb_xt_codegen;
  localparam int W = `XT_CODE_W;
  localparam int C = `XT_JUMP_CLIENTS;
  localparam int CHIPS = 512;
  localparam int MAX_CASES = 256;
  localparam int WATCHDOG = 2000000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Jump engine
  logic [C-1:0] jreq_valid;
  logic [C-1:0] jreq_ready;
  logic [C*`XT_CODE_CFG_W-1:0] jreq_cfg;
  logic [C*W-1:0] jreq_phase;
  logic [C-1:0] jresp_valid;
  logic [W-1:0] jresp_state;
  logic [W-1:0] jresp_phase;

  logic client_valid[C];
  logic [`XT_CODE_CFG_W-1:0] client_cfg[C];
  logic [W-1:0] client_phase[C];

  always_comb begin
    for (int c = 0; c < C; c++) begin
      jreq_valid[c] = client_valid[c];
      jreq_cfg[c*`XT_CODE_CFG_W+:`XT_CODE_CFG_W] = client_cfg[c];
      jreq_phase[c*W+:W] = client_phase[c];
    end
  end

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

  // Generators, one per client
  logic [`XT_CODE_CFG_W-1:0] gen_cfg[C];
  logic gen_load[C];
  logic [W-1:0] gen_load_state[C];
  logic [W-1:0] gen_load_phase[C];
  logic [1:0] gen_adv[C];
  logic [1:0] gen_chip[C];
  logic [W-1:0] gen_phase[C];

  for (genvar g = 0; g < C; g++) begin : g_gen
    xt_codegen_gen u_gen (
        .clk       (clk),
        .rst_n     (rst_n),
        .cfg       (gen_cfg[g]),
        .load      (gen_load[g]),
        .load_state(gen_load_state[g]),
        .load_phase(gen_load_phase[g]),
        .adv       (gen_adv[g]),
        .chip      (gen_chip[g]),
        .phase     (gen_phase[g])
    );
  end

  // Cases from the model
  logic [159:0] cases[MAX_CASES];
  logic [0:0] chips[MAX_CASES*CHIPS];
  logic [31:0] count_word[1];
  int case_count;

  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  int worst_latency = 0;
  int contended = 0;
  int split_wraps = 0;
  int grants = 0;
  longint first_grant = -1;
  longint last_grant = 0;
  int min_gap = 1000000;
  longint previous_grant = -1;
  longint grant_cycle[C];
  bit outstanding[C];
  bit resp_seen[C];
  logic [W-1:0] resp_state[C];
  logic [W-1:0] resp_phase[C];

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Monitor the handshake, the priority and the latency in the low clock phase
  always @(negedge clk) begin
    #1;
    if (rst_n) begin
      if ((jreq_ready & ~jreq_valid) != 0) fail("ready without valid");
      if (!$onehot0(jreq_ready)) fail("more than one grant");
      if (!$onehot0(jresp_valid)) fail("more than one response");
      for (int c = 0; c < C; c++) begin
        if (jreq_ready[c]) begin
          for (int h = 0; h < c; h++) begin
            if (jreq_valid[h]) fail($sformatf("client %0d granted over client %0d", c, h));
          end
          if ($countones(jreq_valid) > 1) contended++;
          if (outstanding[c]) fail($sformatf("client %0d granted twice", c));
          outstanding[c] = 1'b1;
          grant_cycle[c] = cycle;
          grants++;
          if (previous_grant >= 0 && cycle - previous_grant < min_gap)
            min_gap = cycle - previous_grant;
          previous_grant = cycle;
          if (first_grant < 0) first_grant = cycle;
          last_grant = cycle;
        end
        if (jresp_valid[c]) begin
          if (!outstanding[c]) fail($sformatf("response to client %0d without a request", c));
          else begin
            if (cycle - grant_cycle[c] > worst_latency) worst_latency = cycle - grant_cycle[c];
            if (cycle - grant_cycle[c] > `XT_JUMP_LATENCY)
              fail($sformatf("client %0d answered after %0d cycles", c, cycle - grant_cycle[c]));
          end
          outstanding[c] = 1'b0;
          resp_seen[c]   = 1'b1;
          resp_state[c]  = jresp_state;
          resp_phase[c]  = jresp_phase;
        end
      end
    end
  end

  // Issue one jump and check the answer
  task automatic jump(int c, int index);
    logic [79:0] cfg;
    logic [W-1:0] phase, m, state;
    int waited;
    {cfg, phase, m, state} = cases[index][154:0];
    @(negedge clk);
    client_valid[c] = 1'b1;
    client_cfg[c]   = cfg;
    client_phase[c] = phase;
    resp_seen[c]    = 1'b0;
    #2;
    while (!jreq_ready[c]) begin
      @(negedge clk);
      #2;
    end
    @(negedge clk);
    client_valid[c] = 1'b0;
    client_cfg[c] = 'x;
    client_phase[c] = 'x;
    waited = 0;
    while (!resp_seen[c] && waited < 200) begin
      @(negedge clk);
      waited++;
    end
    checks++;
    if (!resp_seen[c]) fail($sformatf("case %0d: no response to client %0d", index, c));
    else if (resp_state[c] !== state || resp_phase[c] !== m)
      fail($sformatf(
           "case %0d client %0d phase %0d: expected m %0d state %h, got m %0d state %h",
           index,
           c,
           phase,
           m,
           state,
           resp_phase[c],
           resp_state[c]
           ));
  endtask

  // Load a generator and follow the chips
  task automatic generate_case(int g, int index);
    logic [79:0] cfg;
    logic [W-1:0] phase, m, state;
    logic [W-1:0] length;
    int position;
    {cfg, phase, m, state} = cases[index][154:0];
    length = cfg[`XT_CODE_LENGTH];
    @(negedge clk);
    gen_cfg[g] = cfg;
    gen_load[g] = 1'b1;
    gen_load_state[g] = state | (~25'd0 << cfg[`XT_CODE_DEGREE]);
    gen_load_phase[g] = m;
    gen_adv[g] = 2'($urandom_range(0, 2));
    @(negedge clk);
    gen_load[g] = 1'b0;
    gen_cfg[g] = {$urandom(), $urandom(), $urandom()};
    position = 0;
    while (position < CHIPS - 2) begin
      checks++;
      if (gen_phase[g] !== W'((longint'(m) + position) % length) ||
          gen_chip[g] !== {chips[index*CHIPS+position+1], chips[index*CHIPS+position]})
        fail($sformatf(
             "case %0d generator %0d chip %0d: expected phase %0d chips %b%b, got %0d %b",
             index,
             g,
             position,
             (longint'(m) + position) % length,
             chips[index*CHIPS+position+1],
             chips[index*CHIPS+position],
             gen_phase[g],
             gen_chip[g]
             ));
      gen_adv[g] = 2'($urandom_range(0, 5) == 0 ? 0 : $urandom_range(1, 2));
      if (gen_adv[g] == 2'd2 && gen_phase[g] == length - 1) split_wraps++;
      position += gen_adv[g];
      @(negedge clk);
    end
    gen_adv[g] = 2'd0;
  endtask

  string cases_dir;
  int seed;
  initial begin
    for (int c = 0; c < C; c++) begin
      client_valid[c] = 1'b0;
      client_cfg[c] = '0;
      client_phase[c] = '0;
      gen_cfg[c] = '0;
      gen_load[c] = 1'b0;
      gen_load_state[c] = '0;
      gen_load_phase[c] = '0;
      gen_adv[c] = 2'd0;
      outstanding[c] = 1'b0;
      resp_seen[c] = 1'b0;
    end
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      $display("TEST FAILED: no +cases directory");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({cases_dir, "/count.hex"}, count_word);
    case_count = count_word[0];
    $readmemh({cases_dir, "/cases.hex"}, cases, 0, case_count - 1);
    $readmemh({cases_dir, "/chips.hex"}, chips, 0, case_count * CHIPS - 1);
    $display("codegen test, seed %0d, %0d cases", seed, case_count);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Jumps from three clients at once, twice over every case
    for (int round = 0; round < 2; round++) begin
      $display("jump round %0d", round);
      for (int c = 0; c < C; c++) begin
        automatic int client = c;
        automatic int spread = round == 0 ? 3 : 12;
        fork
          for (int index = client; index < case_count; index += C) begin
            repeat ($urandom_range(0, spread)) @(negedge clk);
            jump(client, index);
          end
        join_none
      end
      wait fork;
    end
    $display("jumps done, %0d grants, %0d contended, worst latency %0d cycles", grants, contended,
             worst_latency);
    $display("jump throughput: %0d grants in %0d cycles, shortest gap between grants %0d cycles",
             grants, last_grant - first_grant, min_gap);

    // Chip generation from every case
    $display("generator checks");
    for (int c = 0; c < C; c++) begin
      automatic int g = c;
      fork
        for (int index = g; index < case_count; index += C) generate_case(g, index);
      join_none
    end
    wait fork;

    $display("%0d double steps split by the wrap", split_wraps);
    if (contended == 0) fail("no contention between clients");
    if (split_wraps == 0) fail("no double step across the wrap");
    if (errors == 0 && checks > 0) $display("TEST PASSED (%0d checks)", checks);
    else $display("TEST FAILED: %0d errors in %0d checks", errors, checks);
    $finish;
  end

  initial begin
    #(10 * WATCHDOG);
    $display("TEST FAILED: watchdog");
    $finish;
  end
endmodule
