// Top-level testbench interface
interface xt_tb_if (
    input logic clk
);
  logic          rst_n;

  logic          sample_tvalid;
  logic          sample_tready;
  logic   [15:0] sample_tdata;
  logic   [ 3:0] sample_tuser;
  logic          sample_tlast;

  logic          awvalid;
  logic          awready;
  logic   [11:0] awaddr;
  logic   [ 2:0] awprot;
  logic          wvalid;
  logic          wready;
  logic   [31:0] wdata;
  logic   [ 3:0] wstrb;
  logic          bvalid;
  logic          bready;
  logic   [ 1:0] bresp;
  logic          arvalid;
  logic          arready;
  logic   [11:0] araddr;
  logic   [ 2:0] arprot;
  logic          rvalid;
  logic          rready;
  logic   [31:0] rdata;
  logic   [ 1:0] rresp;

  logic          meas_tvalid;
  logic          meas_tready;
  logic   [63:0] meas_tdata;
  logic          meas_tlast;

  logic          time_strobe;
  logic          irq;

  // Count cycles for handshake ordering
  longint        cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;
endinterface
