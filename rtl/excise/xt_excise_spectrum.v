// Floor scan and zeroing read of a stored spectrum
`include "xt_defs.vh"

module xt_excise_spectrum (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input  wire                    start,
    input  wire                    start_inverse,
    input  wire [ `XT_LANE_AW-1:0] start_base,
    input  wire [ `XT_LOG2N_W-1:0] start_log2n,
    input  wire [             7:0] start_thr,
    input  wire [            44:0] start_total,
    input  wire [            14:0] start_count,
    input  wire [`XT_FR_EXP_W-1:0] start_exp,
    input  wire [  `XT_DESC_W-1:0] start_desc,
    output wire                    busy,

    output wire [             1:0] m_mem_req,
    output wire [2*`XT_MEM_AW-1:0] m_mem_addr,
    input  wire [2*`XT_WORD_W-1:0] s_mem_rdata,

    output wire                     m_fr_valid,
    output wire                     m_fr_first,
    output wire                     m_fr_last,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data0,
    output wire [`XT_FR_DATA_W-1:0] m_fr_data1,
    output wire [   `XT_DESC_W-1:0] m_fr_desc,
    output wire [ `XT_FR_EXP_W-1:0] m_fr_exp,

    output wire        scan_done,
    output wire [44:0] scan_floor,
    output wire [14:0] scan_count,
    output wire        inverse_done,
    output wire [14:0] inverse_zeroed
);

  localparam BEAT_W = `XT_LOG2N_MAX + 1;
  localparam LIMIT_W = 53;
  localparam PRODUCT_W = 47;
  localparam SETUP_W = 3;
  localparam PIPE = 10;
  localparam RETURN = `XT_MEM_RD_LATENCY;

  integer i;

  reg inverse_reg;
  reg [`XT_LANE_AW-1:0] base_reg;
  reg [`XT_LOG2N_W-1:0] log2n_reg;
  reg [7:0] thr_reg;
  reg [44:0] total_reg;
  reg [14:0] count_reg;
  reg [`XT_FR_EXP_W-1:0] exp_reg;
  reg [`XT_DESC_W-1:0] desc_reg;
  reg [PIPE-1:0] pipe_valid_reg;
  reg [PIPE-1:0] pipe_first_reg;
  reg [PIPE-1:0] pipe_last_reg;

  wire [BEAT_W-1:0] beats = {{(BEAT_W - 1) {1'b0}}, 1'b1} << log2n_reg;
  wire drained = pipe_valid_reg == {PIPE{1'b0}};
  wire load;
  wire setup;
  wire [SETUP_W-1:0] setup_count;
  wire read;
  wire read_last;
  wire [BEAT_W-1:0] beat;

  // Sequence the pass
  xt_excise_pass #(
      .BEAT_W (BEAT_W),
      .SETUP_W(SETUP_W)
  ) u_pass (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(start),
      .beats(beats),
      .drained(drained),
      .busy(busy),
      .load(load),
      .setup(setup),
      .setup_count(setup_count),
      .read(read),
      .read_last(read_last),
      .beat(beat)
  );

  always @(posedge clk) begin
    if (load) begin
      inverse_reg <= start_inverse;
      base_reg <= start_base;
      log2n_reg <= start_log2n;
      thr_reg <= start_thr;
      total_reg <= start_total;
      count_reg <= start_count;
      exp_reg <= start_exp;
      desc_reg <= start_desc;
    end
  end

  // Multiply the threshold into the power sum
  reg [48:0] thr_low_reg;
  reg [48:0] thr_high_reg;
  reg [LIMIT_W-1:0] thr_total_reg;
  reg [LIMIT_W-1:0] limit_reg;
  wire [4:0] limit_shift = inverse_reg ? 5'd4 : {1'b0, log2n_reg} + 5'd5;

  always @(posedge clk) begin
    thr_low_reg   <= total_reg * thr_reg[3:0];
    thr_high_reg  <= total_reg * thr_reg[7:4];
    thr_total_reg <= {4'd0, thr_low_reg} + {thr_high_reg, 4'd0};
    if (setup && setup_count == 3'd3) limit_reg <= thr_total_reg >> limit_shift;
  end

  // Read both lanes of one beat
  wire [`XT_LANE_AW-1:0] address = base_reg + {{(`XT_LANE_AW - BEAT_W) {1'b0}}, beat};

  assign m_mem_req  = {read, read};
  assign m_mem_addr = read ? {1'b1, address, 1'b0, address} : {2 * `XT_MEM_AW{1'b0}};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pipe_valid_reg <= {PIPE{1'b0}};
      pipe_first_reg <= {PIPE{1'b0}};
      pipe_last_reg  <= {PIPE{1'b0}};
    end else begin
      pipe_valid_reg <= {pipe_valid_reg[PIPE-2:0], read};
      pipe_first_reg <= {pipe_first_reg[PIPE-2:0], read && beat == {BEAT_W{1'b0}}};
      pipe_last_reg  <= {pipe_last_reg[PIPE-2:0], read_last};
    end
  end

  // Delay the returned words to the zeroing decision
  reg [2*`XT_WORD_W-1:0] word_reg[0:5];

  always @(posedge clk) begin
    word_reg[0] <= s_mem_rdata;
    for (i = 1; i < 6; i = i + 1) word_reg[i] <= word_reg[i-1];
  end

  wire [31:0] power0;
  wire [31:0] power1;

  xt_excise_power u_power (
      .clk(clk),
      .s_data0(word_reg[0][31:0]),
      .s_data1(word_reg[0][63:32]),
      .m_power0(power0),
      .m_power1(power1)
  );

  // Scan: keep the floor bins
  reg floor0_reg;
  reg floor1_reg;
  reg [31:0] floor_power0_reg;
  reg [31:0] floor_power1_reg;
  reg [32:0] floor_sum_reg;
  reg [1:0] floor_bins_reg;
  reg [14:0] floor_count_reg;
  wire [44:0] floor_total;

  always @(posedge clk) begin
    floor0_reg <= {{(LIMIT_W - 32) {1'b0}}, power0} <= limit_reg;
    floor1_reg <= {{(LIMIT_W - 32) {1'b0}}, power1} <= limit_reg;
    floor_power0_reg <= power0;
    floor_power1_reg <= power1;
    floor_sum_reg <= (floor0_reg ? {1'b0, floor_power0_reg} : 33'd0) +
        (floor1_reg ? {1'b0, floor_power1_reg} : 33'd0);
    floor_bins_reg <= {1'b0, floor0_reg} + {1'b0, floor1_reg};
  end

  wire scan_add = pipe_valid_reg[RETURN+4] && !inverse_reg;
  wire scan_first = pipe_first_reg[RETURN+4];

  always @(posedge clk) begin
    if (scan_add && scan_first) floor_count_reg <= {13'd0, floor_bins_reg};
    else if (scan_add) floor_count_reg <= floor_count_reg + {13'd0, floor_bins_reg};
  end

  xt_excise_accum u_floor (
      .clk(clk),
      .add_valid(scan_add),
      .add_first(scan_first),
      .add_value(floor_sum_reg),
      .sum(floor_total)
  );

  // Scan result in the cycle after the last add
  reg scan_end_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) scan_end_reg <= 1'b0;
    else scan_end_reg <= scan_add && pipe_last_reg[RETURN+4];
  end

  assign scan_done  = scan_end_reg;
  assign scan_floor = scan_done ? floor_total : 45'd0;
  assign scan_count = scan_done ? floor_count_reg : 15'd0;

  // Inverse: compare the count times each power with the threshold
  reg [39:0] count_low0_reg;
  reg [39:0] count_low1_reg;
  reg [38:0] count_high0_reg;
  reg [38:0] count_high1_reg;
  reg [PRODUCT_W-1:0] product0_reg;
  reg [PRODUCT_W-1:0] product1_reg;
  reg zero0_reg;
  reg zero1_reg;

  always @(posedge clk) begin
    count_low0_reg <= power0 * count_reg[7:0];
    count_low1_reg <= power1 * count_reg[7:0];
    count_high0_reg <= power0 * count_reg[14:8];
    count_high1_reg <= power1 * count_reg[14:8];
    product0_reg <= {7'd0, count_low0_reg} + {count_high0_reg, 8'd0};
    product1_reg <= {7'd0, count_low1_reg} + {count_high1_reg, 8'd0};
    zero0_reg <= {{(LIMIT_W - PRODUCT_W) {1'b0}}, product0_reg} > limit_reg;
    zero1_reg <= {{(LIMIT_W - PRODUCT_W) {1'b0}}, product1_reg} > limit_reg;
  end

  // Send the cleaned beat to the engine
  reg out_valid_reg;
  reg out_first_reg;
  reg out_last_reg;
  reg [`XT_FR_DATA_W-1:0] out_data0_reg;
  reg [`XT_FR_DATA_W-1:0] out_data1_reg;
  reg [14:0] zeroed_reg;
  reg inverse_end_reg;
  wire out_next = pipe_valid_reg[PIPE-2] && inverse_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg <= 1'b0;
      out_data0_reg <= {`XT_FR_DATA_W{1'b0}};
      out_data1_reg <= {`XT_FR_DATA_W{1'b0}};
      inverse_end_reg <= 1'b0;
    end else begin
      out_valid_reg <= out_next;
      out_first_reg <= out_next && pipe_first_reg[PIPE-2];
      out_last_reg <= out_next && pipe_last_reg[PIPE-2];
      out_data0_reg <= (out_next && !zero0_reg) ? word_reg[5][31:0] : {`XT_FR_DATA_W{1'b0}};
      out_data1_reg <= (out_next && !zero1_reg) ? word_reg[5][63:32] : {`XT_FR_DATA_W{1'b0}};
      inverse_end_reg <= out_last_reg;
    end
    if (setup) zeroed_reg <= 15'd0;
    else if (out_next) zeroed_reg <= zeroed_reg + {14'd0, zero0_reg} + {14'd0, zero1_reg};
  end

  assign m_fr_valid = out_valid_reg;
  assign m_fr_first = out_first_reg;
  assign m_fr_last = out_last_reg;
  assign m_fr_data0 = out_data0_reg;
  assign m_fr_data1 = out_data1_reg;
  assign m_fr_desc = out_valid_reg ? desc_reg : {`XT_DESC_W{1'b0}};
  assign m_fr_exp = out_valid_reg ? exp_reg : {`XT_FR_EXP_W{1'b0}};

  assign inverse_done = inverse_end_reg;
  assign inverse_zeroed = inverse_done ? zeroed_reg : 15'd0;

endmodule
