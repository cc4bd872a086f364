// Transform engine stage entry
module xt_fft_entry #(
    parameter DATA_W = 17
) (
    input  wire                s_inj_valid,
    input  wire                s_inj_first,
    input  wire                s_inj_last,
    input  wire [        31:0] s_inj_data0,
    input  wire [        31:0] s_inj_data1,
    input  wire                s_com_valid,
    input  wire                s_com_first,
    input  wire                s_com_last,
    input  wire [2*DATA_W-1:0] s_com_upper,
    input  wire [2*DATA_W-1:0] s_com_lower,
    output wire                m_valid,
    output wire                m_first,
    output wire                m_last,
    output wire [2*DATA_W-1:0] m_upper,
    output wire [2*DATA_W-1:0] m_lower
);

  localparam EXTEND = DATA_W - 16;

  // Sign-extend a new frame to the stage width
  wire [2*DATA_W-1:0] inj_upper = {
    {EXTEND{s_inj_data0[31]}}, s_inj_data0[31:16], {EXTEND{s_inj_data0[15]}}, s_inj_data0[15:0]
  };
  wire [2*DATA_W-1:0] inj_lower = {
    {EXTEND{s_inj_data1[31]}}, s_inj_data1[31:16], {EXTEND{s_inj_data1[15]}}, s_inj_data1[15:0]
  };

  // A new frame takes the stage over the commutator output
  assign m_valid = s_inj_valid || s_com_valid;
  assign m_first = s_inj_valid ? s_inj_first : s_com_first;
  assign m_last  = s_inj_valid ? s_inj_last : s_com_last;
  assign m_upper = s_inj_valid ? inj_upper : s_com_upper;
  assign m_lower = s_inj_valid ? inj_lower : s_com_lower;

endmodule
