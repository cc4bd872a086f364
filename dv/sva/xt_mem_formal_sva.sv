// Shared memory ownership and read return checker
`include "xt_defs.vh"

module xt_mem_formal_sva (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [           `XT_MEM_CHANNELS-1:0] ch_req,
    input logic [           `XT_MEM_CHANNELS-1:0] ch_we,
    input logic [`XT_MEM_CHANNELS*`XT_MEM_AW-1:0] ch_addr,
    input logic [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_wdata,
    input logic [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_rdata,
    input logic [       `XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input logic [                            5:0] err_pulse,
    input logic [                  `XT_BANKS-1:0] bank_en,
    input logic [                  `XT_BANKS-1:0] bank_we,
    input logic [      `XT_BANKS*`XT_BANK_AW-1:0] bank_row,
    input logic [       `XT_BANKS*`XT_WORD_W-1:0] bank_wdata,
    input logic [       `XT_BANKS*`XT_WORD_W-1:0] bank_rdata
);

  localparam int CH = `XT_MEM_CHANNELS;
  localparam int BANKS = `XT_BANKS;
  localparam int LANE_BANKS = `XT_LANE_BANKS;
  localparam int AW = `XT_MEM_AW;
  localparam int DW = `XT_WORD_W;
  localparam int RW = `XT_BANK_AW;
  localparam int PW = `XT_PORT_W;
  localparam int BW = `XT_BANK_IDX_W;

  // Select one group of assertions for a proof, or all of them
`ifdef XT_MEM_FORMAL_GROUP
  localparam int GROUP = `XT_MEM_FORMAL_GROUP;
`else
  localparam int GROUP = 0;
`endif
`ifdef XT_MEM_FORMAL_BANK
  localparam int ONLY_BANK = `XT_MEM_FORMAL_BANK;
`else
  localparam int ONLY_BANK = -1;
`endif
`ifdef XT_MEM_FORMAL_CHANNEL
  localparam int ONLY_CHANNEL = `XT_MEM_FORMAL_CHANNEL;
`else
  localparam int ONLY_CHANNEL = -1;
`endif

  function automatic logic [PW-1:0] port_of(input int channel);
    if (channel == `XT_CH_INGRESS) return `XT_PORT_INGRESS;
    if (channel < `XT_CH_ENGINE0) return `XT_PORT_WIPE;
    if (channel < `XT_CH_PRODUCT0) return `XT_PORT_ENGINE;
    if (channel < `XT_CH_TRACKER) return `XT_PORT_PRODUCT;
    return `XT_PORT_TRACKER;
  endfunction

  // Decode the bank of every request
  logic [CH-1:0] has_bank;
  logic [BW-1:0] bank_of  [CH];

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      has_bank[c] = ch_addr[c*AW+RW+:4] < 4'(LANE_BANKS);
      bank_of[c]  = ch_addr[c*AW+AW-1] ? BW'(LANE_BANKS) + BW'(ch_addr[c*AW+RW+:4]) :
          BW'(ch_addr[c*AW+RW+:4]);
    end
  end

  // Serve the lowest channel of the owner port at each bank
  logic [BANKS-1:0] want_en;
  logic [BANKS-1:0] want_we;
  logic [RW-1:0] want_row[BANKS];
  logic [DW-1:0] want_data[BANKS];
  logic [CH-1:0] want_served;
  logic [5:0] want_err;

  always_comb begin
    want_served = '0;
    for (int b = 0; b < BANKS; b++) begin
      want_en[b]   = 1'b0;
      want_we[b]   = 1'b0;
      want_row[b]  = '0;
      want_data[b] = '0;
      for (int c = CH - 1; c >= 0; c--) begin
        if (rst_n && ch_req[c] && has_bank[c] && bank_of[c] == BW'(b) &&
            bank_owner[b*PW+:PW] == port_of(
                c
            )) begin
          want_en[b]   = 1'b1;
          want_we[b]   = ch_we[c];
          want_row[b]  = ch_addr[c*AW+:RW];
          want_data[b] = ch_wdata[c*DW+:DW];
        end
      end
      for (int c = 0; c < CH; c++) begin
        if (rst_n && ch_req[c] && has_bank[c] && bank_of[c] == BW'(b) &&
            bank_owner[b*PW+:PW] == port_of(
                c
            )) begin
          want_served[c] = 1'b1;
          break;
        end
      end
    end
    want_err = '0;
    for (int c = 0; c < CH; c++) begin
      if (rst_n && ch_req[c] && !want_served[c]) want_err[port_of(c)] = 1'b1;
    end
  end

  // Delay the expected access to the bank cycle
  logic [BANKS-1:0] en_d1_reg;
  logic [BANKS-1:0] en_d2_reg;
  logic [BANKS-1:0] we_d1_reg;
  logic [BANKS-1:0] we_d2_reg;
  logic [BANKS-1:0][RW-1:0] row_d1_reg;
  logic [BANKS-1:0][RW-1:0] row_d2_reg;
  logic [BANKS-1:0][DW-1:0] data_d1_reg;
  logic [BANKS-1:0][DW-1:0] data_d2_reg;
  logic [5:0] err_d1_reg;
  logic [5:0] err_d2_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_d1_reg  <= '0;
      en_d2_reg  <= '0;
      err_d1_reg <= '0;
      err_d2_reg <= '0;
    end else begin
      en_d1_reg  <= want_en;
      en_d2_reg  <= en_d1_reg;
      err_d1_reg <= want_err;
      err_d2_reg <= err_d1_reg;
    end
    we_d1_reg <= want_we;
    we_d2_reg <= we_d1_reg;
    for (int b = 0; b < BANKS; b++) begin
      row_d1_reg[b]  <= want_row[b];
      row_d2_reg[b]  <= row_d1_reg[b];
      data_d1_reg[b] <= want_data[b];
      data_d2_reg[b] <= data_d1_reg[b];
    end
  end

  // Delay each served read to its return cycle
  logic [CH-1:0] read_d1_reg;
  logic [CH-1:0] read_d2_reg;
  logic [CH-1:0] read_d3_reg;
  logic [CH-1:0][BW-1:0] bank_d1_reg;
  logic [CH-1:0][BW-1:0] bank_d2_reg;
  logic [CH-1:0][BW-1:0] bank_d3_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_d1_reg <= '0;
      read_d2_reg <= '0;
      read_d3_reg <= '0;
    end else begin
      read_d1_reg <= want_served & ~ch_we;
      read_d2_reg <= read_d1_reg;
      read_d3_reg <= read_d2_reg;
    end
    for (int c = 0; c < CH; c++) begin
      bank_d1_reg[c] <= bank_of[c];
      bank_d2_reg[c] <= bank_d1_reg[c];
      bank_d3_reg[c] <= bank_d2_reg[c];
    end
  end

  // Select the bank data that each served read returns
  logic [CH-1:0][DW-1:0] want_rdata;

  always_comb begin
    for (int c = 0; c < CH; c++) begin
      want_rdata[c] = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (read_d3_reg[c] && bank_d3_reg[c] == BW'(b)) want_rdata[c] = bank_rdata[b*DW+:DW];
      end
    end
  end

  genvar bank;
  genvar channel;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      if ((GROUP == 0 || GROUP == 1) && (ONLY_BANK < 0 || ONLY_BANK == bank)) begin : g_access
        // Access only for the owner's lowest channel, with its row and data
        a_bank_access :
        assert property (@(posedge clk) !rst_n || (bank_en[bank] == en_d2_reg[bank]));
        a_bank_write :
        assert property (@(posedge clk) !rst_n || !en_d2_reg[bank] || (bank_we[bank] == we_d2_reg[bank] &&
                       bank_row[bank*RW+:RW] == row_d2_reg[bank]));
        a_bank_data :
        assert property (@(posedge clk) !rst_n || !en_d2_reg[bank] || !we_d2_reg[bank] ||
                       bank_wdata[bank*DW+:DW] == data_d2_reg[bank]);
      end
    end

    for (channel = 0; channel < CH; channel = channel + 1) begin : g_channel
      if ((GROUP == 0 || GROUP == 2) && (ONLY_CHANNEL < 0 || ONLY_CHANNEL == channel)) begin : g_read
        // Return bank data for a served read and zero otherwise
        a_read_return :
        assert property (@(posedge clk) !rst_n || ch_rdata[channel*DW+:DW] === want_rdata[channel]);
      end
    end

    // Pulse the port of every blocked access
    if (GROUP == 0 || GROUP == 3) begin : g_error
      a_err_pulse :
      assert property (@(posedge clk) !rst_n || err_pulse == err_d2_reg);
    end
  endgenerate

endmodule

bind xt_mem xt_mem_formal_sva u_formal_sva (.*);
