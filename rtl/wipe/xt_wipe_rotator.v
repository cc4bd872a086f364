// Carrier rotator
module xt_wipe_rotator (
    input  wire        clk,
    input  wire [ 7:0] s_sample,
    input  wire [ 9:0] s_phase,
    output wire [31:0] m_data
);

  localparam TABLE_W = 15;
  localparam SAMPLE_W = 5;
  localparam PRODUCT_W = 21;
  localparam ROUND_SHIFT = 4;

  wire [1:0] quadrant = s_phase[9:8];
  wire [7:0] index = s_phase[7:0];
  wire [TABLE_W-1:0] table_direct;
  wire [TABLE_W-1:0] table_mirror;

  reg [TABLE_W-1:0] cos_mag_reg;
  reg [TABLE_W-1:0] sin_mag_reg;
  reg signed [SAMPLE_W-1:0] cos_i_reg;
  reg signed [SAMPLE_W-1:0] cos_q_reg;
  reg signed [SAMPLE_W-1:0] sin_q_reg;
  reg signed [SAMPLE_W-1:0] sin_i_reg;
  reg signed [PRODUCT_W-1:0] prod_ic_reg;
  reg signed [PRODUCT_W-1:0] prod_qs_reg;
  reg signed [PRODUCT_W-1:0] prod_qc_reg;
  reg signed [PRODUCT_W-1:0] prod_is_reg;
  reg signed [PRODUCT_W-1:0] sum_i_reg;
  reg signed [PRODUCT_W-1:0] sum_q_reg;
  reg [31:0] data_reg;

  // Look up the quarter wave
  xt_wipe_sine u_sine_direct (
      .index(index),
      .value(table_direct)
  );

  xt_wipe_sine u_sine_mirror (
      .index(~index),
      .value(table_mirror)
  );

  // Fold the quadrant into sample signs
  wire cos_negative = quadrant[1] ^ quadrant[0];
  wire sin_negative = quadrant[1];
  wire signed [SAMPLE_W-1:0] sample_i = $signed({{(SAMPLE_W - 4) {s_sample[3]}}, s_sample[3:0]});
  wire signed [SAMPLE_W-1:0] sample_q = $signed({{(SAMPLE_W - 4) {s_sample[7]}}, s_sample[7:4]});

  always @(posedge clk) begin
    cos_mag_reg <= quadrant[0] ? table_direct : table_mirror;
    sin_mag_reg <= quadrant[0] ? table_mirror : table_direct;
    cos_i_reg   <= cos_negative ? -sample_i : sample_i;
    cos_q_reg   <= cos_negative ? -sample_q : sample_q;
    sin_q_reg   <= sin_negative ? -sample_q : sample_q;
    sin_i_reg   <= sin_negative ? sample_i : -sample_i;
  end

  // Multiply
  wire signed [PRODUCT_W-1:0] cos_value = $signed({{(PRODUCT_W - TABLE_W) {1'b0}}, cos_mag_reg});
  wire signed [PRODUCT_W-1:0] sin_value = $signed({{(PRODUCT_W - TABLE_W) {1'b0}}, sin_mag_reg});
  wire signed [PRODUCT_W-1:0] cos_i = $signed(
      {{(PRODUCT_W - SAMPLE_W) {cos_i_reg[SAMPLE_W-1]}}, cos_i_reg}
  );
  wire signed [PRODUCT_W-1:0] cos_q = $signed(
      {{(PRODUCT_W - SAMPLE_W) {cos_q_reg[SAMPLE_W-1]}}, cos_q_reg}
  );
  wire signed [PRODUCT_W-1:0] sin_q = $signed(
      {{(PRODUCT_W - SAMPLE_W) {sin_q_reg[SAMPLE_W-1]}}, sin_q_reg}
  );
  wire signed [PRODUCT_W-1:0] sin_i = $signed(
      {{(PRODUCT_W - SAMPLE_W) {sin_i_reg[SAMPLE_W-1]}}, sin_i_reg}
  );

  always @(posedge clk) begin
    prod_ic_reg <= cos_i * cos_value;
    prod_qs_reg <= sin_q * sin_value;
    prod_qc_reg <= cos_q * cos_value;
    prod_is_reg <= sin_i * sin_value;
  end

  // Sum
  always @(posedge clk) begin
    sum_i_reg <= prod_ic_reg + prod_qs_reg;
    sum_q_reg <= prod_qc_reg + prod_is_reg;
  end

  // Round to 16 bits
  localparam signed [PRODUCT_W-1:0] HALF = 1 <<< (ROUND_SHIFT - 1);
  wire signed [PRODUCT_W-1:0] round_i = sum_i_reg + HALF;
  wire signed [PRODUCT_W-1:0] round_q = sum_q_reg + HALF;

  always @(posedge clk) begin
    data_reg <= {round_i[ROUND_SHIFT+15:ROUND_SHIFT], round_q[ROUND_SHIFT+15:ROUND_SHIFT]};
  end

  assign m_data = data_reg;

endmodule
