// Shared memory checker
`include "xt_defs.vh"

module xt_mem_sva (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [           `XT_MEM_CHANNELS-1:0] ch_req,
    input wire [           `XT_MEM_CHANNELS-1:0] ch_we,
    input wire [`XT_MEM_CHANNELS*`XT_MEM_AW-1:0] ch_addr,
    input wire [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_wdata,
    input wire [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_rdata,
    input wire [       `XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input wire [                            5:0] err_pulse,
    input wire [                  `XT_BANKS-1:0] bank_en,
    input wire [                  `XT_BANKS-1:0] bank_we,
    input wire [      `XT_BANKS*`XT_BANK_AW-1:0] bank_row,
    input wire [       `XT_BANKS*`XT_WORD_W-1:0] bank_wdata
);

  localparam CH = `XT_MEM_CHANNELS;
  localparam BANKS = `XT_BANKS;
  localparam AW = `XT_MEM_AW;
  localparam DW = `XT_WORD_W;
  localparam RW = `XT_BANK_AW;
  localparam PW = `XT_PORT_W;

  function automatic [PW-1:0] port_of(input int channel);
    if (channel == `XT_CH_INGRESS) return `XT_PORT_INGRESS;
    if (channel < `XT_CH_ENGINE0) return `XT_PORT_WIPE;
    if (channel < `XT_CH_PRODUCT0) return `XT_PORT_ENGINE;
    if (channel < `XT_CH_TRACKER) return `XT_PORT_PRODUCT;
    return `XT_PORT_TRACKER;
  endfunction

  function automatic int bank_of(input [AW-1:0] address);
    if (address[15:12] >= `XT_LANE_BANKS) return -1;
    return `XT_LANE_BANKS * address[16] + address[15:12];
  endfunction

  // Find the owner's lowest write at each bank
  reg [BANKS-1:0] want_write;
  reg [RW-1:0] want_row[0:BANKS-1];
  reg [DW-1:0] want_data[0:BANKS-1];

  always @(*) begin
    for (int b = 0; b < BANKS; b++) begin
      want_write[b] = 1'b0;
      want_row[b]   = '0;
      want_data[b]  = '0;
      for (int c = CH - 1; c >= 0; c--) begin
        if (ch_req[c] && bank_of(
                ch_addr[c*AW+:AW]
            ) == b && port_of(
                c
            ) == bank_owner[b*PW+:PW]) begin
          want_write[b] = ch_we[c];
          want_row[b]   = ch_addr[c*AW+:RW];
          want_data[b]  = ch_wdata[c*DW+:DW];
        end
      end
    end
  end

  // Delay to the bank access cycle
  reg [BANKS-1:0] want_write_d1;
  reg [BANKS-1:0] want_write_d2;
  reg [RW-1:0] want_row_d1[0:BANKS-1];
  reg [RW-1:0] want_row_d2[0:BANKS-1];
  reg [DW-1:0] want_data_d1[0:BANKS-1];
  reg [DW-1:0] want_data_d2[0:BANKS-1];
  reg [2:0] live;

  always @(posedge clk) begin
    if (!rst_n) begin
      want_write_d1 <= '0;
      want_write_d2 <= '0;
      live <= '0;
    end else begin
      want_write_d1 <= want_write;
      want_write_d2 <= want_write_d1;
      live <= {live[1:0], 1'b1};
    end
    for (int b = 0; b < BANKS; b++) begin
      want_row_d1[b]  <= want_row[b];
      want_row_d2[b]  <= want_row_d1[b];
      want_data_d1[b] <= want_data[b];
      want_data_d2[b] <= want_data_d1[b];
    end
  end

  genvar bank;
  genvar channel;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      // Write only for the owner, two cycles after its request
      a_owner_write :
      assert property (@(posedge clk) disable iff (!rst_n) (bank_en[bank] && bank_we[bank]) |-> want_write_d2[bank] &&
                       bank_row[bank*RW+:RW] == want_row_d2[bank] &&
                       bank_wdata[bank*DW+:DW] == want_data_d2[bank]);
      a_write_kept :
      assert property (@(posedge clk) disable iff (!rst_n) want_write_d2[bank] |-> bank_en[bank] && bank_we[bank]);
    end

    for (channel = 0; channel < CH; channel = channel + 1) begin : g_channel
      // Return read data three cycles after the request only
      a_read_latency :
      assert property (@(posedge clk) disable iff (!rst_n)
                       live[2] && (ch_rdata[channel*DW+:DW] != '0) |->
                       $past(
          ch_req[channel] && !ch_we[channel], 3
      ));
    end
  endgenerate

  // Port code 0 has no channel
  a_no_port0_error :
  assert property (@(posedge clk) disable iff (!rst_n) !err_pulse[0]);

endmodule
