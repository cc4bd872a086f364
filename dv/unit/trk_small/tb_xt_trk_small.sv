// Tracker unit testbench at one link
module tb_xt_trk_small;
  tb_xt_trk #(.LINKS(1)) u_tb ();
endmodule
