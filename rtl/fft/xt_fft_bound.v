// Transform engine frame bound and shift
`include "xt_defs.vh"

module xt_fft_bound #(
    parameter LOG2_MAX = `XT_FFT_LOG2_MAX
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        s_valid,
    input  wire        s_first,
    input  wire        s_last,
    input  wire [31:0] s_data0,
    input  wire [31:0] s_data1,
    input  wire [ 3:0] s_log2m,
    output wire        m_valid,
    output wire [ 4:0] m_shift
);

  // The bound of the largest frame and its margin stay below 2^(LOG2_MAX + 17),
  // which full scale reaches at a shift of LOG2_MAX + 2.
  localparam SHIFTS = LOG2_MAX + 3;
  localparam ACC_W = LOG2_MAX + 17;
  localparam [ACC_W-1:0] FULL_SCALE = 32767;
  localparam SHIFT_LAST_INT = SHIFTS - 1;
  localparam [4:0] SHIFT_LAST = SHIFT_LAST_INT[4:0];

  reg     [      15:0] abs_reg   [0:3];
  reg     [      16:0] pair_reg  [0:1];
  reg     [      17:0] beat_reg;
  reg     [ ACC_W-1:0] acc_reg;
  reg     [ ACC_W-1:0] total_reg;
  reg     [SHIFTS-1:0] fits_reg;
  reg     [       4:0] shift_reg;
  reg     [       3:0] log2m_reg [0:3];
  reg     [       2:0] first_reg;
  reg     [       6:0] last_reg;
  integer              e;

  wire    [      15:0] component [0:3];
  assign component[0] = s_data0[31:16];
  assign component[1] = s_data0[15:0];
  assign component[2] = s_data1[31:16];
  assign component[3] = s_data1[15:0];

  // Take the magnitude of every component
  always @(posedge clk) begin
    for (e = 0; e < 4; e = e + 1) begin
      abs_reg[e] <= component[e][15] ? -component[e] : component[e];
    end
  end

  // Sum the beat
  always @(posedge clk) begin
    pair_reg[0] <= {1'b0, abs_reg[0]} + {1'b0, abs_reg[1]};
    pair_reg[1] <= {1'b0, abs_reg[2]} + {1'b0, abs_reg[3]};
    beat_reg    <= {1'b0, pair_reg[0]} + {1'b0, pair_reg[1]};
  end

  // Accumulate over the frame, then add the rounding margin M
  always @(posedge clk) begin
    if (first_reg[2]) begin
      acc_reg <= {{(ACC_W - 18) {1'b0}}, beat_reg};
    end else begin
      acc_reg <= acc_reg + {{(ACC_W - 18) {1'b0}}, beat_reg};
    end
    total_reg <= acc_reg + ({{(ACC_W - 1) {1'b0}}, 1'b1} << log2m_reg[3]);
  end

  // Compare against every shifted full scale and take the smallest fit
  always @(posedge clk) begin
    for (e = 0; e < SHIFTS; e = e + 1) begin
      fits_reg[e] <= total_reg <= (FULL_SCALE << e);
    end
    shift_reg <= SHIFT_LAST;
    for (e = SHIFTS - 2; e >= 0; e = e - 1) begin
      if (fits_reg[e]) shift_reg <= e[4:0];
    end
  end

  // Track the beat marks and the size
  always @(posedge clk) begin
    if (!rst_n) begin
      first_reg <= 3'd0;
      last_reg  <= 7'd0;
    end else begin
      first_reg <= {first_reg[1:0], s_valid && s_first};
      last_reg  <= {last_reg[5:0], s_valid && s_last};
    end
    log2m_reg[0] <= s_log2m;
    for (e = 1; e < 4; e = e + 1) begin
      log2m_reg[e] <= log2m_reg[e-1];
    end
  end

  assign m_valid = last_reg[6];
  assign m_shift = shift_reg;

endmodule
