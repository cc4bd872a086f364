// Single-port RAM wrapper
module xt_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  localparam BITS = DEPTH * WIDTH;

  // Macro geometry
  localparam SMALL = (DEPTH <= 1024);
  localparam MACRO_DEPTH = SMALL ? 256 : 2048;
  localparam MACRO_WIDTH = SMALL ? 32 : 39;
  localparam MACRO_AW = SMALL ? 8 : 11;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam PAD_W = COLS * MACRO_WIDTH;

  generate
    if (BITS <= 4096) begin : g_flops
      reg [WIDTH-1:0] mem_reg[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Read and write
      always @(posedge clk) begin
        if (en) begin
          if (we) mem_reg[addr] <= wdata;
          else rdata_reg <= mem_reg[addr];
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [PAD_W-1:0] wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      wire [PAD_W-1:0] row_rdata[0:ROWS-1];
      wire [MACRO_AW-1:0] macro_addr;
      genvar row;
      genvar col;

      // Zero-extend short addresses to the macro's
      if (ADDR_W < MACRO_AW) begin : g_addr_pad
        assign macro_addr = {{(MACRO_AW - ADDR_W) {1'b0}}, addr};
      end else begin : g_addr_cut
        assign macro_addr = addr[MACRO_AW-1:0];
      end

      // Select the row that answers
      if (ROWS > 1) begin : g_row_sel
        reg [ROW_W-1:0] row_sel_reg;

        always @(posedge clk) begin
          if (en && !we) row_sel_reg <= addr[ADDR_W-1:MACRO_AW];
        end
      end

      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        wire row_hit;
        if (ROWS > 1) begin : g_hit
          assign row_hit = (addr[ADDR_W-1:MACRO_AW] == row);
        end else begin : g_all
          assign row_hit = 1'b1;
        end
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          if (SMALL) begin : g_256
            fakeram7_256x32 u_macro (
                .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .addr_in(macro_addr),
                .we_in(we),
                .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk(clk),
                .ce_in(en && row_hit)
            );
          end else begin : g_2048
            fakeram7_2048x39 u_macro (
                .rd_out(row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .addr_in(macro_addr),
                .we_in(we),
                .wd_in(wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .clk(clk),
                .ce_in(en && row_hit)
            );
          end
        end
      end

      if (ROWS > 1) begin : g_row_mux
        assign rdata = row_rdata[g_row_sel.row_sel_reg][WIDTH-1:0];
      end else begin : g_row_wire
        assign rdata = row_rdata[0][WIDTH-1:0];
      end
    end
  endgenerate

endmodule
