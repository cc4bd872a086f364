// Loop live block update
`include "xt_defs.vh"

module xt_trk_loop_block (
    input  wire                      clk,
    input  wire                      rst_n,
    // steps of the processor
    input  wire                      clear,
    input  wire                      open,
    input  wire                      total_write,
    input  wire                      pending_write,
    input  wire                      close_step,
    input  wire                      spreading,
    input  wire [              31:0] sum,
    // dump in process
    input  wire                      pair_dump,
    input  wire                      dump_taken,
    input  wire [`XT_TRK_STEP_W-1:0] phi_word,
    input  wire [     `XT_CTX_W-1:0] ctx,
    input  wire [ `XT_TRK_CFG_W-1:0] cfg,
    input  wire [              32:0] freq_mag,
    // block state
    output wire [              31:0] total,
    output wire [               4:0] pairs,
    output wire [`XT_TRK_STEP_W-1:0] pending,
    // divisor of the block's products
    output reg  [              31:0] recip,
    output wire                      scale_one,
    // context at the block close
    output wire [               3:0] slots_next,
    output wire                      gate_next,
    output wire                      carrier_lock_next,
    output wire [               7:0] carrier_count_next
);

  localparam PHASE_STEP_W = `XT_TRK_STEP_W;
  localparam FREQ_MAG_W = 33;
  localparam PAIRS_W = 5;
  localparam [PAIRS_W-1:0] PAIRS_ONE = 5'd1;
  localparam [3:0] SLOTS_MAX = `XT_TRK_SLOTS_MAX;
  localparam THR_W = 24;

  wire gate = ctx[`XT_CTX_GATE];

  // Live block registers
  // One set serves every link, because the live dumps reach the processor in slot order.
  reg signed [31:0] block_total_reg;
  reg [PAIRS_W-1:0] block_pairs_reg;
  reg signed [PHASE_STEP_W-1:0] block_pending_reg;
  reg signed [PHASE_STEP_W-1:0] block_phase_reg;

  // Clear the sum at a slot's first dump and after the block closes
  always @(posedge clk) begin
    if (!rst_n) begin
      block_total_reg <= 32'd0;
      block_pairs_reg <= {PAIRS_W{1'b0}};
    end else if (clear || close_step) begin
      block_total_reg <= 32'd0;
      block_pairs_reg <= {PAIRS_W{1'b0}};
    end else if (total_write) begin
      block_total_reg <= sum;
      block_pairs_reg <= block_pairs_reg + {{(PAIRS_W - 1) {1'b0}}, pair_dump};
    end
  end

  // Follow the pending phase step and the block's opening phase
  always @(posedge clk) begin
    if (!rst_n) begin
      block_pending_reg <= {PHASE_STEP_W{1'b0}};
      block_phase_reg   <= {PHASE_STEP_W{1'b0}};
    end else begin
      if (clear) block_pending_reg <= {PHASE_STEP_W{1'b0}};
      else if (open) block_pending_reg <= phi_word;
      else if (pending_write) block_pending_reg <= sum[PHASE_STEP_W-1:0];
      if (clear) block_phase_reg <= {PHASE_STEP_W{1'b0}};
      else if (open || (close_step && dump_taken)) block_phase_reg <= phi_word;
    end
  end

  assign total   = block_total_reg;
  assign pairs   = block_pairs_reg;
  assign pending = block_pending_reg;

  // Look up floor(2^32 / c) for the pairs of a block and the indicator gain
  wire [PAIRS_W-1:0] scale_count;

  always @(*) begin
    case (scale_count)
      5'd2: recip = 32'h80000000;
      5'd3: recip = 32'h55555555;
      5'd4: recip = 32'h40000000;
      5'd5: recip = 32'h33333333;
      5'd6: recip = 32'h2AAAAAAA;
      5'd7: recip = 32'h24924924;
      5'd8: recip = 32'h20000000;
      5'd9: recip = 32'h1C71C71C;
      5'd10: recip = 32'h19999999;
      5'd11: recip = 32'h1745D174;
      5'd12: recip = 32'h15555555;
      5'd13: recip = 32'h13B13B13;
      5'd14: recip = 32'h12492492;
      5'd15: recip = 32'h11111111;
      5'd16: recip = 32'h10000000;
      default: recip = 32'd0;
    endcase
  end

  // Count the block's slot and pick the indicator gain, 1/slots down to 1/n_floor
  wire [3:0] slots = ctx[`XT_CTX_SLOTS];
  wire [3:0] cfg_n_floor = cfg[`XT_TCFG_N_FLOOR];
  wire [3:0] n_floor = (cfg_n_floor == 4'd0) ? 4'd1 : cfg_n_floor;
  assign slots_next = (slots == SLOTS_MAX) ? SLOTS_MAX : slots + 1'b1;
  wire [3:0] spread = (slots_next < n_floor) ? slots_next : n_floor;
  wire [PAIRS_W-1:0] spread_count = {1'b0, spread};

  // Divide the block sum by its pairs, then the indicator step by its gain
  // A count of 1 has no table word and passes the value through without a product.
  assign scale_count = spreading ? spread_count : block_pairs_reg;
  assign scale_one   = (scale_count == PAIRS_ONE);

  // Open the gate below half the threshold and shut it only above the threshold
  wire [THR_W-1:0] cfg_freq_thr = cfg[`XT_TCFG_FREQ_THR];
  wire below_thr = freq_mag < {{(FREQ_MAG_W - THR_W) {1'b0}}, cfg_freq_thr};
  wire below_half = freq_mag < {{(FREQ_MAG_W - THR_W + 1) {1'b0}}, cfg_freq_thr[THR_W-1:1]};
  assign gate_next = (slots_next >= cfg[`XT_TCFG_N_MIN]) && (gate ? below_thr : below_half);

  // Decide carrier lock on the block, gain_run or lose_run blocks in a row
  wire [PHASE_STEP_W:0] phase_magnitude = block_phase_reg[PHASE_STEP_W-1] ?
      -{block_phase_reg[PHASE_STEP_W-1], block_phase_reg} : {1'b0, block_phase_reg};
  wire block_agrees = gate_next && (phase_magnitude < {1'b0, cfg[`XT_TCFG_PLL_THR]});
  wire [3:0] carrier_run = ctx[`XT_CTX_CLOCK] ? cfg[`XT_TCFG_LOSE_RUN] : cfg[`XT_TCFG_GAIN_RUN];
  wire unused_carrier_fell;

  xt_trk_lock u_carrier_lock (
      .lock      (ctx[`XT_CTX_CLOCK]),
      .count     (ctx[`XT_CTX_CCOUNT]),
      .in_lock   (block_agrees),
      .limit     ({4'd0, carrier_run}),
      .lock_next (carrier_lock_next),
      .count_next(carrier_count_next),
      .fell      (unused_carrier_fell)
  );

endmodule
