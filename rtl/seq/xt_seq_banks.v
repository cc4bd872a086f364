// Bank map and buffer ownership
`include "xt_defs.vh"

module xt_seq_banks #(
    parameter EXCISE_FRAMES = 12
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [         `XT_LOG2N_W-1:0] log2n,
    input  wire [         `XT_LOG2K_W-1:0] log2k,
    input  wire [         `XT_LOG2P_W-1:0] log2p,
    input  wire                            kept,
    input  wire [                     3:0] slots,
    input  wire [                     1:0] capture_use0,
    input  wire [                     1:0] capture_use1,
    input  wire                            buffers_on,
    input  wire                            clear,
    // excision frame buffers
    input  wire                            excise_on,
    input  wire [       EXCISE_FRAMES-1:0] excise_engine,
    // frame started
    input  wire                            go_valid,
    input  wire [          `XT_KIND_W-1:0] go_kind,
    input  wire                            go_chan,
    input  wire [                     1:0] go_term,
    input  wire [                     2:0] go_slot,
    // frame input finished
    input  wire                            end_valid,
    input  wire [          `XT_KIND_W-1:0] end_kind,
    input  wire                            end_chan,
    input  wire [                     2:0] end_slot,
    // frame written
    input  wire                            s_done_valid,
    input  wire [          `XT_DESC_W-1:0] s_done_desc,
    // buffer state
    output reg  [                     7:0] x_ready,
    output reg  [                     7:0] slot_ready,
    output wire [                8*16-1:0] slot_tag,
    output reg  [`XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    output reg                             banks_free
);

  localparam XBUF = 8;
  localparam SBUF = 8;
  localparam NBUF = XBUF + SBUF;
  localparam LANE_BANKS = `XT_LANE_BANKS;

  localparam USE_INGRESS = 2'd1;
  localparam USE_WIPE = 2'd2;
  localparam USE_TRACKER = 2'd3;

  localparam MAP_NONE = 2'd0;
  localparam MAP_CAPTURE = 2'd1;
  localparam MAP_BUFFER = 2'd2;

  reg [NBUF-1:0] valid_reg;
  reg [NBUF-1:0] pending_reg;
  reg [NBUF-1:0] engine_reg;
  reg [1:0] readers_reg[0:NBUF-1];
  reg [15:0] tag_reg[0:SBUF-1];

  wire wide = (log2n == 4'd13);
  wire folded = (log2p != 2'd0);
  wire [2:0] log2kp = {1'b0, log2k} + {1'b0, log2p};
  wire [3:0] term_mask = (log2kp == 3'd0) ? 4'b0001 : (log2kp == 3'd1) ? 4'b0011 : 4'b1111;

  // Decode the written frame
  wire [`XT_KIND_W-1:0] done_kind = s_done_desc[`XT_DESC_KIND];
  wire [15:0] done_step = s_done_desc[`XT_DESC_STEP];
  wire [1:0] done_window = s_done_desc[`XT_DESC_WINDOW] << log2k;
  wire [1:0] done_term = s_done_desc[`XT_DESC_PHASE] | done_window;
  wire [3:0] done_index = (done_kind == `XT_KIND_H) ?
      (4'd8 + (kept ? {1'b0, done_step[2:0]} : {3'd0, done_step[0]})) :
      {1'b0, s_done_desc[`XT_DESC_CHAN], done_term};
  wire done_frame = s_done_valid && (done_kind != `XT_KIND_Y) && (done_kind != `XT_KIND_E);

  wire [3:0] go_index = (go_kind == `XT_KIND_H) ? (4'd8 + {1'b0, go_slot}) :
      {1'b0, go_chan, go_term};
  wire go_write = go_valid && (go_kind != `XT_KIND_Y);
  wire go_read = go_valid && (go_kind == `XT_KIND_Y);
  wire end_read = end_valid && (end_kind == `XT_KIND_Y);

  // Mark the buffers that a product frame reads
  function automatic reads(input [3:0] index, input chan, input [2:0] slot, input [3:0] mask);
    begin
      if (index < 4'd8) reads = (index[2] == chan) && mask[index[1:0]];
      else reads = (index - 4'd8 == {1'b0, slot});
    end
  endfunction

  integer b;
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      valid_reg   <= {NBUF{1'b0}};
      pending_reg <= {NBUF{1'b0}};
      engine_reg  <= {NBUF{1'b0}};
      x_ready     <= 8'd0;
      slot_ready  <= 8'd0;
      for (b = 0; b < NBUF; b = b + 1) readers_reg[b] <= 2'd0;
      for (b = 0; b < SBUF; b = b + 1) tag_reg[b] <= 16'd0;
    end else begin
      for (b = 0; b < NBUF; b = b + 1) begin
        // Count the readers in flight
        case ({
          go_read && reads(b[3:0], go_chan, go_slot, term_mask),
          end_read && reads(b[3:0], end_chan, end_slot, term_mask)
        })
          2'b10:   readers_reg[b] <= readers_reg[b] + 1'b1;
          2'b01:   readers_reg[b] <= readers_reg[b] - 1'b1;
          default: ;
        endcase

        // Follow the writer
        if (go_write && go_index == b[3:0]) begin
          valid_reg[b]   <= 1'b0;
          pending_reg[b] <= 1'b1;
        end else if (done_frame && done_index == b[3:0]) begin
          valid_reg[b]   <= 1'b1;
          pending_reg[b] <= 1'b0;
        end

        // Hand the banks to the writer once the readers are done
        if (!pending_reg[b]) engine_reg[b] <= 1'b0;
        else if (readers_reg[b] == 2'd0) engine_reg[b] <= 1'b1;
      end
      for (b = 0; b < SBUF; b = b + 1) begin
        if (done_frame && done_index == b[3:0] + 4'd8) tag_reg[b] <= done_step;
      end
      for (b = 0; b < XBUF; b = b + 1)
      x_ready[b] <= valid_reg[b] && !pending_reg[b] && !engine_reg[b];
      for (b = 0; b < SBUF; b = b + 1) begin
        slot_ready[b] <= valid_reg[b+XBUF] && !pending_reg[b+XBUF] && !engine_reg[b+XBUF];
      end
    end
  end

  genvar t;
  generate
    for (t = 0; t < SBUF; t = t + 1) begin : g_tag
      assign slot_tag[t*16+:16] = tag_reg[t];
    end
  endgenerate

  // Map each lane bank to a buffer
  reg [1:0] map_kind[0:LANE_BANKS-1];
  reg [3:0] map_index[0:LANE_BANKS-1];
  reg [2:0] relative;
  reg [3:0] from_top;
  reg [2:0] slot_of;
  reg [3:0] slots_used;
  reg [3:0] above_spectra;
  reg [2:0] position;
  reg [2:0] position_chan;
  reg [1:0] position_term;
  integer m;
  always @(*) begin
    slots_used = kept ? slots : 4'd2;
    for (m = 0; m < LANE_BANKS; m = m + 1) begin
      map_kind[m]   = MAP_NONE;
      map_index[m]  = 4'd0;
      relative      = m[2:0] - 3'd2;
      from_top      = 4'd13 - m[3:0];
      slot_of       = wide ? from_top[3:1] : from_top[2:0];
      above_spectra = m[3:0] - 4'd2;
      position      = wide ? above_spectra[3:1] : above_spectra[2:0];
      position_chan = position >> log2kp;
      position_term = position[1:0] & ~(2'b11 << log2kp);
      if (m <= 1) begin
        map_kind[m] = MAP_CAPTURE;
      end else if (folded) begin
        // Pack the folded spectra from bank 2, then the slots down from the top
        if (m <= 9 && {1'b0, position_chan} < 4'd2) begin
          map_kind[m]  = MAP_BUFFER;
          map_index[m] = {1'b0, position_chan[0], position_term};
        end else if ((wide || from_top < 4'd8) && {1'b0, slot_of} < slots_used) begin
          map_kind[m]  = MAP_BUFFER;
          map_index[m] = 4'd8 + {1'b0, slot_of};
        end
      end else if (m >= 2 && m <= 9 && log2k == 2'd0 && (relative[1:0] == 2'd0 ||
                                                        (wide && relative[1:0] == 2'd1))) begin
        map_kind[m]  = MAP_BUFFER;
        map_index[m] = {1'b0, relative[2], 2'd0};
      end else if (m >= 2 && m <= 9 && log2k == 2'd1 && (!relative[0] || wide)) begin
        map_kind[m]  = MAP_BUFFER;
        map_index[m] = {1'b0, relative[1], 1'b0, relative[2]};
      end else if (m >= 2 && m <= 9 && log2k == 2'd2) begin
        map_kind[m]  = MAP_BUFFER;
        map_index[m] = {1'b0, relative[0], relative[2:1]};
      end else if (m >= 7 && from_top < 4'd14 && {1'b0, slot_of} < slots_used) begin
        map_kind[m]  = MAP_BUFFER;
        map_index[m] = 4'd8 + {1'b0, slot_of};
      end
    end
  end

  // Pick each lane bank's owner
  // Excision frame buffers: 2P + 1 frames per phase
  wire [15:0] engine_pad = engine_reg;
  wire [3:0] phase_frames = folded ? ((log2p == 2'd1) ? 4'd5 : 4'd9) : 4'd3;
  wire [5:0] excise_frames = {2'd0, phase_frames} << log2k;
  wire [15:0] excise_pad = {{(16 - EXCISE_FRAMES) {1'b0}}, excise_engine};
  reg [`XT_PORT_W-1:0] owner[0:LANE_BANKS-1];
  reg [3:0] above_capture;
  reg [3:0] excise_index;
  reg [1:0] capture_use;
  integer o;
  always @(*) begin
    for (o = 0; o < LANE_BANKS; o = o + 1) begin
      owner[o] = `XT_PORT_NONE;
      above_capture = o[3:0] - 4'd2;
      excise_index = wide ? {1'b0, above_capture[3:1]} : above_capture;
      // Channel 1 in lane bank 0, channel 2 in lane bank 1
      capture_use = (o == 0) ? capture_use0 : capture_use1;
      if (map_kind[o] == MAP_CAPTURE) begin
        if (capture_use == USE_INGRESS) owner[o] = `XT_PORT_INGRESS;
        else if (capture_use == USE_WIPE) owner[o] = `XT_PORT_WIPE;
        else if (capture_use == USE_TRACKER) owner[o] = `XT_PORT_TRACKER;
      end else if (excise_on) begin
        if ({2'd0, excise_index} < excise_frames) begin
          owner[o] = excise_pad[excise_index] ? `XT_PORT_ENGINE : `XT_PORT_PRODUCT;
        end
      end else if (map_kind[o] == MAP_BUFFER && buffers_on) begin
        owner[o] = engine_pad[map_index[o]] ? `XT_PORT_ENGINE : `XT_PORT_PRODUCT;
      end
    end
  end

  // Register the bank owners
  integer r;
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_owner <= {(`XT_BANKS * `XT_PORT_W) {1'b0}};
      banks_free <= 1'b0;
    end else begin
      for (r = 0; r < LANE_BANKS; r = r + 1) begin
        bank_owner[r*`XT_PORT_W+:`XT_PORT_W] <= owner[r];
        bank_owner[(r+LANE_BANKS)*`XT_PORT_W+:`XT_PORT_W] <= owner[r];
      end
      banks_free <= (bank_owner == {(`XT_BANKS * `XT_PORT_W) {1'b0}});
    end
  end

  wire unused_desc = ^{s_done_desc[`XT_DESC_TAG], s_done_desc[`XT_DESC_FCW],
                       s_done_desc[`XT_DESC_CODE_BASE], s_done_desc[67:54],
                       s_done_desc[`XT_DESC_WBASE], s_done_desc[`XT_DESC_BIN],
                       s_done_desc[11:5]};

endmodule
