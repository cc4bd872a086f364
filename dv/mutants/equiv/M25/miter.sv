// Code generator miter for the last2_reg reset value
`include "xt_defs.vh"

module miter (
    input wire                      clk,
    input wire                      rst_n,
    input wire [`XT_CODE_CFG_W-1:0] cfg,
    input wire                      load,
    input wire [    `XT_CODE_W-1:0] load_state,
    input wire [    `XT_CODE_W-1:0] load_phase,
    input wire [               1:0] adv
);

  `define SAME(path) (gold.path == gate.path)

  wire [           1:0] chip [0:1];
  wire [`XT_CODE_W-1:0] phase[0:1];

  xt_codegen_gen gold (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .load      (load),
      .load_state(load_state),
      .load_phase(load_phase),
      .adv       (adv),
      .chip      (chip[0]),
      .phase     (phase[0])
  );

  xt_codegen_gen_gate gate (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .load      (load),
      .load_state(load_state),
      .load_phase(load_phase),
      .adv       (adv),
      .chip      (chip[1]),
      .phase     (phase[1])
  );

  // Mark the first step and the first load after reset
  reg started = 1'b0;
  reg loaded = 1'b0;
  always @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) loaded <= 1'b0;
    else if (load) loaded <= 1'b1;
  end

  wire same_config =
  `SAME(mask_reg)
  &&
  `SAME(top_reg)
  &&
  `SAME(tap1_reg)
  &&
  `SAME(init_reg)
  &&
  `SAME(init1_reg)
  &&
  `SAME(length_m3_reg)
  &&
  `SAME(length_m4_reg)
  &&
  `SAME(length1_reg)
  &&
  `SAME(length2_reg)
  &&
  `SAME(length3_reg)
  ;
  wire same_state =
  `SAME(state_reg)
  &&
  `SAME(phase_reg)
  &&
  `SAME(last_reg)
  &&
  `SAME(last2_reg)
  &&
  `SAME(chip_reg)
  ;

  // Reset both copies in the first step
  always @* begin
    if (!started) assume (!rst_n);
  end

  // Outputs before the first load are meaningless, so compare them after it
  always @* begin
    if (started) assert (same_config);
    if (loaded) begin
      assert (same_state);
      assert (chip[0] == chip[1]);
      assert (phase[0] == phase[1]);
    end
  end

endmodule
