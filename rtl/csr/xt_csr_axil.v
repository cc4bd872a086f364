// AXI4-Lite register port
module xt_csr_axil #(
    parameter ADDR_W = 12,
    parameter DATA_W = 32,
    parameter WORD_W = ADDR_W - 2
) (
    input  wire                clk,
    input  wire                rst_n,
    input  wire                s_axil_awvalid,
    output wire                s_axil_awready,
    input  wire [  ADDR_W-1:0] s_axil_awaddr,
    input  wire                s_axil_wvalid,
    output wire                s_axil_wready,
    input  wire [  DATA_W-1:0] s_axil_wdata,
    input  wire [DATA_W/8-1:0] s_axil_wstrb,
    output wire                s_axil_bvalid,
    input  wire                s_axil_bready,
    output wire [         1:0] s_axil_bresp,
    input  wire                s_axil_arvalid,
    output wire                s_axil_arready,
    input  wire [  ADDR_W-1:0] s_axil_araddr,
    output wire                s_axil_rvalid,
    input  wire                s_axil_rready,
    output wire [  DATA_W-1:0] s_axil_rdata,
    output wire [         1:0] s_axil_rresp,
    input  wire                hold,
    output wire                reg_wr_en,
    output wire [  WORD_W-1:0] reg_wr_addr,
    output wire [  DATA_W-1:0] reg_wr_data,
    output wire                reg_wr_full,
    input  wire                reg_wr_err,
    output wire                reg_rd_en,
    output wire [  WORD_W-1:0] reg_rd_addr,
    input  wire [  DATA_W-1:0] reg_rd_data,
    input  wire                reg_rd_err
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam STRB_W = DATA_W / 8;

  // Held requests and responses
  reg               aw_full_reg;
  reg               aw_full_next;
  reg  [WORD_W-1:0] aw_addr_reg;
  reg  [WORD_W-1:0] aw_addr_next;
  reg               w_full_reg;
  reg               w_full_next;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [DATA_W-1:0] w_data_next;
  reg  [STRB_W-1:0] w_strb_reg;
  reg  [STRB_W-1:0] w_strb_next;
  reg               ar_full_reg;
  reg               ar_full_next;
  reg  [WORD_W-1:0] ar_addr_reg;
  reg  [WORD_W-1:0] ar_addr_next;
  reg               bvalid_reg;
  reg               bvalid_next;
  reg  [       1:0] bresp_reg;
  reg  [       1:0] bresp_next;
  reg               rvalid_reg;
  reg               rvalid_next;
  reg  [       1:0] rresp_reg;
  reg  [       1:0] rresp_next;
  reg  [DATA_W-1:0] rdata_reg;
  reg  [DATA_W-1:0] rdata_next;

  wire              aw_accept;
  wire              w_accept;
  wire              ar_accept;
  wire              wr_fire;
  wire              rd_fire;

  // Byte lanes below the word are not decoded
  wire [       3:0] unused_byte_addr = {s_axil_awaddr[1:0], s_axil_araddr[1:0]};

  // Accept one request per channel while its response slot is free
  assign s_axil_awready = rst_n && !aw_full_reg && !bvalid_reg && !hold;
  assign s_axil_wready  = rst_n && !w_full_reg && !bvalid_reg && !hold;
  assign s_axil_arready = rst_n && !ar_full_reg && !rvalid_reg && !hold;

  assign aw_accept      = s_axil_awvalid && s_axil_awready;
  assign w_accept       = s_axil_wvalid && s_axil_wready;
  assign ar_accept      = s_axil_arvalid && s_axil_arready;

  // Execute a write before a read that waits in the same cycle
  assign wr_fire        = aw_full_reg && w_full_reg && !hold;
  assign rd_fire        = ar_full_reg && !hold && !wr_fire;

  always @(*) begin
    aw_full_next = aw_full_reg;
    aw_addr_next = aw_addr_reg;
    w_full_next  = w_full_reg;
    w_data_next  = w_data_reg;
    w_strb_next  = w_strb_reg;
    ar_full_next = ar_full_reg;
    ar_addr_next = ar_addr_reg;
    bvalid_next  = bvalid_reg;
    bresp_next   = bresp_reg;
    rvalid_next  = rvalid_reg;
    rresp_next   = rresp_reg;
    rdata_next   = rdata_reg;

    // Capture requests
    if (aw_accept) begin
      aw_full_next = 1'b1;
      aw_addr_next = s_axil_awaddr[ADDR_W-1:2];
    end
    if (w_accept) begin
      w_full_next = 1'b1;
      w_data_next = s_axil_wdata;
      w_strb_next = s_axil_wstrb;
    end
    if (ar_accept) begin
      ar_full_next = 1'b1;
      ar_addr_next = s_axil_araddr[ADDR_W-1:2];
    end

    // Retire responses
    if (s_axil_bready) bvalid_next = 1'b0;
    if (s_axil_rready) rvalid_next = 1'b0;

    // Execute
    if (wr_fire) begin
      aw_full_next = 1'b0;
      w_full_next  = 1'b0;
      bvalid_next  = 1'b1;
      bresp_next   = reg_wr_err ? RESP_SLVERR : RESP_OKAY;
    end
    if (rd_fire) begin
      ar_full_next = 1'b0;
      rvalid_next  = 1'b1;
      rresp_next   = reg_rd_err ? RESP_SLVERR : RESP_OKAY;
      rdata_next   = reg_rd_err ? {DATA_W{1'b0}} : reg_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_full_reg <= 1'b0;
      aw_addr_reg <= {WORD_W{1'b0}};
      w_full_reg  <= 1'b0;
      w_data_reg  <= {DATA_W{1'b0}};
      w_strb_reg  <= {STRB_W{1'b0}};
      ar_full_reg <= 1'b0;
      ar_addr_reg <= {WORD_W{1'b0}};
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
      rvalid_reg  <= 1'b0;
      rresp_reg   <= RESP_OKAY;
      rdata_reg   <= {DATA_W{1'b0}};
    end else begin
      aw_full_reg <= aw_full_next;
      aw_addr_reg <= aw_addr_next;
      w_full_reg  <= w_full_next;
      w_data_reg  <= w_data_next;
      w_strb_reg  <= w_strb_next;
      ar_full_reg <= ar_full_next;
      ar_addr_reg <= ar_addr_next;
      bvalid_reg  <= bvalid_next;
      bresp_reg   <= bresp_next;
      rvalid_reg  <= rvalid_next;
      rresp_reg   <= rresp_next;
      rdata_reg   <= rdata_next;
    end
  end

  // Responses, held low in reset
  assign s_axil_bvalid = bvalid_reg && rst_n;
  assign s_axil_bresp  = bresp_reg;
  assign s_axil_rvalid = rvalid_reg && rst_n;
  assign s_axil_rresp  = rresp_reg;
  assign s_axil_rdata  = rdata_reg;

  // Register access port
  assign reg_wr_en     = wr_fire;
  assign reg_wr_addr   = aw_addr_reg;
  assign reg_wr_data   = w_data_reg;
  assign reg_wr_full   = (w_strb_reg == {STRB_W{1'b1}});
  assign reg_rd_en     = rd_fire;
  assign reg_rd_addr   = ar_addr_reg;

endmodule
