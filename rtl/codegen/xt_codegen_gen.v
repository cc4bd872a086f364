// Code generator
`include "xt_defs.vh"

module xt_codegen_gen (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [`XT_CODE_CFG_W-1:0] cfg,
    input  wire                      load,
    input  wire [    `XT_CODE_W-1:0] load_state,
    input  wire [    `XT_CODE_W-1:0] load_phase,
    input  wire [               1:0] adv,
    output wire [               1:0] chip,
    output wire [    `XT_CODE_W-1:0] phase
);

  localparam W = `XT_CODE_W;
  localparam [W-1:0] ONE = 1;
  localparam [W-1:0] TWO = 2;
  localparam [W-1:0] THREE = 3;
  localparam [W-1:0] FOUR = 4;

  // Code configuration, sampled at load
  reg     [        W-1:0] mask_reg;
  reg     [        W-1:0] mask_next;
  reg     [        W-1:0] top_reg;
  reg     [        W-1:0] top_next;
  reg                     tap1_reg;
  reg     [        W-1:0] low_next;
  reg     [        W-1:0] init_reg;
  reg     [        W-1:0] init_next;
  reg     [        W-1:0] init1_reg;
  reg     [        W-1:0] init1_next;
  reg     [        W-1:0] length_m3_reg;
  reg     [        W-1:0] length_m4_reg;
  reg                     length1_reg;
  reg                     length2_reg;
  reg                     length3_reg;

  // Generator state
  reg     [        W-1:0] state_reg;
  reg     [        W-1:0] state_next;
  reg     [        W-1:0] phase_reg;
  reg     [        W-1:0] phase_next;
  reg                     last_reg;
  reg                     last_next;
  reg                     last2_reg;
  reg                     last2_next;
  reg     [          1:0] chip_reg;

  wire    [        W-1:0] taps_in = cfg[`XT_CODE_TAPS];
  wire    [`XT_DEG_W-1:0] degree_in = cfg[`XT_CODE_DEGREE];
  wire    [        W-1:0] length_in = cfg[`XT_CODE_LENGTH];
  wire    [        W-1:0] init_in = cfg[`XT_CODE_INIT];
  wire    [         31:0] degree_wide = {{(32 - `XT_DEG_W) {1'b0}}, degree_in};

  // Pad the taps to the reach of a 5-bit index
  wire    [         31:0] taps_pad = {{(32 - W) {1'b0}}, taps_in};

  integer                 i;

  // Decode the configuration into register-aligned masks
  always @(*) begin
    mask_next = {W{1'b0}};
    top_next  = {W{1'b0}};
    low_next  = {W{1'b0}};
    init_next = {W{1'b0}};
    for (i = 0; i < W; i = i + 1) begin
      if (i < degree_wide) begin
        low_next[i]  = 1'b1;
        mask_next[i] = taps_pad[degree_in-5'd1-i[`XT_DEG_W-1:0]];
        init_next[i] = init_in[i];
      end
      if (i == degree_wide - 1) top_next[i] = 1'b1;
    end
    init1_next = (init_next >> 1) | (top_next & {W{^(mask_next & init_next)}});
  end

  // Step the register one and two chips
  wire feedback1 = ^(mask_reg & state_reg);
  wire feedback2 = (^(mask_reg & (state_reg >> 1))) ^ (tap1_reg & feedback1);
  wire [W-1:0] step1 = (state_reg >> 1) | (top_reg & {W{feedback1}});
  wire [   W-1:0] step2 = (state_reg >> 2) | ((top_reg >> 1) & {W{feedback1}}) |
      (top_reg & {W{feedback2}});

  // First chip of the code, used at the wrap
  wire init_first = load ? init_next[0] : init_reg[0];

  // Compare the phase with L-3 and L-4 for the end flags after the advance
  wire at_m3 = (phase_reg == length_m3_reg);
  wire at_m4 = (phase_reg == length_m4_reg);

  always @(*) begin
    state_next = state_reg;
    phase_next = phase_reg;
    last_next  = last_reg;
    last2_next = last2_reg;
    if (load) begin
      state_next = load_state & low_next;
      phase_next = load_phase;
      last_next  = (load_phase == length_in - ONE);
      last2_next = (load_phase == length_in - TWO);
    end else if (adv == 2'd1) begin
      if (last_reg) begin
        state_next = init_reg;
        phase_next = {W{1'b0}};
        last_next  = length1_reg;
        last2_next = length2_reg;
      end else begin
        state_next = step1;
        phase_next = phase_reg + ONE;
        last_next  = last2_reg;
        last2_next = at_m3;
      end
    end else if (adv[1]) begin
      if (length1_reg || last2_reg) begin
        state_next = init_reg;
        phase_next = {W{1'b0}};
        last_next  = length1_reg;
        last2_next = length2_reg;
      end else if (last_reg) begin
        state_next = init1_reg;
        phase_next = {{(W - 1) {1'b0}}, 1'b1};
        last_next  = length2_reg;
        last2_next = length3_reg;
      end else begin
        state_next = step2;
        phase_next = phase_reg + TWO;
        last_next  = at_m3;
        last2_next = at_m4;
      end
    end
  end

  // Register the state, and sample the configuration at load
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= {W{1'b0}};
      phase_reg     <= {W{1'b0}};
      last_reg      <= 1'b0;
      last2_reg     <= 1'b0;
      chip_reg      <= 2'b00;
      mask_reg      <= {W{1'b0}};
      top_reg       <= {W{1'b0}};
      tap1_reg      <= 1'b0;
      init_reg      <= {W{1'b0}};
      init1_reg     <= {W{1'b0}};
      length_m3_reg <= {W{1'b1}};
      length_m4_reg <= {W{1'b1}};
      length1_reg   <= 1'b0;
      length2_reg   <= 1'b0;
      length3_reg   <= 1'b0;
    end else begin
      state_reg <= state_next;
      phase_reg <= phase_next;
      last_reg  <= last_next;
      last2_reg <= last2_next;
      chip_reg  <= {(last_next ? init_first : state_next[1]), state_next[0]};
      if (load) begin
        mask_reg      <= mask_next;
        top_reg       <= top_next;
        tap1_reg      <= taps_in[0];
        init_reg      <= init_next;
        init1_reg     <= init1_next;
        length_m3_reg <= length_in - THREE;
        length_m4_reg <= length_in - FOUR;
        length1_reg   <= (length_in == ONE);
        length2_reg   <= (length_in == TWO);
        length3_reg   <= (length_in == THREE);
      end
    end
  end

  assign chip  = chip_reg;
  assign phase = phase_reg;

endmodule
