// Transform engine testbench at the layout size
`timescale 1ns / 1ps

module tb_xt_fft_small;

  // Run 256 points with every delay line over 512 bits in RAM
  tb_xt_fft #(
      .LOG2_MAX(8),
      .FLOP_LINE_BITS(512)
  ) tb ();

endmodule
