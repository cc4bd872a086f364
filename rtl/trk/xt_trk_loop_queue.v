// Loop dump queue
`include "xt_defs.vh"

module xt_trk_loop_queue #(
    parameter LINKS  = `XT_LINKS,
    parameter LINK_W = `XT_LINK_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // dumps of both lanes
    input  wire [             1:0] s_dump_valid,
    output wire [             1:0] s_dump_ready,
    input  wire [2*`XT_DUMP_W-1:0] s_dump,
    output wire [       LINKS-1:0] pending,
    // head to the processor
    output wire                    m_valid,
    output wire                    m_lane,
    output wire [  `XT_DUMP_W-1:0] m_dump,
    input  wire                    take,
    input  wire                    done
);

  localparam LANES = 2;
  localparam DUMP_W = `XT_DUMP_W;
  localparam COUNT_W = 2;
  localparam LANE_LIVE = 0;
  localparam LANE_HANDOFF = 1;

  reg serving_reg;
  reg serve_lane_reg;
  wire [LANES-1:0] lane_empty;
  wire [LANES*DUMP_W-1:0] lane_head;
  wire [LANES*LINKS-1:0] lane_links;

  // Keep each lane in arrival order
  // An entry shifts toward the head only when the head is written back, so the dump in process
  // stays put for the processor.
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam DEPTH = (lane == LANE_LIVE) ? `XT_TRK_LIVE_ENTRIES : `XT_TRK_HO_ENTRIES;

      reg [DUMP_W-1:0] entry_reg[0:DEPTH-1];
      reg [COUNT_W-1:0] count_reg;

      wire [DUMP_W-1:0] dump_in = s_dump[lane*DUMP_W+:DUMP_W];
      wire ready = (count_reg < DEPTH);
      wire push = s_dump_valid[lane] && ready;
      wire pop = done && serving_reg && (serve_lane_reg == lane);
      wire [COUNT_W-1:0] place = count_reg - {{(COUNT_W - 1) {1'b0}}, pop};

      always @(posedge clk) begin
        if (!rst_n) count_reg <= {COUNT_W{1'b0}};
        else count_reg <= place + {{(COUNT_W - 1) {1'b0}}, push};
      end

      genvar index;
      for (index = 0; index < DEPTH; index = index + 1) begin : g_entry
        localparam [COUNT_W-1:0] PLACE = index;
        wire load = push && (place == PLACE);

        if (index + 1 < DEPTH) begin : g_shift
          always @(posedge clk) begin
            if (load) entry_reg[index] <= dump_in;
            else if (pop) entry_reg[index] <= entry_reg[index+1];
          end
        end else begin : g_tail
          always @(posedge clk) begin
            if (load) entry_reg[index] <= dump_in;
          end
        end
      end

      // Mark the links of the held dumps
      reg [LINKS-1:0] links;
      reg [`XT_LINK_W-1:0] link_field;
      integer j;
      always @(*) begin
        links = {LINKS{1'b0}};
        for (j = 0; j < DEPTH; j = j + 1) begin
          link_field = entry_reg[j][`XT_DUMP_LINK];
          if (j[COUNT_W-1:0] < count_reg) links[link_field[LINK_W-1:0]] = 1'b1;
        end
        link_field = dump_in[`XT_DUMP_LINK];
        if (s_dump_valid[lane]) links[link_field[LINK_W-1:0]] = 1'b1;
      end

      assign s_dump_ready[lane] = ready;
      assign lane_empty[lane] = (count_reg == {COUNT_W{1'b0}});
      assign lane_head[lane*DUMP_W+:DUMP_W] = entry_reg[0];
      assign lane_links[lane*LINKS+:LINKS] = links;
    end
  endgenerate

  // Serve the live lane first
  wire offer_lane = lane_empty[LANE_LIVE] ? LANE_HANDOFF[0] : LANE_LIVE[0];
  wire head_lane = serving_reg ? serve_lane_reg : offer_lane;

  always @(posedge clk) begin
    if (!rst_n) begin
      serving_reg <= 1'b0;
      serve_lane_reg <= LANE_LIVE[0];
    end else if (take && !serving_reg) begin
      serving_reg <= 1'b1;
      serve_lane_reg <= offer_lane;
    end else if (done) begin
      serving_reg <= 1'b0;
    end
  end

  assign m_valid = !serving_reg && !(&lane_empty);
  assign m_lane = head_lane;
  assign m_dump = head_lane ? lane_head[LANE_HANDOFF*DUMP_W+:DUMP_W] :
      lane_head[LANE_LIVE*DUMP_W+:DUMP_W];
  assign pending = lane_links[LANE_LIVE*LINKS+:LINKS] | lane_links[LANE_HANDOFF*LINKS+:LINKS];

endmodule
