// Sequencer bank map proof harness
`include "xt_defs.vh"

module seq_banks_formal (
    input logic                   clk,
    input logic                   rst_in,
    input logic [`XT_LOG2N_W-1:0] log2n,
    input logic [`XT_LOG2K_W-1:0] log2k,
    input logic [`XT_LOG2P_W-1:0] log2p,
    input logic                   kept,
    input logic [            3:0] slots,
    input logic [            1:0] capture_use0,
    input logic [            1:0] capture_use1,
    input logic                   buffers_on,
    input logic                   clear,
    input logic                   excise_on,
    input logic [           11:0] excise_engine,
    input logic                   go_valid,
    input logic [ `XT_KIND_W-1:0] go_kind,
    input logic                   go_chan,
    input logic [            1:0] go_term,
    input logic [            2:0] go_slot,
    input logic                   end_valid,
    input logic [ `XT_KIND_W-1:0] end_kind,
    input logic                   end_chan,
    input logic [            2:0] end_slot,
    input logic                   s_done_valid,
    input logic [ `XT_DESC_W-1:0] s_done_desc
);

  logic                            rst_n;
  logic [                     7:0] x_ready;
  logic [                     7:0] slot_ready;
  logic [                8*16-1:0] slot_tag;
  logic [`XT_BANKS*`XT_PORT_W-1:0] bank_owner;
  logic                            banks_free;

  // Start in reset, then reset at will
  logic                            init_reg = 1'b1;
  always_ff @(posedge clk) init_reg <= 1'b0;
  assign rst_n = !init_reg && rst_in;

  xt_seq_banks dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2n       (log2n),
      .log2k       (log2k),
      .log2p       (log2p),
      .kept        (kept),
      .slots       (slots),
      .capture_use0(capture_use0),
      .capture_use1(capture_use1),
      .buffers_on  (buffers_on),
      .clear       (clear),
      .excise_on   (excise_on),
      .excise_engine(excise_engine),
      .go_valid    (go_valid),
      .go_kind     (go_kind),
      .go_chan     (go_chan),
      .go_term     (go_term),
      .go_slot     (go_slot),
      .end_valid   (end_valid),
      .end_kind    (end_kind),
      .end_chan    (end_chan),
      .end_slot    (end_slot),
      .s_done_valid(s_done_valid),
      .s_done_desc (s_done_desc),
      .x_ready     (x_ready),
      .slot_ready  (slot_ready),
      .slot_tag    (slot_tag),
      .bank_owner  (bank_owner),
      .banks_free  (banks_free)
  );

  xt_seq_banks_formal_sva u_check (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2n       (log2n),
      .log2k       (log2k),
      .log2p       (log2p),
      .kept        (kept),
      .slots       (slots),
      .capture_use0(capture_use0),
      .capture_use1(capture_use1),
      .buffers_on  (buffers_on),
      .clear       (clear),
      .excise_on   (excise_on),
      .excise_engine(excise_engine),
      .go_valid    (go_valid),
      .go_kind     (go_kind),
      .go_chan     (go_chan),
      .go_term     (go_term),
      .go_slot     (go_slot),
      .end_valid   (end_valid),
      .end_kind    (end_kind),
      .end_chan    (end_chan),
      .end_slot    (end_slot),
      .s_done_valid(s_done_valid),
      .s_done_desc (s_done_desc),
      .x_ready     (x_ready),
      .slot_ready  (slot_ready),
      .slot_tag    (slot_tag),
      .bank_owner  (bank_owner)
  );

  // Keep the step of a written frame to 4 bits, the rest of the tag takes no decision
  m_step_width :
  assume property (@(posedge clk) s_done_desc[`XT_DESC_STEP] < 16'd16);

endmodule
