// Engine output writer
`include "xt_defs.vh"

module xt_specwr (
    input wire clk,
    input wire rst_n,
    input wire flush,

    input wire                      s_eng_valid,
    input wire                      s_eng_first,
    input wire                      s_eng_last,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data0,
    input wire [ `XT_FR_DATA_W-1:0] s_eng_data1,
    input wire [`XT_FR_INDEX_W-1:0] s_eng_index,
    input wire [    `XT_DESC_W-1:0] s_eng_desc,

    output wire [             1:0] m_mem_req,
    output wire [             1:0] m_mem_we,
    output wire [2*`XT_MEM_AW-1:0] m_mem_addr,
    output wire [2*`XT_WORD_W-1:0] m_mem_wdata,

    output wire                  m_done_valid,
    output wire [`XT_DESC_W-1:0] m_done_desc
);

  localparam LANE_AW = `XT_LANE_AW;

  reg frame_write_reg;
  reg [`XT_DESC_W-1:0] frame_desc_reg;
  reg write_reg;
  reg [LANE_AW-1:0] addr_reg;
  reg [`XT_WORD_W-1:0] data0_reg;
  reg [`XT_WORD_W-1:0] data1_reg;
  reg last_write_reg;
  reg done_reg;
  reg [`XT_DESC_W-1:0] done_desc_reg;

  // Take the kind and base with the first beat
  wire [`XT_KIND_W-1:0] first_kind = s_eng_desc[`XT_DESC_KIND];
  wire first_write = (first_kind == `XT_KIND_X) || (first_kind == `XT_KIND_H) ||
      (first_kind == `XT_KIND_E);
  wire beat_write = s_eng_valid && (s_eng_first ? first_write : frame_write_reg) && !flush;
  wire [LANE_AW-1:0] beat_base = s_eng_first ? s_eng_desc[`XT_DESC_WBASE] :
      frame_desc_reg[`XT_DESC_WBASE];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      frame_write_reg <= 1'b0;
    end else if (s_eng_valid && s_eng_first) begin
      frame_write_reg <= first_write && !s_eng_last;
    end else if (s_eng_valid && s_eng_last) begin
      frame_write_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_eng_valid && s_eng_first) frame_desc_reg <= s_eng_desc;
    if (beat_write && s_eng_last) done_desc_reg <= s_eng_first ? s_eng_desc : frame_desc_reg;
  end

  // Register the writes
  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
      last_write_reg <= 1'b0;
      done_reg <= 1'b0;
    end else begin
      write_reg <= beat_write;
      last_write_reg <= beat_write && s_eng_last;
      done_reg <= last_write_reg && !flush;
    end
  end

  always @(posedge clk) begin
    addr_reg  <= beat_base + {{(LANE_AW - `XT_FR_INDEX_W) {1'b0}}, s_eng_index};
    data0_reg <= s_eng_data0;
    data1_reg <= s_eng_data1;
  end

  assign m_mem_req = {write_reg, write_reg};
  assign m_mem_we = {write_reg, write_reg};
  assign m_mem_addr = write_reg ? {1'b1, addr_reg, 1'b0, addr_reg} : {2 * `XT_MEM_AW{1'b0}};
  assign m_mem_wdata = write_reg ? {data1_reg, data0_reg} : {2 * `XT_WORD_W{1'b0}};

  assign m_done_valid = done_reg;
  assign m_done_desc = done_reg ? done_desc_reg : {`XT_DESC_W{1'b0}};

endmodule
