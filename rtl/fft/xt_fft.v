// Streaming transform engine
`include "xt_defs.vh"

module xt_fft #(
    parameter LOG2_MAX       = `XT_FFT_LOG2_MAX,
    parameter FLOP_LINE_BITS = 4096
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_fr_valid,
    input  wire                      s_fr_first,
    input  wire                      s_fr_last,
    input  wire [ `XT_FR_DATA_W-1:0] s_fr_data0,
    input  wire [ `XT_FR_DATA_W-1:0] s_fr_data1,
    input  wire [    `XT_DESC_W-1:0] s_fr_desc,
    input  wire [  `XT_FR_EXP_W-1:0] s_fr_exp,
    output wire                      m_eng_valid,
    output wire                      m_eng_first,
    output wire                      m_eng_last,
    output wire [ `XT_FR_DATA_W-1:0] m_eng_data0,
    output wire [ `XT_FR_DATA_W-1:0] m_eng_data1,
    output wire [`XT_FR_INDEX_W-1:0] m_eng_index,
    output wire [    `XT_DESC_W-1:0] m_eng_desc,
    output wire [  `XT_FR_EXP_W-1:0] m_eng_exp,
    output wire [              15:0] m_eng_max
);

  localparam STAGES = LOG2_MAX;
  localparam ENTRY_STAGES = LOG2_MAX - `XT_FFT_LOG2_MIN + 1;
  localparam LAST_W = STAGES + 17;
  localparam LOG2M_BASE_INT = STAGES + 1;
  localparam [`XT_FFT_LOG2_W-1:0] LOG2M_BASE = LOG2M_BASE_INT[`XT_FFT_LOG2_W-1:0];

  // Offset of the output of stage p in the packed stage buses
  function integer stage_offset;
    input integer stage;
    begin
      stage_offset = (stage - 1) * (stage + 34);
    end
  endfunction

  localparam BUS_W = stage_offset(STAGES + 1);

  // Register the input and open a frame
  reg         in_valid_reg;
  reg         in_first_reg;
  reg         in_last_reg;
  reg [ 31:0] in_data0_reg;
  reg [ 31:0] in_data1_reg;
  reg [127:0] frame_desc_reg;
  reg [  7:0] frame_exp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_first_reg <= 1'b0;
      in_last_reg  <= 1'b0;
    end else begin
      in_valid_reg <= s_fr_valid;
      in_first_reg <= s_fr_valid && s_fr_first;
      in_last_reg  <= s_fr_valid && s_fr_last;
    end
    in_data0_reg <= s_fr_data0;
    in_data1_reg <= s_fr_data1;
    if (s_fr_valid && s_fr_first) begin
      frame_desc_reg <= s_fr_desc;
      frame_exp_reg  <= s_fr_exp;
    end
  end

  wire    [           3:0] frame_log2m = frame_desc_reg[`XT_DESC_LOG2N] + 4'd1;
  wire                     frame_inverse = frame_desc_reg[`XT_DESC_INVERSE];

  // Swap an inverse frame and pick the entry stage from the size
  reg                      inj_first_reg;
  reg                      inj_last_reg;
  reg     [          31:0] inj_data0_reg;
  reg     [          31:0] inj_data1_reg;
  reg     [ENTRY_STAGES:1] inj_select_reg;
  integer                  s;

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_first_reg  <= 1'b0;
      inj_last_reg   <= 1'b0;
      inj_select_reg <= {ENTRY_STAGES{1'b0}};
    end else begin
      inj_first_reg <= in_first_reg;
      inj_last_reg  <= in_last_reg;
      for (s = 1; s <= ENTRY_STAGES; s = s + 1) begin
        inj_select_reg[s] <= in_valid_reg && (frame_log2m == LOG2M_BASE - s[`XT_FFT_LOG2_W-1:0]);
      end
    end
    inj_data0_reg <= frame_inverse ? {in_data0_reg[15:0], in_data0_reg[31:16]} : in_data0_reg;
    inj_data1_reg <= frame_inverse ? {in_data1_reg[15:0], in_data1_reg[31:16]} : in_data1_reg;
  end

  // Close the frame and set its shift
  reg  [127:0] done_desc_reg;
  reg  [  7:0] done_exp_reg;
  wire         bound_valid;
  wire [  4:0] bound_shift;

  always @(posedge clk) begin
    if (in_valid_reg && in_last_reg) begin
      done_desc_reg <= frame_desc_reg;
      done_exp_reg  <= frame_exp_reg;
    end
  end

  xt_fft_bound #(
      .LOG2_MAX(LOG2_MAX)
  ) u_bound (
      .clk(clk),
      .rst_n(rst_n),
      .s_valid(in_valid_reg),
      .s_first(in_first_reg),
      .s_last(in_last_reg),
      .s_data0(in_data0_reg),
      .s_data1(in_data1_reg),
      .s_log2m(frame_log2m),
      .m_valid(bound_valid),
      .m_shift(bound_shift)
  );

  // Stage chain
  wire [ STAGES:1] stage_valid;
  wire [ STAGES:1] stage_first;
  wire [ STAGES:1] stage_last;
  wire [BUS_W-1:0] stage_upper;
  wire [BUS_W-1:0] stage_lower;

  genvar p;
  generate
    for (p = 1; p <= STAGES; p = p + 1) begin : g_stage
      localparam IN_W = p + 16;
      localparam OUT_W = p + 17;
      localparam OUT_AT = stage_offset(p);
      wire              bf_valid;
      wire              bf_first;
      wire              bf_last;
      wire [2*IN_W-1:0] bf_upper;
      wire [2*IN_W-1:0] bf_lower;

      if (p == 1) begin : g_first
        assign bf_valid = inj_select_reg[1];
        assign bf_first = inj_select_reg[1] && inj_first_reg;
        assign bf_last = inj_last_reg;
        assign bf_upper = {
          inj_data0_reg[31], inj_data0_reg[31:16], inj_data0_reg[15], inj_data0_reg[15:0]
        };
        assign bf_lower = {
          inj_data1_reg[31], inj_data1_reg[31:16], inj_data1_reg[15], inj_data1_reg[15:0]
        };
      end else begin : g_later
        localparam IN_AT = stage_offset(p - 1);
        wire              com_valid;
        wire              com_first;
        wire              com_last;
        wire [2*IN_W-1:0] com_upper;
        wire [2*IN_W-1:0] com_lower;

        xt_fft_commutator #(
            .LOG2_MAX(LOG2_MAX),
            .FLOP_LINE_BITS(FLOP_LINE_BITS),
            .STAGE(p)
        ) u_commutator (
            .clk(clk),
            .rst_n(rst_n),
            .s_valid(stage_valid[p-1]),
            .s_first(stage_first[p-1]),
            .s_last(stage_last[p-1]),
            .s_upper(stage_upper[IN_AT+:2*IN_W]),
            .s_lower(stage_lower[IN_AT+:2*IN_W]),
            .m_valid(com_valid),
            .m_first(com_first),
            .m_last(com_last),
            .m_upper(com_upper),
            .m_lower(com_lower)
        );

        if (p <= ENTRY_STAGES) begin : g_entry
          xt_fft_entry #(
              .DATA_W(IN_W)
          ) u_entry (
              .s_inj_valid(inj_select_reg[p]),
              .s_inj_first(inj_first_reg),
              .s_inj_last(inj_last_reg),
              .s_inj_data0(inj_data0_reg),
              .s_inj_data1(inj_data1_reg),
              .s_com_valid(com_valid),
              .s_com_first(com_first),
              .s_com_last(com_last),
              .s_com_upper(com_upper),
              .s_com_lower(com_lower),
              .m_valid(bf_valid),
              .m_first(bf_first),
              .m_last(bf_last),
              .m_upper(bf_upper),
              .m_lower(bf_lower)
          );
        end else begin : g_through
          assign bf_valid = com_valid;
          assign bf_first = com_first;
          assign bf_last  = com_last;
          assign bf_upper = com_upper;
          assign bf_lower = com_lower;
        end
      end

      xt_fft_butterfly #(
          .LOG2_MAX(LOG2_MAX),
          .STAGE(p)
      ) u_butterfly (
          .clk(clk),
          .rst_n(rst_n),
          .s_valid(bf_valid),
          .s_first(bf_first),
          .s_last(bf_last),
          .s_upper(bf_upper),
          .s_lower(bf_lower),
          .m_valid(stage_valid[p]),
          .m_first(stage_first[p]),
          .m_last(stage_last[p]),
          .m_upper(stage_upper[OUT_AT+:2*OUT_W]),
          .m_lower(stage_lower[OUT_AT+:2*OUT_W])
      );
    end
  endgenerate

  // Round, swap back and report
  xt_fft_output #(
      .LOG2_MAX(LOG2_MAX),
      .DATA_W  (LAST_W)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .s_push(bound_valid),
      .s_push_desc(done_desc_reg),
      .s_push_exp(done_exp_reg),
      .s_push_shift(bound_shift),
      .s_push_log2m(done_desc_reg[`XT_DESC_LOG2N] + 4'd1),
      .s_push_inverse(done_desc_reg[`XT_DESC_INVERSE]),
      .s_valid(stage_valid[STAGES]),
      .s_first(stage_first[STAGES]),
      .s_last(stage_last[STAGES]),
      .s_upper(stage_upper[stage_offset(STAGES)+:2*LAST_W]),
      .s_lower(stage_lower[stage_offset(STAGES)+:2*LAST_W]),
      .m_valid(m_eng_valid),
      .m_first(m_eng_first),
      .m_last(m_eng_last),
      .m_data0(m_eng_data0),
      .m_data1(m_eng_data1),
      .m_index(m_eng_index),
      .m_desc(m_eng_desc),
      .m_exp(m_eng_exp),
      .m_max(m_eng_max)
  );

endmodule
