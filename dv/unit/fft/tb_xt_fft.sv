// Transform engine testbench
`timescale 1ns / 1ps
`include "xt_defs.vh"

module tb_xt_fft #(
    parameter LOG2_MAX       = `XT_FFT_LOG2_MAX,
    parameter FLOP_LINE_BITS = 4096
);
  localparam MAX_FRAMES = 64;
  localparam MAX_BEATS = 1 << 17;
  localparam MAX_POINTS = 2 * MAX_BEATS;

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         s_fr_valid = 1'b0;
  logic         s_fr_first = 1'b0;
  logic         s_fr_last = 1'b0;
  logic [ 31:0] s_fr_data0 = '0;
  logic [ 31:0] s_fr_data1 = '0;
  logic [127:0] s_fr_desc = '0;
  logic [  7:0] s_fr_exp = '0;
  wire          m_eng_valid;
  wire          m_eng_first;
  wire          m_eng_last;
  wire  [ 31:0] m_eng_data0;
  wire  [ 31:0] m_eng_data1;
  wire  [ 12:0] m_eng_index;
  wire  [127:0] m_eng_desc;
  wire  [  7:0] m_eng_exp;
  wire  [ 15:0] m_eng_max;

  always #1 clk = ~clk;

  xt_fft #(
      .LOG2_MAX(LOG2_MAX),
      .FLOP_LINE_BITS(FLOP_LINE_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_fr_valid(s_fr_valid),
      .s_fr_first(s_fr_first),
      .s_fr_last(s_fr_last),
      .s_fr_data0(s_fr_data0),
      .s_fr_data1(s_fr_data1),
      .s_fr_desc(s_fr_desc),
      .s_fr_exp(s_fr_exp),
      .m_eng_valid(m_eng_valid),
      .m_eng_first(m_eng_first),
      .m_eng_last(m_eng_last),
      .m_eng_data0(m_eng_data0),
      .m_eng_data1(m_eng_data1),
      .m_eng_index(m_eng_index),
      .m_eng_desc(m_eng_desc),
      .m_eng_exp(m_eng_exp),
      .m_eng_max(m_eng_max)
  );

  // Case files
  logic   [ 31:0] counts        [           0:1];
  logic   [167:0] frames        [0:MAX_FRAMES-1];
  logic   [ 63:0] results       [0:MAX_FRAMES-1];
  logic   [ 63:0] beats         [ 0:MAX_BEATS-1];
  logic   [ 31:0] words         [0:MAX_POINTS-1];
  logic   [127:0] refs          [0:MAX_POINTS-1];
  int             frame_count;
  int             beat_count;
  int             frame_log2m   [0:MAX_FRAMES-1];
  int             frame_base    [0:MAX_FRAMES-1];
  int             frame_gap     [0:MAX_FRAMES-1];
  longint         frame_bound   [0:MAX_FRAMES-1];
  longint         in_cycle      [0:MAX_FRAMES-1];
  longint         out_cycle     [0:MAX_FRAMES-1];
  longint         end_cycle     [0:MAX_FRAMES-1];
  int             out_frame = 0;
  longint         cycle = 0;
  int             checks = 0;
  int             errors = 0;
  int             seed = 1;
  string          cases;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, text);
  endtask

  function automatic int reverse_bits(input int value, input int bits);
    int result = 0;
    for (int i = 0; i < bits; i++) result = (result << 1) | ((value >> i) & 1);
    return result;
  endfunction

  function automatic int magnitude(input logic [15:0] value);
    return value[15] ? -int'($signed(value)) : int'(value);
  endfunction

  function automatic real to_real(input logic [63:0] value);
    return real'($signed(value)) / 256.0;
  endfunction

  initial begin
    void'($value$plusargs("seed=%d", seed));
    if (!$value$plusargs("cases=%s", cases)) begin
      $display("TEST FAILED: no +cases directory");
      $finish;
    end
    $readmemh({cases, "/count.hex"}, counts);
    frame_count = counts[0];
    beat_count  = counts[1];
    if (frame_count < 1 || frame_count > MAX_FRAMES || beat_count > MAX_BEATS) begin
      $display("TEST FAILED: bad case counts %0d frames %0d beats", frame_count, beat_count);
      $finish;
    end
    $readmemh({cases, "/frames.hex"}, frames, 0, frame_count - 1);
    $readmemh({cases, "/results.hex"}, results, 0, frame_count - 1);
    $readmemh({cases, "/beats.hex"}, beats, 0, beat_count - 1);
    $readmemh({cases, "/words.hex"}, words, 0, 2 * beat_count - 1);
    $readmemh({cases, "/refs.hex"}, refs, 0, 2 * beat_count - 1);
    begin
      automatic int base = 0;
      for (int f = 0; f < frame_count; f++) begin
        frame_log2m[f] = int'(frames[f][8:5]) + 1;
        frame_gap[f]   = int'(frames[f][167:136]);
        frame_base[f]  = base;
        base += 1 << (frame_log2m[f] - 1);
        if (frame_log2m[f] < `XT_FFT_LOG2_MIN || frame_log2m[f] > LOG2_MAX) begin
          $display("TEST FAILED: frame %0d of %0d points is outside the engine's range", f,
                   1 << frame_log2m[f]);
          $finish;
        end
      end
      if (base != beat_count) begin
        $display("TEST FAILED: frame sizes do not add up to the beat count");
        $finish;
      end
    end
    $display("transform engine test, up to %0d points, seed %0d, %0d frames, %0d beats",
             1 << LOG2_MAX, seed, frame_count, beat_count);
  end

  // Cycle count and watchdog
  longint limit;
  initial begin
    limit = 0;
    #2;
    for (int f = 0; f < frame_count; f++) limit += frame_gap[f];
    limit += beat_count + 30000;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (limit > 0 && cycle > limit) begin
      $display("TEST FAILED: watchdog after %0d cycles, %0d frames received", cycle, out_frame);
      $finish;
    end
  end

  // Drive the frames
  int     drive_frame = 0;
  int     drive_beat = 0;
  int     drive_wait = 0;
  bit     driving = 1'b0;
  longint bound_sum;

  initial begin
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    s_fr_valid <= 1'b0;
    s_fr_first <= 1'b0;
    s_fr_last  <= 1'b0;
    s_fr_data0 <= '0;
    s_fr_data1 <= '0;
    s_fr_desc  <= '0;
    s_fr_exp   <= '0;
    if (rst_n && drive_frame < frame_count) begin
      if (!driving && drive_wait < frame_gap[drive_frame]) begin
        drive_wait <= drive_wait + 1;
      end else begin
        automatic int half = 1 << (frame_log2m[drive_frame] - 1);
        automatic logic [63:0] beat = beats[frame_base[drive_frame]+drive_beat];
        automatic longint sum = 0;
        for (int c = 0; c < 4; c++) sum += magnitude(beat[16*c+:16]);
        s_fr_valid <= 1'b1;
        s_fr_first <= drive_beat == 0;
        s_fr_last  <= drive_beat == half - 1;
        s_fr_data0 <= beat[63:32];
        s_fr_data1 <= beat[31:0];
        s_fr_exp   <= frames[drive_frame][135:128];
        if (drive_beat == 0) begin
          s_fr_desc <= frames[drive_frame][127:0];
          in_cycle[drive_frame] = cycle + 1;
          bound_sum = sum;
        end else begin
          bound_sum = bound_sum + sum;
        end
        driving <= 1'b1;
        if (drive_beat == half - 1) begin
          frame_bound[drive_frame] = bound_sum;
          drive_frame <= drive_frame + 1;
          drive_beat  <= 0;
          drive_wait  <= 0;
          driving     <= 1'b0;
        end else begin
          drive_beat <= drive_beat + 1;
        end
      end
    end
  end

  // Check the output

  int out_beat = 0;
  bit in_frame = 1'b0;
  bit seen[0:8191];
  string direction;
  real worst_ratio = 0.0;

  always @(posedge clk) begin
    if (rst_n && m_eng_valid) begin
      automatic int f = out_frame;
      automatic int log2m = frame_log2m[f];
      automatic int m = 1 << log2m;
      automatic int half = m / 2;
      automatic int k = int'(m_eng_index);
      automatic logic [63:0] result = results[f];
      automatic int shift;
      automatic logic [7:0] exp_step;
      automatic real scale;
      automatic real limit_error;
      if (f >= frame_count) begin
        fail("output beat after the last frame");
      end else begin
        if (m_eng_first) begin
          if (in_frame) fail("first beat inside a frame");
          in_frame = 1'b1;
          out_beat = 0;
          for (int i = 0; i < 8192; i++) seen[i] = 1'b0;
          out_cycle[f] = cycle;
          checks++;
          if (m_eng_desc !== frames[f][127:0]) fail($sformatf("frame %0d descriptor mismatch", f));
          checks++;
          if (m_eng_exp !== result[63:56])
            fail($sformatf(
                 "frame %0d exponent %0d, expected %0d",
                 f,
                 $signed(
                     m_eng_exp
                 ),
                 $signed(
                     result[63:56]
                 )
                 ));
          checks++;
          if (frame_bound[f] != longint'(result[31:0]))
            fail($sformatf(
                 "frame %0d bound %0d differs from the model's %0d", f, frame_bound[f], result[31:0]
                 ));
          if (f > 0 && frame_gap[f] == 0 && frame_log2m[f] == frame_log2m[f-1]) begin
            checks++;
            if (cycle != end_cycle[f-1] + 1)
              fail(
                  $sformatf(
                  "gap of %0d cycles between back-to-back output frames", cycle - end_cycle[f-1] - 1
                  ));
          end
        end else if (!in_frame) begin
          fail("beat outside a frame");
        end
        exp_step = m_eng_exp - frames[f][135:128];
        shift = int'(exp_step);

        // Order, uniqueness and bit-exact values
        checks++;
        if (k != reverse_bits(out_beat, log2m - 1))
          fail($sformatf(
               "frame %0d beat %0d index %0d, expected %0d",
               f,
               out_beat,
               k,
               reverse_bits(
                   out_beat, log2m - 1
               )
               ));
        if (k >= half) begin
          fail($sformatf("index %0d out of range", k));
        end else begin
          checks++;
          if (seen[k]) fail($sformatf("frame %0d index %0d repeated", f, k));
          seen[k] = 1'b1;
          checks += 2;
          if (m_eng_data0 !== words[2*frame_base[f]+k])
            fail($sformatf(
                 "frame %0d point %0d: %h, expected %h", f, k, m_eng_data0, words[2*frame_base[f]+k]
                 ));
          if (m_eng_data1 !== words[2*frame_base[f]+k+half])
            fail($sformatf(
                 "frame %0d point %0d: %h, expected %h",
                 f,
                 k + half,
                 m_eng_data1,
                 words[2*frame_base[f]+k+half]
                 ));

          // Floating-point reference within the error bound
          scale = 1.0;
          for (int i = 0; i < shift; i++) scale = scale * 2.0;
          limit_error = 0.75 * (scale + real'(m)) + real'(log2m) * real'(frame_bound[f]) / 16384.0;
          for (int lane = 0; lane < 2; lane++) begin
            automatic logic [31:0] word = lane ? m_eng_data1 : m_eng_data0;
            automatic logic [127:0] ref_point = refs[2*frame_base[f]+k+lane*half];
            automatic
            real
            error_re = real'($signed(
                word[31:16]
            )) * scale - to_real(
                ref_point[127:64]
            );
            automatic real error_im = real'($signed(word[15:0])) * scale - to_real(ref_point[63:0]);
            automatic real error = $sqrt(error_re * error_re + error_im * error_im);
            checks++;
            if (error > limit_error)
              fail($sformatf(
                   "frame %0d point %0d error %f over the bound %f",
                   f,
                   k + lane * half,
                   error,
                   limit_error
                   ));
            if (error / limit_error > worst_ratio) worst_ratio = error / limit_error;
          end
        end
        out_beat++;
        if (m_eng_last) begin
          checks += 2;
          if (out_beat != half) fail($sformatf("frame %0d has %0d beats", f, out_beat));
          if (m_eng_max !== result[55:40])
            fail($sformatf(
                 "frame %0d largest component %0d, expected %0d", f, m_eng_max, result[55:40]));
          end_cycle[f] = cycle;
          in_frame = 1'b0;
          if (frames[f][11]) direction = "inverse";
          else direction = "forward";
          $display("frame %0d: %0d points %s, shift %0d, max %0d, latency %0d cycles", f, m,
                   direction, shift, m_eng_max, out_cycle[f] - in_cycle[f]);
          checks++;
          if (out_cycle[f] - in_cycle[f] != half + 6 * log2m - 3)
            fail($sformatf(
                 "latency %0d, expected %0d", out_cycle[f] - in_cycle[f], half + 6 * log2m - 3));
          out_frame = out_frame + 1;
          if (out_frame == frame_count) finish_test();
        end
      end
    end else if (rst_n && in_frame) begin
      fail("gap inside an output frame");
    end
  end

  task automatic finish_test();
    longint first_out = out_cycle[0];
    longint last_out = end_cycle[frame_count-1];
    $display(
        "throughput: %0d beats in %0d cycles from the first output beat to the last (%.4f beats per cycle)",
        beat_count, last_out - first_out + 1, real'(beat_count) / real'(last_out - first_out + 1));
    $display("worst error %.3f of the bound, %0d checks", worst_ratio, checks);
    if (checks == 0) $display("TEST FAILED: nothing was checked");
    else if (errors != 0) $display("TEST FAILED: %0d errors", errors);
    else $display("TEST PASSED");
    $finish;
  endtask

endmodule
