// Transform engine testbench at 1,024 points
`timescale 1ns / 1ps

module tb_xt_fft_medium;

  // Run up to 1,024 points with the full-size delay lines
  tb_xt_fft #(.LOG2_MAX(10)) tb ();

endmodule
