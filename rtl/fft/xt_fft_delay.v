// Transform engine delay line
module xt_fft_delay #(
    parameter FLOP_BITS = 4096,
    parameter DEPTH     = 4,
    parameter WIDTH     = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] s_data,
    output wire [WIDTH-1:0] m_data,
    output wire             m_filled
);

  localparam BITS = DEPTH * WIDTH;
  localparam COUNT_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [COUNT_W-1:0] COUNT_LAST = {COUNT_W{1'b1}};

  reg [COUNT_W-1:0] count_reg;
  reg               filled_reg;

  // Count cycles since reset
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg  <= {COUNT_W{1'b0}};
      filled_reg <= 1'b0;
    end else begin
      count_reg <= count_reg + 1'b1;
      if (count_reg == COUNT_LAST) filled_reg <= 1'b1;
    end
  end

  assign m_filled = filled_reg;

  generate
    if (BITS > FLOP_BITS) begin : g_ram
      localparam PAIRS = DEPTH / 2;
      localparam PAIR_W = $clog2(PAIRS);
      // Round the depth up to a whole macro, because the wrapper slices a
      // full macro address from its address port.
      localparam RAM_DEPTH = (PAIRS <= 256) ? 256 : (PAIRS < 2048) ? 2048 : PAIRS;
      localparam RAM_AW = $clog2(RAM_DEPTH);

      // The RAM takes two points per access, so a single port serves one
      // write and one read every two cycles. Writes go on odd counts and
      // reads on even counts, and the read runs one pair ahead of the write.
      wire               write_phase = count_reg[0];
      wire [ PAIR_W-1:0] pair = count_reg[COUNT_W-1:1];
      wire [ PAIR_W-1:0] pair_addr = write_phase ? pair : pair + 1'b1;
      wire [ RAM_AW-1:0] addr = {{(RAM_AW - PAIR_W) {1'b0}}, pair_addr};
      wire [2*WIDTH-1:0] rdata;
      reg  [  WIDTH-1:0] stage_reg;
      reg  [  WIDTH-1:0] hold_reg;
      reg  [  WIDTH-1:0] out_reg;

      xt_ram_sp #(
          .DEPTH(RAM_DEPTH),
          .WIDTH(2 * WIDTH)
      ) u_ram (
          .clk(clk),
          .en(1'b1),
          .we(write_phase),
          .addr(addr),
          .wdata({s_data, stage_reg}),
          .rdata(rdata)
      );

      // Stage the write pair and split the read pair
      always @(posedge clk) begin
        stage_reg <= s_data;
        if (write_phase) hold_reg <= rdata[2*WIDTH-1:WIDTH];
        out_reg <= write_phase ? rdata[WIDTH-1:0] : hold_reg;
      end

      assign m_data = out_reg;
    end else begin : g_shift
      reg [WIDTH-1:0] line_reg[0:DEPTH-1];
      integer i;

      // Shift every cycle
      always @(posedge clk) begin
        line_reg[0] <= s_data;
        for (i = 1; i < DEPTH; i = i + 1) begin
          line_reg[i] <= line_reg[i-1];
        end
      end

      assign m_data = line_reg[DEPTH-1];
    end
  endgenerate

endmodule
