// Transform engine output scaling
`include "xt_defs.vh"

module xt_fft_output #(
    parameter LOG2_MAX = `XT_FFT_LOG2_MAX,
    parameter DATA_W   = LOG2_MAX + 17
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_push,
    input  wire [       127:0] s_push_desc,
    input  wire [         7:0] s_push_exp,
    input  wire [         4:0] s_push_shift,
    input  wire [         3:0] s_push_log2m,
    input  wire                s_push_inverse,
    input  wire                s_valid,
    input  wire                s_first,
    input  wire                s_last,
    input  wire [2*DATA_W-1:0] s_upper,
    input  wire [2*DATA_W-1:0] s_lower,
    output wire                m_valid,
    output wire                m_first,
    output wire                m_last,
    output wire [        31:0] m_data0,
    output wire [        31:0] m_data1,
    output wire [        12:0] m_index,
    output wire [       127:0] m_desc,
    output wire [         7:0] m_exp,
    output wire [        15:0] m_max
);

  localparam ENTRY_W = 128 + 8 + 5 + 4 + 1;
  localparam MARK_W = 3;
  localparam WIDE_W = DATA_W + 1;
  localparam INDEX_W = `XT_FR_INDEX_W;
  localparam BEAT_W = LOG2_MAX - 1;
  localparam [3:0] LOG2M_LAST = LOG2_MAX[3:0];

  // Frame queue
  reg  [ENTRY_W-1:0] entry_reg                               [0:1];
  reg                write_ptr_reg;
  reg                read_ptr_reg;
  reg  [        1:0] count_reg;
  wire [ENTRY_W-1:0] head = entry_reg[read_ptr_reg];
  wire [      127:0] head_desc = head[ENTRY_W-1:ENTRY_W-128];
  wire [        7:0] head_exp = head[17:10];
  wire [        4:0] head_shift = head[9:5];
  wire [        3:0] head_log2m = head[4:1];
  wire               head_inverse = head[0];
  wire               pop = s_valid && s_first;

  always @(posedge clk) begin
    if (s_push) begin
      entry_reg[write_ptr_reg] <= {
        s_push_desc, s_push_exp, s_push_shift, s_push_log2m, s_push_inverse
      };
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= 1'b0;
      read_ptr_reg  <= 1'b0;
      count_reg     <= 2'd0;
    end else begin
      if (s_push) write_ptr_reg <= !write_ptr_reg;
      if (pop) read_ptr_reg <= !read_ptr_reg;
      count_reg <= count_reg + {1'b0, s_push} - {1'b0, pop};
    end
  end

  // Hold the frame settings
  reg  [  4:0] shift_hold_reg;
  reg  [  3:0] log2m_hold_reg;
  reg          inverse_hold_reg;
  reg  [127:0] desc_hold_reg;
  reg  [  7:0] exp_hold_reg;

  wire [  4:0] shift_now = pop ? head_shift : shift_hold_reg;
  wire [  3:0] log2m_now = pop ? head_log2m : log2m_hold_reg;
  wire         inverse_now = pop ? head_inverse : inverse_hold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_hold_reg   <= 5'd0;
      log2m_hold_reg   <= LOG2M_LAST;
      inverse_hold_reg <= 1'b0;
    end else if (pop) begin
      shift_hold_reg   <= head_shift;
      log2m_hold_reg   <= head_log2m;
      inverse_hold_reg <= head_inverse;
    end
    if (pop) begin
      desc_hold_reg <= head_desc;
      exp_hold_reg  <= head_exp + {3'd0, head_shift};
    end
  end

  // Count beats and reverse the bits of the count
  reg     [ BEAT_W-1:0] beat_reg;
  wire    [ BEAT_W-1:0] beat_now = pop ? {BEAT_W{1'b0}} : beat_reg;
  reg     [INDEX_W-1:0] beat_reversed;
  integer               b;

  always @(*) begin
    beat_reversed = {INDEX_W{1'b0}};
    for (b = 0; b < BEAT_W; b = b + 1) begin
      beat_reversed[b] = beat_now[BEAT_W-1-b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= {BEAT_W{1'b0}};
    end else begin
      beat_reg <= beat_now + 1'b1;
    end
  end

  // Shift by e - 1, keeping one bit below the result for rounding
  wire [DATA_W-1:0] component[0:3];
  assign component[0] = s_upper[2*DATA_W-1:DATA_W];
  assign component[1] = s_upper[DATA_W-1:0];
  assign component[2] = s_lower[2*DATA_W-1:DATA_W];
  assign component[3] = s_lower[DATA_W-1:0];

  reg         [       17:0] half_reg    [0:3];
  reg         [INDEX_W-1:0] index_reg   [0:3];
  reg         [ MARK_W-1:0] marks_reg   [0:3];
  reg         [        3:0] inverse_reg;
  integer                   c;
  wire        [ WIDE_W-1:0] wide        [0:3];
  wire signed [ WIDE_W-1:0] shifted     [0:3];

  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_shift
      assign wide[g] = {component[g], 1'b0};
      assign shifted[g] = $signed(wide[g]) >>> shift_now;
    end
  endgenerate

  always @(posedge clk) begin
    for (c = 0; c < 4; c = c + 1) begin
      half_reg[c] <= shifted[c][17:0];
    end
    index_reg[0]   <= beat_reversed >> (LOG2M_LAST - log2m_now);
    inverse_reg[0] <= inverse_now;
    for (c = 1; c < 4; c = c + 1) begin
      index_reg[c]   <= index_reg[c-1];
      inverse_reg[c] <= inverse_reg[c-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (c = 0; c < 4; c = c + 1) begin
        marks_reg[c] <= {MARK_W{1'b0}};
      end
    end else begin
      marks_reg[0] <= {s_valid, pop, s_valid && s_last};
      for (c = 1; c < 4; c = c + 1) begin
        marks_reg[c] <= marks_reg[c-1];
      end
    end
  end

  // Round half up to 16 bits
  reg [15:0] word_reg[0:3];

  always @(posedge clk) begin
    for (c = 0; c < 4; c = c + 1) begin
      word_reg[c] <= half_reg[c][16:1] + {15'd0, half_reg[c][0]};
    end
  end

  // Swap back an inverse frame and take magnitudes
  reg [15:0] swapped_reg[0:3];
  reg [15:0] abs_reg[0:3];

  always @(posedge clk) begin
    if (inverse_reg[1]) begin
      swapped_reg[0] <= word_reg[1];
      swapped_reg[1] <= word_reg[0];
      swapped_reg[2] <= word_reg[3];
      swapped_reg[3] <= word_reg[2];
    end else begin
      for (c = 0; c < 4; c = c + 1) begin
        swapped_reg[c] <= word_reg[c];
      end
    end
    for (c = 0; c < 4; c = c + 1) begin
      abs_reg[c] <= word_reg[c][15] ? -word_reg[c] : word_reg[c];
    end
  end

  // Reduce the magnitudes in pairs
  reg [15:0] word_out_reg[0:3];
  reg [15:0] pair_max_reg[0:1];

  always @(posedge clk) begin
    for (c = 0; c < 4; c = c + 1) begin
      word_out_reg[c] <= swapped_reg[c];
    end
    pair_max_reg[0] <= (abs_reg[0] > abs_reg[1]) ? abs_reg[0] : abs_reg[1];
    pair_max_reg[1] <= (abs_reg[2] > abs_reg[3]) ? abs_reg[2] : abs_reg[3];
  end

  // Drive the outputs
  wire [ 15:0] beat_max = (pair_max_reg[0] > pair_max_reg[1]) ? pair_max_reg[0] : pair_max_reg[1];
  wire         out_valid = marks_reg[3][2];
  wire         out_first = marks_reg[3][1];

  reg  [  2:0] m_marks_reg;
  reg  [ 31:0] m_data0_reg;
  reg  [ 31:0] m_data1_reg;
  reg  [ 12:0] m_index_reg;
  reg  [ 15:0] m_max_reg;
  reg  [127:0] m_desc_reg;
  reg  [  7:0] m_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_marks_reg <= 3'd0;
      m_data0_reg <= 32'd0;
      m_data1_reg <= 32'd0;
      m_index_reg <= 13'd0;
      m_max_reg   <= 16'd0;
      m_desc_reg  <= 128'd0;
      m_exp_reg   <= 8'd0;
    end else begin
      m_marks_reg <= marks_reg[3];
      m_data0_reg <= out_valid ? {word_out_reg[0], word_out_reg[1]} : 32'd0;
      m_data1_reg <= out_valid ? {word_out_reg[2], word_out_reg[3]} : 32'd0;
      m_index_reg <= out_valid ? index_reg[3] : 13'd0;
      if (out_valid && out_first) begin
        m_max_reg  <= beat_max;
        m_desc_reg <= desc_hold_reg;
        m_exp_reg  <= exp_hold_reg;
      end else if (out_valid && beat_max > m_max_reg) begin
        m_max_reg <= beat_max;
      end
    end
  end

  assign m_valid = m_marks_reg[2];
  assign m_first = m_marks_reg[1];
  assign m_last  = m_marks_reg[0];
  assign m_data0 = m_data0_reg;
  assign m_data1 = m_data1_reg;
  assign m_index = m_index_reg;
  assign m_desc  = m_desc_reg;
  assign m_exp   = m_exp_reg;
  assign m_max   = m_max_reg;

endmodule
