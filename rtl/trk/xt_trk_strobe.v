// Strobe measurement
`include "xt_defs.vh"

module xt_trk_strobe #(
    parameter [3:0] TAG    = 4'd2,
    parameter       LINKS  = `XT_LINKS,
    parameter       LINK_W = `XT_LINK_W
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire                          time_strobe,
    input  wire [                  47:0] sample_count,
    input  wire [LINKS*`XT_TSTATE_W-1:0] link_state,
    output wire                          ctx_req,
    input  wire                          ctx_gnt,
    output wire [            LINK_W-1:0] ctx_rd_link,
    input  wire [         `XT_CTX_W-1:0] ctx_rd_data,
    output wire                          prop_req_valid,
    input  wire                          prop_req_ready,
    output wire [        `XT_CODE_W-1:0] prop_req_chip,
    output wire [                  31:0] prop_req_frac,
    output wire [    `XT_TRK_RATE_W-1:0] prop_req_rate,
    output wire [                  31:0] prop_req_cphase,
    output wire [                  31:0] prop_req_fcw,
    output wire [                  47:0] prop_req_time,
    output wire [        `XT_CODE_W-1:0] prop_req_length,
    output wire [                  47:0] prop_req_target,
    output wire [                   3:0] prop_req_tag,
    input  wire                          prop_resp_valid,
    input  wire [        `XT_CODE_W-1:0] prop_resp_chip,
    input  wire [                  31:0] prop_resp_frac,
    input  wire [                  31:0] prop_resp_cphase,
    input  wire [                   3:0] prop_resp_tag,
    output wire                          m_rec_valid,
    input  wire                          m_rec_ready,
    output wire [                 255:0] m_rec_data,
    output wire                          overlap_pulse
);

  localparam integer LAST_INDEX = LINKS - 1;
  localparam [LINK_W-1:0] LAST_LINK = LAST_INDEX[LINK_W-1:0];
  localparam [LINK_W-1:0] LINK_ONE = 1;
  localparam REC_W = 256;

  // Phases
  localparam [2:0] PHASE_IDLE = 3'd0;
  localparam [2:0] PHASE_SCAN = 3'd1;
  localparam [2:0] PHASE_READ = 3'd2;
  localparam [2:0] PHASE_LOAD = 3'd3;
  localparam [2:0] PHASE_PROPAGATE = 3'd4;
  localparam [2:0] PHASE_ANSWER = 3'd5;
  localparam [2:0] PHASE_SEND = 3'd6;

  reg [2:0] phase_reg;
  reg [LINK_W-1:0] link_reg;
  reg [47:0] strobe_time_reg;
  reg overlap_reg;
  reg overlap_pulse_reg;

  reg [`XT_CODE_W-1:0] chip_reg;
  reg [31:0] frac_reg;
  reg [`XT_TRK_RATE_W-1:0] rate_reg;
  reg [31:0] cphase_reg;
  reg [31:0] fcw_reg;
  reg [47:0] time_reg;
  reg [`XT_CODE_W-1:0] length_reg;
  reg [`XT_TSTATE_W-1:0] state_reg;
  reg coarse_reg;
  reg carrier_lock_reg;
  reg code_lock_reg;
  reg [15:0] cn0_reg;

  reg m_rec_valid_reg;
  reg [REC_W-1:0] m_rec_data_reg;

  wire busy = phase_reg != PHASE_IDLE;
  wire [`XT_TSTATE_W-1:0] scan_state = link_state[link_reg*`XT_TSTATE_W+:`XT_TSTATE_W];
  wire scan_served = scan_state == `XT_TSTATE_PULL || scan_state == `XT_TSTATE_TRACK;
  wire [`XT_TSTATE_W-1:0] read_state = ctx_rd_data[`XT_CTX_STATE];
  wire read_served = read_state == `XT_TSTATE_PULL || read_state == `XT_TSTATE_TRACK;
  wire [`XT_CODE_CFG_W-1:0] read_cfg = ctx_rd_data[`XT_CTX_CFG];
  wire unused_read = ^{
    read_cfg[`XT_CODE_CFG_W-`XT_CODE_W-1:0],
    ctx_rd_data[`XT_CTX_LOG2K],
    ctx_rd_data[`XT_CTX_KCOUNT],
    ctx_rd_data[`XT_CTX_CCOUNT],
    ctx_rd_data[`XT_CTX_FREQ],
    ctx_rd_data[`XT_CTX_ANGLE],
    ctx_rd_data[`XT_CTX_ANGLE_VALID],
    ctx_rd_data[`XT_CTX_SLOTS],
    ctx_rd_data[`XT_CTX_GATE],
    ctx_rd_data[`XT_CTX_SCHED],
    ctx_rd_data[`XT_CTX_SIG],
    ctx_rd_data[`XT_CTX_DEV],
    ctx_rd_data[`XT_CTX_SIG_VALID],
    ctx_rd_data[`XT_CTX_GEN],
    ctx_rd_data[`XT_CTX_SKIPPED]
  };
  wire answer = prop_resp_valid && prop_resp_tag == TAG;
  wire form = phase_reg == PHASE_ANSWER && answer;
  wire last_link = link_reg == LAST_LINK;

  // Walk the links of one strobe
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= PHASE_IDLE;
      link_reg  <= {LINK_W{1'b0}};
    end else begin
      case (phase_reg)
        PHASE_IDLE:
        if (time_strobe) begin
          phase_reg <= PHASE_SCAN;
          link_reg  <= {LINK_W{1'b0}};
        end
        PHASE_SCAN:
        if (scan_served) phase_reg <= PHASE_READ;
        else if (last_link) phase_reg <= PHASE_IDLE;
        else link_reg <= link_reg + LINK_ONE;
        PHASE_READ: if (ctx_gnt) phase_reg <= PHASE_LOAD;
        PHASE_LOAD:
        if (read_served) phase_reg <= PHASE_PROPAGATE;
        else if (last_link) phase_reg <= PHASE_IDLE;
        else begin
          phase_reg <= PHASE_SCAN;
          link_reg  <= link_reg + LINK_ONE;
        end
        PHASE_PROPAGATE: if (prop_req_ready) phase_reg <= PHASE_ANSWER;
        PHASE_ANSWER: if (answer) phase_reg <= PHASE_SEND;
        PHASE_SEND:
        if (m_rec_ready) begin
          if (last_link) phase_reg <= PHASE_IDLE;
          else begin
            phase_reg <= PHASE_SCAN;
            link_reg  <= link_reg + LINK_ONE;
          end
        end
        default: phase_reg <= PHASE_IDLE;
      endcase
    end
  end

  // Latch the strobe time
  always @(posedge clk) begin
    if (phase_reg == PHASE_IDLE && time_strobe) strobe_time_reg <= sample_count;
  end

  // Flag a strobe that finds the previous one still running
  always @(posedge clk) begin
    if (!rst_n) begin
      overlap_reg       <= 1'b0;
      overlap_pulse_reg <= 1'b0;
    end else begin
      overlap_pulse_reg <= time_strobe && busy;
      if (time_strobe && busy) overlap_reg <= 1'b1;
      else if (form) overlap_reg <= 1'b0;
    end
  end

  // Take the context of the link
  always @(posedge clk) begin
    if (phase_reg == PHASE_LOAD) begin
      chip_reg         <= ctx_rd_data[`XT_CTX_CHIP];
      frac_reg         <= ctx_rd_data[`XT_CTX_FRAC];
      rate_reg         <= ctx_rd_data[`XT_CTX_RATE0];
      cphase_reg       <= ctx_rd_data[`XT_CTX_CPHASE];
      fcw_reg          <= ctx_rd_data[`XT_CTX_PLL_INT];
      time_reg         <= ctx_rd_data[`XT_CTX_TIME];
      length_reg       <= read_cfg[`XT_CODE_LENGTH];
      state_reg        <= read_state;
      coarse_reg       <= ctx_rd_data[`XT_CTX_COARSE];
      carrier_lock_reg <= ctx_rd_data[`XT_CTX_CLOCK];
      code_lock_reg    <= ctx_rd_data[`XT_CTX_KLOCK];
      cn0_reg          <= ctx_rd_data[`XT_CTX_CN0];
    end
  end

  // Form the record
  always @(posedge clk) begin
    if (!rst_n) m_rec_valid_reg <= 1'b0;
    else if (form) m_rec_valid_reg <= 1'b1;
    else if (m_rec_ready) m_rec_valid_reg <= 1'b0;
  end

  // Widen the link to its record field
  reg [`XT_LINK_W-1:0] record_link;

  always @(*) begin
    record_link = {`XT_LINK_W{1'b0}};
    record_link[LINK_W-1:0] = link_reg;
  end

  always @(posedge clk) begin
    if (form) begin
      m_rec_data_reg[63:0] <= {
        `XT_REC_TRK, record_link, state_reg, overlap_reg, coarse_reg, strobe_time_reg
      };
      m_rec_data_reg[127:64] <= {7'd0, prop_resp_chip, prop_resp_frac};
      m_rec_data_reg[191:128] <= {prop_resp_cphase, fcw_reg};
      m_rec_data_reg[255:192] <= {rate_reg, 12'd0, code_lock_reg, carrier_lock_reg, cn0_reg};
    end
  end

  assign ctx_req         = phase_reg == PHASE_READ;
  assign ctx_rd_link     = link_reg;
  assign prop_req_valid  = phase_reg == PHASE_PROPAGATE;
  assign prop_req_chip   = chip_reg;
  assign prop_req_frac   = frac_reg;
  assign prop_req_rate   = rate_reg;
  assign prop_req_cphase = cphase_reg;
  assign prop_req_fcw    = fcw_reg;
  assign prop_req_time   = time_reg;
  assign prop_req_length = length_reg;
  assign prop_req_target = strobe_time_reg;
  assign prop_req_tag    = TAG;
  assign m_rec_valid     = m_rec_valid_reg;
  assign m_rec_data      = m_rec_data_reg;
  assign overlap_pulse   = overlap_pulse_reg;

endmodule
