// Spectrum exponent and maximum records
`include "xt_defs.vh"

module xt_xmul_records #(
    parameter READS = 5
) (
    input wire clk,
    input wire rst_n,

    input wire                    s_eng_valid,
    input wire                    s_eng_first,
    input wire                    s_eng_last,
    input wire [  `XT_DESC_W-1:0] s_eng_desc,
    input wire [`XT_FR_EXP_W-1:0] s_eng_exp,
    input wire [            15:0] s_eng_max,

    input  wire [           READS*4-1:0] rd_bank,
    output wire [READS*`XT_FR_EXP_W-1:0] rd_exp,
    output wire [          READS*16-1:0] rd_max
);

  localparam RECORDS = 16;
  localparam BANK_LOW = 12;

  reg frame_keep_reg;
  reg [3:0] frame_bank_reg;
  reg [`XT_FR_EXP_W-1:0] exp_reg[0:RECORDS-1];
  reg [15:0] max_reg[0:RECORDS-1];
  integer n;

  // Follow the engine frame
  wire [`XT_KIND_W-1:0] first_kind = s_eng_desc[`XT_DESC_KIND];
  wire first_keep = (first_kind == `XT_KIND_X) || (first_kind == `XT_KIND_H);
  wire beat_keep = s_eng_first ? first_keep : frame_keep_reg;
  wire [`XT_LANE_AW-1:0] first_wbase = s_eng_desc[`XT_DESC_WBASE];
  wire [3:0] beat_bank = s_eng_first ? first_wbase[`XT_LANE_AW-1:BANK_LOW] : frame_bank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_keep_reg <= 1'b0;
    end else if (s_eng_valid && s_eng_first) begin
      frame_keep_reg <= first_keep;
    end
  end

  always @(posedge clk) begin
    if (s_eng_valid && s_eng_first) frame_bank_reg <= beat_bank;
  end

  // Write the record at the last beat
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < RECORDS; n = n + 1) begin
        exp_reg[n] <= {`XT_FR_EXP_W{1'b0}};
        max_reg[n] <= 16'd0;
      end
    end else if (s_eng_valid && s_eng_last && beat_keep) begin
      exp_reg[beat_bank] <= s_eng_exp;
      max_reg[beat_bank] <= s_eng_max;
    end
  end

  genvar r;
  generate
    for (r = 0; r < READS; r = r + 1) begin : g_read
      assign rd_exp[r*`XT_FR_EXP_W+:`XT_FR_EXP_W] = exp_reg[rd_bank[r*4+:4]];
      assign rd_max[r*16+:16] = max_reg[rd_bank[r*4+:4]];
    end
  endgenerate

endmodule
