// Progress checker of the unit handshakes
`include "xt_defs.vh"

module xt_progress_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           2:0] prep_valid,
    input logic [           2:0] prep_ready,
    input logic [           2:0] prep_done,
    input logic [           2:0] go,
    input logic [           2:0] flush,
    input logic [           2:0] fr_valid,
    input logic [           2:0] fr_first,
    input logic [           2:0] fr_last,
    input logic                  eng_in_valid,
    input logic                  eng_in_first,
    input logic                  eng_valid,
    input logic                  eng_first,
    input logic                  eng_last,
    input logic [`XT_DESC_W-1:0] eng_desc,
    input logic                  wr_done_valid,
    input logic                  cell_valid,
    input logic                  cell_candidate,
    input logic                  verify_grant,
    input logic                  verify_abort,
    input logic                  vcmd_valid,
    input logic                  vcmd_ready,
    input logic [           1:0] vcmd_log2k,
    input logic                  vs_valid,
    input logic                  vs_first,
    input logic                  vs_last,
    input logic                  vdone_valid,
    input logic                  res_valid,
    input logic                  engine_busy,
    input logic                  cap_start
);

  // Sizes and fixed latencies of the specification
  localparam int N_MAX = 1 << `XT_LOG2N_MAX;
  localparam int NK_MAX = 1 << `XT_LOG2NK_MAX;
  localparam int GO_LATENCY = 16;
  localparam int WRITE_DELAY = 2;
  localparam int ENGINE_LATENCY_MAX = N_MAX + 6 * (`XT_LOG2N_MAX + 1) - 3;
  localparam int JUMP_BOUND = 64;

  // Preparation: the wipe in its fifth cycle, the product in its third, the
  // fold after one jump round trip (the 64-cycle bound and two cycles of
  // turnaround) per segment, up to 32, behind the 12-cycle copy of the
  // previous frame
  localparam int PREP_WIPE = 5;
  localparam int PREP_FOLD = 12 + 32 * (JUMP_BOUND + 2);
  localparam int PREP_XMUL = 3;

  // A frame is written once it has entered the engine, passed it and left it
  localparam int FRAME_WRITTEN = GO_LATENCY + N_MAX + ENGINE_LATENCY_MAX + N_MAX + WRITE_DELAY;

  // A prepared frame starts once its inputs are written and up to three older
  // frames, N cycles apart, have started
  localparam int GO_BOUND = FRAME_WRITTEN + 3 * N_MAX;

  // A held frame leaves the holding register at its go
  localparam int ACCEPT_BOUND = PREP_FOLD + GO_BOUND;

  // The grant follows the drain of the frames already started, plus 16
  // cycles of sequencer steps
  localparam int GRANT_BOUND = FRAME_WRITTEN + 16;

  // Between two passes the verifier drains 12 cycles, collects eight
  // metrics, reduces up to six phases in 28 steps and four of hand-over each,
  // and sends up to eight jump requests of 70 cycles (the 64-cycle bound and
  // its own steps), plus 64 cycles for the decision and the fraction
  localparam int PASS_GAP = 12 + 8 + 6 * (28 + 4) + 8 * (JUMP_BOUND + 6) + 64;

  // A verify stream holds 4NK samples, two a beat
  localparam int STREAM_BOUND = 2 * NK_MAX;

  // ---------------------------------------------------------------------------
  // Wait counters, cleared by the answer
  int prep_wait[3];
  int accept_wait[3];
  int go_wait[3];
  int frame_wait[3];
  int engine_idle;
  int engine_frames;
  int grant_wait;
  int pass_wait;
  int first_wait;
  int stream_wait;
  logic [2:0] preparing;
  logic [2:0] frame_open;
  logic candidate_open;
  logic verifying;
  logic first_open;
  logic stream_open;
  logic [1:0] first_log2k;
  logic [1:0] write_kind;
  int prep_max[3];
  int go_max;
  int grant_max;
  int pass_max;
  int engine_max;
  longint cycles = 0;

  wire [2:0] handover = prep_valid & prep_ready;
  wire vcmd_accept = vcmd_valid && vcmd_ready;
  wire job_end = res_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < 3; s++) begin
        prep_wait[s] <= 0;
        accept_wait[s] <= 0;
        go_wait[s] <= 0;
        frame_wait[s] <= 0;
        prep_max[s] <= 0;
      end
      preparing <= 3'b000;
      frame_open <= 3'b000;
      engine_idle <= 0;
      engine_frames <= 0;
      candidate_open <= 1'b0;
      grant_wait <= 0;
      verifying <= 1'b0;
      pass_wait <= 0;
      first_open <= 1'b0;
      first_wait <= 0;
      stream_open <= 1'b0;
      stream_wait <= 0;
      go_max <= 0;
      grant_max <= 0;
      pass_max <= 0;
      engine_max <= 0;
    end else begin
      // Count each source's waits
      for (int s = 0; s < 3; s++) begin
        if (handover[s]) preparing[s] <= 1'b1;
        else if (prep_done[s] || flush[s]) preparing[s] <= 1'b0;
        prep_wait[s] <= (preparing[s] && !prep_done[s] && !flush[s]) ? prep_wait[s] + 1 : 0;
        if (preparing[s] && prep_done[s] && prep_wait[s] > prep_max[s]) prep_max[s] <= prep_wait[s];
        accept_wait[s] <= (prep_valid[s] && !prep_ready[s]) ? accept_wait[s] + 1 : 0;
        go_wait[s] <= (prep_done[s] && !go[s] && !flush[s]) ? go_wait[s] + 1 : 0;
        if (go[s] && go_wait[s] > go_max) go_max <= go_wait[s];
        if (fr_valid[s] && fr_first[s] && !fr_last[s]) frame_open[s] <= 1'b1;
        else if (fr_valid[s] && fr_last[s] || flush[s]) frame_open[s] <= 1'b0;
        frame_wait[s] <= (fr_valid[s] && fr_first[s] || frame_open[s] && !flush[s]) &&
            !(fr_valid[s] && fr_last[s]) ? frame_wait[s] + 1 : 0;
      end

      // Count frames inside the engine and its idle output
      engine_frames <= engine_frames + ((eng_in_valid && eng_in_first) ? 1 : 0) -
          ((eng_valid && eng_last) ? 1 : 0);
      engine_idle <= (engine_frames > 0 && !eng_valid) ? engine_idle + 1 : 0;
      if (engine_idle > engine_max) engine_max <= engine_idle;

      // Count from a candidate to its grant. A candidate from frames in flight after the job
      // stopped waits for no grant: it is not counted once the engine is idle, and the
      // verifier drops it at the end of the next capture.
      if (cell_valid && cell_candidate) candidate_open <= 1'b1;
      else if (verify_grant || job_end || cap_start) candidate_open <= 1'b0;
      grant_wait <= (candidate_open && engine_busy && !verify_grant && !job_end && !cap_start) ?
          grant_wait + 1 : 0;
      if (candidate_open && verify_grant && grant_wait > grant_max) grant_max <= grant_wait;

      // Count the verifier's gaps between passes
      if (verify_grant) verifying <= 1'b1;
      else if (vdone_valid || verify_abort || job_end) verifying <= 1'b0;
      if (verify_grant || (vs_valid && vs_last)) pass_wait <= 0;
      else if (verifying && !vcmd_valid && !first_open && !stream_open) pass_wait <= pass_wait + 1;
      if (vcmd_valid && pass_wait > pass_max) pass_max <= pass_wait;

      // Count the wipe's answer to a verify command and its stream
      if (vcmd_accept) begin
        first_open  <= 1'b1;
        first_log2k <= vcmd_log2k;
      end else if (vs_valid || flush[0]) begin
        first_open <= 1'b0;
      end
      first_wait <= vcmd_accept ? 1 : (first_open ? first_wait + 1 : 0);
      if (vs_valid && vs_first && !vs_last) stream_open <= 1'b1;
      else if (vs_last || flush[0]) stream_open <= 1'b0;
      stream_wait <= (vs_valid && vs_first || stream_open && !flush[0]) && !(vs_valid && vs_last) ?
          stream_wait + 1 : 0;
    end
  end

  // Count clock cycles for the summary
  always_ff @(posedge clk) cycles <= cycles + 1;

  // Kind of the frame on the engine output
  always_ff @(posedge clk) begin
    if (eng_valid && eng_first) write_kind <= eng_desc[`XT_DESC_KIND];
  end

  final
    $display(
        "progress: %0d cycles, longest waits: preparation %0d %0d %0d, go %0d, grant %0d, verify pass gap %0d, engine output gap %0d",
        cycles,
        prep_max[0],
        prep_max[1],
        prep_max[2],
        go_max,
        grant_max,
        pass_max,
        engine_max
    );

  // ---------------------------------------------------------------------------
  // Preparation is answered by prep_done
  a_prep_wipe :
  assert property (@(posedge clk) disable iff (!rst_n) prep_wait[0] < PREP_WIPE);
  a_prep_fold :
  assert property (@(posedge clk) disable iff (!rst_n) prep_wait[1] < PREP_FOLD);
  a_prep_xmul :
  assert property (@(posedge clk) disable iff (!rst_n) prep_wait[2] < PREP_XMUL);

  // A waiting descriptor is taken once the held frame has started
  genvar s;
  generate
    for (s = 0; s < 3; s = s + 1) begin : g_source
      a_prep_taken :
      assert property (@(posedge clk) disable iff (!rst_n) accept_wait[s] < ACCEPT_BOUND);

      // A prepared frame is started or flushed
      a_go_answered :
      assert property (@(posedge clk) disable iff (!rst_n) go_wait[s] < GO_BOUND);

      // The first beat leaves 16 cycles after go and the frame ends N beats on
      a_go_first :
      assert property (@(posedge clk) disable iff (!rst_n)
                       go[s] && !flush[s] ##1 !flush[s] [* GO_LATENCY - 1] |=>
                       fr_valid[s] && fr_first[s]);
      a_frame_ends :
      assert property (@(posedge clk) disable iff (!rst_n) frame_wait[s] < N_MAX);
    end
  endgenerate

  // The engine output never rests longer than its latency while frames are
  // inside
  a_engine_output :
  assert property (@(posedge clk) disable iff (!rst_n) engine_idle < ENGINE_LATENCY_MAX);
  a_engine_count :
  assert property (@(posedge clk) disable iff (!rst_n) engine_frames >= 0);

  // Every X and H frame is written two cycles after its last beat
  a_frame_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eng_valid && eng_last && write_kind != `XT_KIND_Y |-> ##WRITE_DELAY wr_done_valid);

  // A candidate is granted once the engine has drained, unless the job ends
  a_candidate_granted :
  assert property (@(posedge clk) disable iff (!rst_n) grant_wait < GRANT_BOUND);

  // After the grant and after each stream the verifier sends its next
  // command or its result
  a_verify_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass_wait < PASS_GAP);

  // The wipe is idle when a command comes, so it takes it at once
  a_vcmd_taken :
  assert property (@(posedge clk) disable iff (!rst_n) vcmd_valid |-> vcmd_ready);

  // The stream starts K + 10 cycles after the command and holds 4NK samples
  a_stream_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   first_open && vs_valid |-> vs_first && first_wait == (1 << first_log2k) + 10);
  a_stream_late :
  assert property (@(posedge clk) disable iff (!rst_n) first_open |-> first_wait <= 14);
  a_stream_ends :
  assert property (@(posedge clk) disable iff (!rst_n) stream_wait < STREAM_BOUND);

endmodule
