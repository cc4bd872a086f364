// Shared memory proof harness
`include "xt_defs.vh"

module mem_formal (
    input logic                                   clk,
    input logic                                   rst_in,
    input logic [           `XT_MEM_CHANNELS-1:0] ch_req,
    input logic [           `XT_MEM_CHANNELS-1:0] ch_we,
    input logic [`XT_MEM_CHANNELS*`XT_MEM_AW-1:0] ch_addr,
    input logic [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_wdata,
    input logic [       `XT_BANKS*`XT_PORT_W-1:0] bank_owner
);

  logic                                   rst_n;
  logic [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_rdata;
  logic [                            5:0] err_pulse;

  // Start in reset, then reset at will
  logic                                   init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  // Reduce the data and row widths, whose bits take identical paths
  localparam int DATA_BITS = 4;
  localparam int ROW_BITS = 2;
  localparam int CH = `XT_MEM_CHANNELS;
  localparam int AW = `XT_MEM_AW;
  localparam int DW = `XT_WORD_W;
  localparam int RW = `XT_BANK_AW;

  logic [CH*DW-1:0] data_mask;
  logic [CH*AW-1:0] addr_mask;
  always_comb begin
    for (int c = 0; c < CH; c++) begin
      data_mask[c*DW+:DW] = DW'((1 << DATA_BITS) - 1);
      addr_mask[c*AW+:AW] = {5'h1F, RW'((1 << ROW_BITS) - 1)};
    end
  end

  m_data_width :
  assume property (@(posedge clk) (ch_wdata & ~data_mask) == '0);
  m_row_width :
  assume property (@(posedge clk) (ch_addr & ~addr_mask) == '0);

  xt_mem dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .ch_req    (ch_req),
      .ch_we     (ch_we),
      .ch_addr   (ch_addr),
      .ch_wdata  (ch_wdata),
      .ch_rdata  (ch_rdata),
      .bank_owner(bank_owner),
      .err_pulse (err_pulse)
  );

endmodule
