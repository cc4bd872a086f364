// Excision window on the engine input
`include "xt_defs.vh"

module xt_excise_window (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Fold factor of the activation
    input wire [`XT_LOG2P_W-1:0] log2p,

    input wire                     s_wipe_valid,
    input wire                     s_wipe_first,
    input wire                     s_wipe_last,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data0,
    input wire [`XT_FR_DATA_W-1:0] s_wipe_data1,
    input wire [   `XT_DESC_W-1:0] s_wipe_desc,
    input wire [ `XT_FR_EXP_W-1:0] s_wipe_exp,

    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp
);

  localparam COMP_W = `XT_FR_COMP_W;
  localparam WEIGHT_W = 16;
  localparam PRODUCT_W = COMP_W + WEIGHT_W - 1;
  localparam BEAT_W = `XT_LOG2N_MAX;
  localparam INDEX_W = 10;
  localparam [WEIGHT_W-1:0] ONE = 16'd32768;
  localparam signed [PRODUCT_W-1:0] HALF = 1 << 14;

  // Pick the forward excision frames
  wire frame_kind = s_wipe_desc[`XT_DESC_KIND] == `XT_KIND_E && !s_wipe_desc[`XT_DESC_INVERSE];

  reg active_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [`XT_EXC_FRAME_W-1:0] frame_reg;
  reg [1:0] step_reg;
  reg [`XT_DESC_W-1:0] desc_reg;
  reg [`XT_FR_EXP_W-1:0] exp_reg;

  wire take_first = s_wipe_valid && s_wipe_first && frame_kind;
  wire take = take_first || (s_wipe_valid && !s_wipe_first && active_reg);
  wire [BEAT_W-1:0] beat = take_first ? {BEAT_W{1'b0}} : beat_reg;
  wire [`XT_EXC_FRAME_W-1:0] frame = take_first ? s_wipe_desc[`XT_DESC_FRAME] : frame_reg;
  wire [`XT_EXC_FRAME_W-1:0] last_frame = {{(`XT_EXC_FRAME_W - 2) {1'b0}}, 2'd2} << log2p;
  // log2n is 10 to 13, so its two low bits plus two give log2n - 10
  wire [1:0] step = take_first ? s_wipe_desc[6:5] + 2'd2 : step_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      beat_reg   <= {BEAT_W{1'b0}};
      frame_reg  <= {`XT_EXC_FRAME_W{1'b0}};
      step_reg   <= 2'd0;
    end else if (take) begin
      active_reg <= !s_wipe_last;
      beat_reg   <= beat + 1'b1;
      frame_reg  <= frame;
      step_reg   <= step;
    end
  end

  always @(posedge clk) begin
    if (take_first) begin
      desc_reg <= s_wipe_desc;
      exp_reg  <= s_wipe_exp;
    end
  end

  // Look up the rising weight of the beat
  reg [INDEX_W-1:0] index;

  always @(*) begin
    case (step)
      2'd0: index = beat[9:0];
      2'd1: index = beat[10:1];
      2'd2: index = beat[11:2];
      default: index = beat[12:3];
    endcase
  end
  wire [ 8:0] rom_index = index[9] ? ~index[8:0] : index[8:0];
  wire [14:0] rom_value;

  xt_excise_window_rom u_rom (
      .index(rom_index),
      .value(rom_value)
  );

  reg lookup_valid_reg;
  reg lookup_first_reg;
  reg lookup_last_reg;
  reg lookup_mirror_reg;
  reg lookup_head_reg;
  reg lookup_tail_reg;
  reg [14:0] lookup_value_reg;
  reg [`XT_FR_DATA_W-1:0] lookup_data0_reg;
  reg [`XT_FR_DATA_W-1:0] lookup_data1_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      lookup_valid_reg <= 1'b0;
      lookup_first_reg <= 1'b0;
      lookup_last_reg  <= 1'b0;
    end else begin
      lookup_valid_reg <= take;
      lookup_first_reg <= take_first;
      lookup_last_reg  <= take && s_wipe_last;
    end
    lookup_mirror_reg <= index[9];
    lookup_head_reg   <= frame == {`XT_EXC_FRAME_W{1'b0}};
    lookup_tail_reg   <= frame == last_frame;
    lookup_value_reg  <= rom_value;
    lookup_data0_reg  <= s_wipe_data0;
    lookup_data1_reg  <= s_wipe_data1;
  end

  // Form the weights of both halves
  wire [WEIGHT_W-1:0] rising = lookup_mirror_reg ? ONE - {1'b0, lookup_value_reg} :
      {1'b0, lookup_value_reg};

  reg weight_valid_reg;
  reg weight_first_reg;
  reg weight_last_reg;
  reg [WEIGHT_W-1:0] weight0_reg;
  reg [WEIGHT_W-1:0] weight1_reg;
  reg [`XT_FR_DATA_W-1:0] weight_data0_reg;
  reg [`XT_FR_DATA_W-1:0] weight_data1_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      weight_valid_reg <= 1'b0;
      weight_first_reg <= 1'b0;
      weight_last_reg  <= 1'b0;
    end else begin
      weight_valid_reg <= lookup_valid_reg;
      weight_first_reg <= lookup_first_reg;
      weight_last_reg  <= lookup_last_reg;
    end
    weight0_reg <= lookup_head_reg ? ONE : rising;
    weight1_reg <= lookup_tail_reg ? ONE : ONE - rising;
    weight_data0_reg <= lookup_data0_reg;
    weight_data1_reg <= lookup_data1_reg;
  end

  // Multiply the four components; a weight of one is a shift, so the
  // multipliers take 15 bits
  wire signed [WEIGHT_W-1:0] w0 = $signed({1'b0, weight0_reg[14:0]});
  wire signed [WEIGHT_W-1:0] w1 = $signed({1'b0, weight1_reg[14:0]});
  wire signed [COMP_W-1:0] re0 = weight_data0_reg[31:16];
  wire signed [COMP_W-1:0] im0 = weight_data0_reg[15:0];
  wire signed [COMP_W-1:0] re1 = weight_data1_reg[31:16];
  wire signed [COMP_W-1:0] im1 = weight_data1_reg[15:0];

  reg product_valid_reg;
  reg product_first_reg;
  reg product_last_reg;
  reg signed [PRODUCT_W-1:0] re0_reg;
  reg signed [PRODUCT_W-1:0] im0_reg;
  reg signed [PRODUCT_W-1:0] re1_reg;
  reg signed [PRODUCT_W-1:0] im1_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      product_valid_reg <= 1'b0;
      product_first_reg <= 1'b0;
      product_last_reg  <= 1'b0;
    end else begin
      product_valid_reg <= weight_valid_reg;
      product_first_reg <= weight_first_reg;
      product_last_reg  <= weight_last_reg;
    end
    re0_reg <= weight0_reg[15] ? $signed({re0, 15'd0}) : re0 * w0;
    im0_reg <= weight0_reg[15] ? $signed({im0, 15'd0}) : im0 * w0;
    re1_reg <= weight1_reg[15] ? $signed({re1, 15'd0}) : re1 * w1;
    im1_reg <= weight1_reg[15] ? $signed({im1, 15'd0}) : im1 * w1;
  end

  // Round to 16 bits
  wire signed [PRODUCT_W-1:0] round_re0 = re0_reg + HALF;
  wire signed [PRODUCT_W-1:0] round_im0 = im0_reg + HALF;
  wire signed [PRODUCT_W-1:0] round_re1 = re1_reg + HALF;
  wire signed [PRODUCT_W-1:0] round_im1 = im1_reg + HALF;

  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [`XT_FR_DATA_W-1:0] out_data0_reg;
  reg [`XT_FR_DATA_W-1:0] out_data1_reg;
  reg [`XT_DESC_W-1:0] out_desc_reg;
  reg [`XT_FR_EXP_W-1:0] out_exp_reg;

  // Take the descriptor with the first beat, so that the tail of a frame
  // keeps its own while the next frame enters
  always @(posedge clk) begin
    if (product_first_reg) begin
      out_desc_reg <= desc_reg;
      out_exp_reg  <= exp_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_data0_reg <= {`XT_FR_DATA_W{1'b0}};
      out_data1_reg <= {`XT_FR_DATA_W{1'b0}};
    end else begin
      out_valid_reg <= product_valid_reg;
      out_first_reg <= product_first_reg;
      out_last_reg  <= product_last_reg;
      if (product_valid_reg) begin
        out_data0_reg <= {round_re0[30:15], round_im0[30:15]};
        out_data1_reg <= {round_re1[30:15], round_im1[30:15]};
      end else begin
        out_data0_reg <= {`XT_FR_DATA_W{1'b0}};
        out_data1_reg <= {`XT_FR_DATA_W{1'b0}};
      end
    end
  end

  assign m_fr_valid = out_valid_reg;
  assign m_fr_first = out_first_reg;
  assign m_fr_last  = out_last_reg;
  assign m_fr_data0 = out_data0_reg;
  assign m_fr_data1 = out_data1_reg;
  assign m_fr_desc  = out_valid_reg ? out_desc_reg : {`XT_DESC_W{1'b0}};
  assign m_fr_exp   = out_valid_reg ? out_exp_reg : {`XT_FR_EXP_W{1'b0}};

endmodule
