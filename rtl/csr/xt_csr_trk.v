// Tracking registers
`include "xt_defs.vh"

module xt_csr_trk (
    input  wire                                  clk,
    input  wire                                  rst_n,
    input  wire                                  wr,
    input  wire [                           9:0] wr_addr,
    input  wire [                          31:0] wr_data,
    input  wire [                           9:0] rd_addr,
    output reg  [                          31:0] rd_data,
    output wire                                  rd_hit,
    output wire                                  wr_hit,
    input  wire [    `XT_LINKS*`XT_TSTATE_W-1:0] link_state,
    input  wire [`XT_LINKS*`XT_TRK_STATUS_W-1:0] link_status,
    input  wire                                  drop_pulse,
    input  wire                                  overlap_pulse,
    output wire [   `XT_LINKS*`XT_TRK_CFG_W-1:0] trk_cfg,
    output reg                                   stop_valid,
    output reg  [                `XT_LINK_W-1:0] stop_link,
    output wire [                 `XT_LINKS-1:0] tracked
);

  localparam LINKS = `XT_LINKS;
  localparam DATA_W = 32;
  localparam SLOTS = 8;

  // Word addresses
  localparam [9:0] ADDR_DROPS = 10'h00B;
  localparam [9:0] ADDR_OVERLAPS = 10'h00C;
  localparam [9:0] ADDR_CMD = 10'h00D;
  localparam [9:0] ADDR_TRACKED = 10'h00E;
  localparam [3:0] TRK_PAGE = 4'h6;
  localparam [2:0] REG_STATUS = 3'd6;

  // Settings indices within a link's block
  localparam PERIODS = 0;
  localparam GAINS = 1;
  localparam AID = 2;
  localparam PLL_THR = 3;
  localparam CN0_THR = 4;
  localparam LOCK_COUNT = 5;
  localparam FREQ_THR = 7;

  reg [DATA_W-1:0] staged_reg[0:LINKS*SLOTS-1];
  reg [DATA_W-1:0] committed_reg[0:LINKS*SLOTS-1];
  reg [DATA_W-1:0] drops_reg;
  reg [DATA_W-1:0] overlaps_reg;

  wire page_wr = (wr_addr[9:6] == TRK_PAGE);
  wire page_rd = (rd_addr[9:6] == TRK_PAGE);
  wire [2:0] wr_link = wr_addr[5:3];
  wire [2:0] wr_index = wr_addr[2:0];
  wire [2:0] rd_link = rd_addr[5:3];
  wire [2:0] rd_index = rd_addr[2:0];
  wire wr_setting = wr && page_wr && (wr_index != REG_STATUS);
  wire wr_cmd = wr && (wr_addr == ADDR_CMD);
  wire commit = wr_cmd && wr_data[0];
  wire [2:0] cmd_link = wr_data[6:4];

  assign wr_hit = page_wr || ((wr_addr >= ADDR_DROPS) && (wr_addr <= ADDR_TRACKED));
  assign rd_hit = page_rd || ((rd_addr >= ADDR_DROPS) && (rd_addr <= ADDR_TRACKED));

  integer n;
  integer s;

  // Staged settings
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < LINKS; n = n + 1) begin
        for (s = 0; s < SLOTS; s = s + 1) staged_reg[n*SLOTS+s] <= reset_value(s[2:0]);
      end
    end else if (wr_setting) begin
      staged_reg[{wr_link, wr_index}] <= wr_data & write_mask(wr_index);
    end
  end

  // Committed settings
  always @(posedge clk) begin
    if (!rst_n) begin
      for (n = 0; n < LINKS; n = n + 1) begin
        for (s = 0; s < SLOTS; s = s + 1) committed_reg[n*SLOTS+s] <= reset_value(s[2:0]);
      end
    end else if (commit) begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        if (s[2:0] != REG_STATUS) committed_reg[cmd_link*SLOTS+s] <= staged_reg[cmd_link*SLOTS+s];
      end
    end
  end

  // Stop command and counters
  always @(posedge clk) begin
    if (!rst_n) begin
      stop_valid <= 1'b0;
      stop_link <= {`XT_LINK_W{1'b0}};
      drops_reg <= {DATA_W{1'b0}};
      overlaps_reg <= {DATA_W{1'b0}};
    end else begin
      stop_valid <= wr_cmd && wr_data[1];
      if (wr_cmd) stop_link <= cmd_link;
      drops_reg <= count_step(drops_reg, drop_pulse, wr && (wr_addr == ADDR_DROPS));
      overlaps_reg <= count_step(overlaps_reg, overlap_pulse, wr && (wr_addr == ADDR_OVERLAPS));
    end
  end

  // Committed settings bus
  genvar link;
  generate
    for (link = 0; link < LINKS; link = link + 1) begin : g_cfg
      wire [DATA_W-1:0] periods = committed_reg[link*SLOTS+PERIODS];
      wire [DATA_W-1:0] gains = committed_reg[link*SLOTS+GAINS];
      wire [DATA_W-1:0] lock_count = committed_reg[link*SLOTS+LOCK_COUNT];
      wire [DATA_W-1:0] freq_thr = committed_reg[link*SLOTS+FREQ_THR];
      wire [7:0] count = lock_count[7:0];
      wire unused_bits = ^{
        periods[31:20], periods[15:12], periods[7:4], gains[15:12], gains[7:4], lock_count[31:16]
      };
      wire [`XT_TSTATE_W-1:0] state = link_state[link*`XT_TSTATE_W+:`XT_TSTATE_W];
      wire [`XT_TRK_CFG_W-1:0] cfg;

      // Raise short periods to their minimum here, once, for every reader of the bus
      assign cfg[`XT_TCFG_LOG2T] = at_least(periods[3:0], `XT_TRK_LOG2T_MIN);
      assign cfg[`XT_TCFG_LOG2TP] = at_least(periods[11:8], `XT_TRK_LOG2TP_MIN);
      assign cfg[`XT_TCFG_MIN_SHIFT] = periods[19:16];

      // Gains, aiding and thresholds
      assign cfg[`XT_TCFG_KD] = gains[3:0];
      assign cfg[`XT_TCFG_KP] = gains[11:8];
      assign cfg[`XT_TCFG_KI] = gains[19:16];
      assign cfg[`XT_TCFG_KF] = gains[27:24];
      assign cfg[`XT_TCFG_KF_LIVE] = gains[31:28];
      assign cfg[`XT_TCFG_KS] = gains[23:20];
      assign cfg[`XT_TCFG_AID] = committed_reg[link*SLOTS+AID];
      assign cfg[`XT_TCFG_PLL_THR] = committed_reg[link*SLOTS+PLL_THR][15:0];
      assign cfg[`XT_TCFG_CN0_THR] = committed_reg[link*SLOTS+CN0_THR][15:0];
      assign cfg[`XT_TCFG_CN0_PULL] = committed_reg[link*SLOTS+CN0_THR][31:16];
      assign cfg[`XT_TCFG_LOCK_COUNT] = (count == 8'd0) ? 8'd1 : count;
      assign cfg[`XT_TCFG_FREQ_THR] = freq_thr[23:0];

      // Carrier lock runs and indicator schedule, a zero run or floor acting as 1
      assign cfg[`XT_TCFG_GAIN_RUN] = at_least(lock_count[11:8], 4'd1);
      assign cfg[`XT_TCFG_LOSE_RUN] = at_least(lock_count[15:12], 4'd1);
      assign cfg[`XT_TCFG_N_MIN] = freq_thr[27:24];
      assign cfg[`XT_TCFG_N_FLOOR] = at_least(freq_thr[31:28], 4'd1);

      assign trk_cfg[link*`XT_TRK_CFG_W+:`XT_TRK_CFG_W] = cfg;

      assign tracked[link] = (state == `XT_TSTATE_HANDOFF) || (state == `XT_TSTATE_PULL) ||
          (state == `XT_TSTATE_TRACK);
    end
  endgenerate

  // Read multiplexer
  wire [`XT_TSTATE_W-1:0] rd_state = link_state[rd_link*`XT_TSTATE_W+:`XT_TSTATE_W];
  wire [`XT_TRK_STATUS_W-1:0] rd_status = link_status[rd_link*`XT_TRK_STATUS_W+:`XT_TRK_STATUS_W];

  always @(*) begin
    rd_data = {DATA_W{1'b0}};
    if (page_rd) begin
      if (rd_index == REG_STATUS) begin
        rd_data[`XT_TSTATE_W-1:0] = rd_state;
        rd_data[4] = rd_status[`XT_TST_KLOCK];
        rd_data[5] = rd_status[`XT_TST_CLOCK];
        rd_data[6] = rd_status[`XT_TST_COARSE];
        rd_data[15:8] = rd_status[`XT_TST_SKIPPED];
        rd_data[31:16] = rd_status[`XT_TST_CN0];
      end else begin
        rd_data = staged_reg[{rd_link, rd_index}];
      end
    end else begin
      case (rd_addr)
        ADDR_DROPS: rd_data = drops_reg;
        ADDR_OVERLAPS: rd_data = overlaps_reg;
        ADDR_TRACKED: rd_data[LINKS-1:0] = tracked;
        default: rd_data = {DATA_W{1'b0}};
      endcase
    end
  end

  function [DATA_W-1:0] reset_value;
    input [2:0] index;
    begin
      case (index)
        PERIODS: reset_value = 32'h0002_0A0A;
        GAINS: reset_value = 32'h1234_0202;
        PLL_THR: reset_value = 32'h0000_1000;
        CN0_THR: reset_value = 32'hFFA8_FFA0;
        LOCK_COUNT: reset_value = 32'h0000_3308;
        FREQ_THR: reset_value = 32'hF600_7482;
        default: reset_value = {DATA_W{1'b0}};
      endcase
    end
  endfunction

  function [DATA_W-1:0] write_mask;
    input [2:0] index;
    begin
      case (index)
        PERIODS: write_mask = 32'h000F_0F0F;
        GAINS: write_mask = 32'hFFFF_0F0F;
        PLL_THR, LOCK_COUNT: write_mask = 32'h0000_FFFF;
        CN0_THR, FREQ_THR: write_mask = 32'hFFFF_FFFF;
        default: write_mask = {DATA_W{1'b1}};
      endcase
    end
  endfunction

  function [3:0] at_least;
    input [3:0] value;
    input [3:0] minimum;
    begin
      at_least = (value < minimum) ? minimum : value;
    end
  endfunction

  // Saturating event counter with clear on write
  `include "xt_sat_count.vh"

endmodule
