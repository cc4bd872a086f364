// Shared banked memory
`include "xt_defs.vh"

module xt_mem (
    input  wire                                   clk,
    input  wire                                   rst_n,
    // Client channels
    input  wire [           `XT_MEM_CHANNELS-1:0] ch_req,
    input  wire [           `XT_MEM_CHANNELS-1:0] ch_we,
    input  wire [`XT_MEM_CHANNELS*`XT_MEM_AW-1:0] ch_addr,
    input  wire [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_wdata,
    output reg  [`XT_MEM_CHANNELS*`XT_WORD_W-1:0] ch_rdata,
    // Ownership
    input  wire [       `XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    output wire [                            5:0] err_pulse
);

  localparam CH = `XT_MEM_CHANNELS;
  localparam BANKS = `XT_BANKS;
  localparam RW = `XT_BANK_AW;
  localparam DW = `XT_WORD_W;

  wire [   BANKS-1:0] bank_en;
  wire [   BANKS-1:0] bank_we;
  wire [BANKS*RW-1:0] bank_row;
  wire [BANKS*DW-1:0] bank_wdata;
  wire [BANKS*DW-1:0] bank_rdata;
  wire [CH*BANKS-1:0] read_sel;

  // Crossbar
  xt_mem_xbar u_xbar (
      .clk       (clk),
      .rst_n     (rst_n),
      .ch_req    (ch_req),
      .ch_we     (ch_we),
      .ch_addr   (ch_addr),
      .ch_wdata  (ch_wdata),
      .bank_owner(bank_owner),
      .bank_en   (bank_en),
      .bank_we   (bank_we),
      .bank_row  (bank_row),
      .bank_wdata(bank_wdata),
      .read_sel  (read_sel),
      .err_pulse (err_pulse)
  );

  // Banks
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      xt_ram_sp #(
          .DEPTH(`XT_BANK_DEPTH),
          .WIDTH(DW)
      ) u_ram (
          .clk  (clk),
          .en   (bank_en[bank]),
          .we   (bank_we[bank]),
          .addr (bank_row[bank*RW+:RW]),
          .wdata(bank_wdata[bank*DW+:DW]),
          .rdata(bank_rdata[bank*DW+:DW])
      );
    end
  endgenerate

  // Access stage
  reg [CH*BANKS-1:0] return_reg;

  always @(posedge clk) begin
    if (!rst_n) return_reg <= {CH * BANKS{1'b0}};
    else return_reg <= read_sel;
  end

  // Return read data
  integer c;
  integer b;

  always @(*) begin
    ch_rdata = {CH * DW{1'b0}};
    for (c = 0; c < CH; c = c + 1) begin
      for (b = 0; b < BANKS; b = b + 1) begin
        ch_rdata[c*DW+:DW] = ch_rdata[c*DW+:DW] | ({DW{return_reg[c*BANKS+b]}} & bank_rdata[b*DW+:DW]);
      end
    end
  end

endmodule
