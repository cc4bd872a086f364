// Shared memory crossbar and ownership check
`include "xt_defs.vh"

module xt_mem_xbar (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Client channels
    input  wire [           `XT_MEM_CHANNELS-1:0] ch_req,
    input  wire [           `XT_MEM_CHANNELS-1:0] ch_we,
    input  wire [`XT_MEM_CHANNELS*`XT_MEM_AW-1:0] ch_addr,
    input  wire [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_wdata,
    input  wire [       `XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    // Bank requests
    output reg  [                  `XT_BANKS-1:0] bank_en,
    output reg  [                  `XT_BANKS-1:0] bank_we,
    output reg  [      `XT_BANKS*`XT_BANK_AW-1:0] bank_row,
    output reg  [       `XT_BANKS*`XT_WORD_W-1:0] bank_wdata,
    // Read return select, one-hot over banks per channel
    output reg  [ `XT_MEM_CHANNELS*`XT_BANKS-1:0] read_sel,
    output reg  [                            5:0] err_pulse
);

  localparam CH = `XT_MEM_CHANNELS;
  localparam BANKS = `XT_BANKS;
  localparam LANE_BANKS = `XT_LANE_BANKS;
  localparam AW = `XT_MEM_AW;
  localparam RW = `XT_BANK_AW;
  localparam DW = `XT_WORD_W;
  localparam PW = `XT_PORT_W;
  localparam PORTS = 6;

  // Port code of each channel
  function automatic [PW-1:0] channel_port(input integer channel);
    begin
      if (channel == `XT_CH_INGRESS) channel_port = `XT_PORT_INGRESS;
      else if (channel < `XT_CH_ENGINE0) channel_port = `XT_PORT_WIPE;
      else if (channel < `XT_CH_PRODUCT0) channel_port = `XT_PORT_ENGINE;
      else if (channel < `XT_CH_TRACKER) channel_port = `XT_PORT_PRODUCT;
      else channel_port = `XT_PORT_TRACKER;
    end
  endfunction

  integer c;
  integer b;

  // Decode the bank of every request
  reg [BANKS-1:0] hit_next[0:CH-1];
  genvar channel;
  genvar bank;

  generate
    for (channel = 0; channel < CH; channel = channel + 1) begin : g_decode
      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        localparam LANE = (bank >= LANE_BANKS) ? 1'b1 : 1'b0;
        localparam POSITION = bank % LANE_BANKS;
        always @(*) begin
          hit_next[channel][bank] = ch_req[channel] && (ch_addr[channel*AW+AW-1] == LANE) &&
              ({28'd0, ch_addr[channel*AW+RW+:4]} == POSITION);
        end
      end
    end
  endgenerate

  // Decode stage
  reg [   CH-1:0] req_reg;
  reg [   CH-1:0] we_reg;
  reg [BANKS-1:0] hit_reg  [   0:CH-1];
  reg [   RW-1:0] row_reg  [   0:CH-1];
  reg [   DW-1:0] wdata_reg[   0:CH-1];
  reg [   PW-1:0] owner_reg[0:BANKS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_reg <= {CH{1'b0}};
      for (c = 0; c < CH; c = c + 1) hit_reg[c] <= {BANKS{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) owner_reg[b] <= `XT_PORT_NONE;
    end else begin
      req_reg <= ch_req;
      for (c = 0; c < CH; c = c + 1) hit_reg[c] <= hit_next[c];
      for (b = 0; b < BANKS; b = b + 1) owner_reg[b] <= bank_owner[b*PW+:PW];
    end
  end

  always @(posedge clk) begin
    we_reg <= ch_we;
    for (c = 0; c < CH; c = c + 1) begin
      row_reg[c]   <= ch_addr[c*AW+:RW];
      wdata_reg[c] <= ch_wdata[c*DW+:DW];
    end
  end

  // Serve the lowest channel of the owner port at each bank
  reg [   CH-1:0] grant     [0:BANKS-1];
  reg             found;
  reg [BANKS-1:0] en_next;
  reg [BANKS-1:0] we_next;
  reg [   RW-1:0] row_next  [0:BANKS-1];
  reg [   DW-1:0] wdata_next[0:BANKS-1];
  reg [   CH-1:0] served;
  reg [BANKS-1:0] read_next [   0:CH-1];
  reg [PORTS-1:0] err_next;

  always @(*) begin
    served = {CH{1'b0}};
    for (b = 0; b < BANKS; b = b + 1) begin
      found = 1'b0;
      for (c = 0; c < CH; c = c + 1) begin
        grant[b][c] = hit_reg[c][b] && (owner_reg[b] == channel_port(c)) && !found;
        found = found || grant[b][c];
      end
      en_next[b] = found;
      we_next[b] = 1'b0;
      row_next[b] = {RW{1'b0}};
      wdata_next[b] = {DW{1'b0}};
      for (c = 0; c < CH; c = c + 1) begin
        we_next[b] = we_next[b] | (grant[b][c] & we_reg[c]);
        row_next[b] = row_next[b] | ({RW{grant[b][c]}} & row_reg[c]);
        wdata_next[b] = wdata_next[b] | ({DW{grant[b][c]}} & wdata_reg[c]);
        served[c] = served[c] | grant[b][c];
        read_next[c][b] = grant[b][c] && !we_reg[c];
      end
    end

    // Report blocked accesses per port
    err_next = {PORTS{1'b0}};
    for (c = 0; c < CH; c = c + 1) begin
      if (req_reg[c] && !served[c]) err_next[channel_port(c)] = 1'b1;
    end
  end

  // Bank request stage
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_en   <= {BANKS{1'b0}};
      read_sel  <= {CH * BANKS{1'b0}};
      err_pulse <= {PORTS{1'b0}};
    end else begin
      bank_en <= en_next;
      for (c = 0; c < CH; c = c + 1) read_sel[c*BANKS+:BANKS] <= read_next[c];
      err_pulse <= err_next;
    end
  end

  always @(posedge clk) begin
    bank_we <= we_next;
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_row[b*RW+:RW]   <= row_next[b];
      bank_wdata[b*DW+:DW] <= wdata_next[b];
    end
  end

endmodule
