// Clean-signal peak invariant
module xt_clean_peaks_check (
    input wire         clk,
    input wire         rst_n,
    input wire [ 12:0] s_eng_index,
    input wire         m_pk_valid,
    input wire [127:0] m_pk_desc,
    input wire [ 13:0] m_pk_pos0,
    input wire [ 32:0] m_pk_val0,
    input wire [ 13:0] m_pk_pos1,
    input wire [ 32:0] m_pk_val1
);
  bit enabled;
  int frames;
  int errors;
  int n;
  int distance;

  initial begin
    enabled = $test$plusargs("check_clean_peaks");
    frames  = 0;
    errors  = 0;
  end

  // Check both peaks of every product frame: N apart and equal within 5 %
  always @(posedge clk) begin
    if (enabled && rst_n && m_pk_valid) begin
      n = 1 << m_pk_desc[8:5];
      distance = (int'(m_pk_pos1) - int'(m_pk_pos0) + 2 * n) % (2 * n);
      frames++;
      if (distance != n || 20 * longint'(m_pk_val1) < 19 * longint'(m_pk_val0)) begin
        errors++;
        $display(
            "TEST FAILED: clean peaks at %0d (%0d) and %0d (%0d) are not two equal peaks N = %0d apart",
            m_pk_pos0, m_pk_val0, m_pk_pos1, m_pk_val1, n);
      end else begin
        $display("clean peaks at %0d and %0d, values %0d and %0d", m_pk_pos0, m_pk_pos1, m_pk_val0,
                 m_pk_val1);
      end
    end
  end

  final begin
    if (enabled && frames == 0)
      $display("TEST FAILED: no product frame reached the clean peak check");
    if (enabled) $display("clean peak check: %0d frames, %0d errors", frames, errors);
  end
endmodule

bind xt_peak xt_clean_peaks_check u_clean_peaks_check (
    .clk(clk),
    .rst_n(rst_n),
    .s_eng_index(s_eng_index),
    .m_pk_valid(m_pk_valid),
    .m_pk_desc(m_pk_desc),
    .m_pk_pos0(m_pk_pos0),
    .m_pk_val0(m_pk_val0),
    .m_pk_pos1(m_pk_pos1),
    .m_pk_val1(m_pk_val1)
);
