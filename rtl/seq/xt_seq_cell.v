// Search cell cursor
`include "xt_defs.vh"

module xt_seq_cell #(
    parameter CELL_W = 188
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  init,
    input  wire                  load,
    input  wire [    CELL_W-1:0] load_cell,
    input  wire                  advance,
    input  wire [`XT_CODE_W-1:0] step,
    input  wire [`XT_CODE_W-1:0] step_mod,
    input  wire [`XT_CODE_W-1:0] base_offset,
    input  wire [`XT_CODE_W-1:0] length,
    input  wire [`XT_CODE_W-1:0] span,
    input  wire [           7:0] bin_count,
    input  wire [          31:0] center_fcw,
    input  wire [          31:0] step_fcw,
    output wire [    CELL_W-1:0] cell_state,
    output wire [           7:0] bin_index,
    output wire [           7:0] bin_value,
    output wire [          31:0] fcw,
    output wire [`XT_CODE_W-1:0] step_index,
    output wire [`XT_CODE_W-1:0] base,
    output reg                   last_step,
    output reg                   last_bin,
    output wire                  busy
);

  reg [7:0] bin_index_reg;
  reg [7:0] bin_value_reg;
  reg [31:0] fcw_reg;
  reg [31:0] fcw_pos_reg;
  reg [31:0] fcw_neg_reg;
  reg [`XT_CODE_W-1:0] step_index_reg;
  reg [`XT_CODE_W-1:0] base_reg;
  reg [`XT_CODE_W:0] accum_reg;
  reg [`XT_CODE_W:0] base_sum_reg;
  reg reduce_reg;
  reg [1:0] busy_reg;

  wire [`XT_CODE_W:0] base_wrap = base_sum_reg - {1'b0, length};
  wire next_positive = bin_value_reg[7] || (bin_value_reg == 8'd0);

  // Step through the cells
  always @(posedge clk) begin
    if (!rst_n) begin
      bin_index_reg <= 8'd0;
      bin_value_reg <= 8'd0;
      fcw_reg <= 32'd0;
      fcw_pos_reg <= 32'd0;
      fcw_neg_reg <= 32'd0;
      step_index_reg <= {`XT_CODE_W{1'b0}};
      base_reg <= {`XT_CODE_W{1'b0}};
      accum_reg <= {(`XT_CODE_W + 1) {1'b0}};
      base_sum_reg <= {(`XT_CODE_W + 1) {1'b0}};
      reduce_reg <= 1'b0;
      busy_reg <= 2'd0;
    end else begin
      reduce_reg <= 1'b0;
      busy_reg   <= {busy_reg[0], 1'b0};
      if (init) begin
        bin_index_reg <= 8'd0;
        bin_value_reg <= 8'd0;
        fcw_reg <= center_fcw;
        fcw_pos_reg <= center_fcw;
        fcw_neg_reg <= center_fcw;
        step_index_reg <= {`XT_CODE_W{1'b0}};
        base_reg <= base_offset;
        accum_reg <= {1'b0, step};
        busy_reg <= 2'b11;
      end else if (load) begin
        {bin_index_reg, bin_value_reg, fcw_reg, fcw_pos_reg, fcw_neg_reg, step_index_reg,
         base_reg, accum_reg} <= load_cell;
        busy_reg <= 2'b11;
      end else if (advance) begin
        busy_reg <= 2'b11;
        if (!last_step) begin
          step_index_reg <= step_index_reg + 1'b1;
          base_sum_reg <= {1'b0, base_reg} + {1'b0, step_mod};
          reduce_reg <= 1'b1;
          accum_reg <= accum_reg + {1'b0, step};
        end else begin
          bin_index_reg <= bin_index_reg + 1'b1;
          step_index_reg <= {`XT_CODE_W{1'b0}};
          base_reg <= base_offset;
          accum_reg <= {1'b0, step};
          if (next_positive) begin
            bin_value_reg <= 8'd1 - bin_value_reg;
            fcw_pos_reg <= fcw_pos_reg + step_fcw;
            fcw_reg <= fcw_pos_reg + step_fcw;
          end else begin
            bin_value_reg <= 8'd0 - bin_value_reg;
            fcw_neg_reg <= fcw_neg_reg - step_fcw;
            fcw_reg <= fcw_neg_reg - step_fcw;
          end
        end
      end else if (reduce_reg) begin
        base_reg <= base_wrap[`XT_CODE_W] ? base_sum_reg[`XT_CODE_W-1:0] :
            base_wrap[`XT_CODE_W-1:0];
      end
    end
  end

  // Flag the last step and bin
  always @(posedge clk) begin
    if (!rst_n) begin
      last_step <= 1'b0;
      last_bin  <= 1'b0;
    end else begin
      last_step <= (accum_reg >= {1'b0, span});
      last_bin  <= (bin_index_reg + 1'b1 == bin_count);
    end
  end

  assign cell_state = {
    bin_index_reg,
    bin_value_reg,
    fcw_reg,
    fcw_pos_reg,
    fcw_neg_reg,
    step_index_reg,
    base_reg,
    accum_reg
  };
  assign bin_index = bin_index_reg;
  assign bin_value = bin_value_reg;
  assign fcw = fcw_reg;
  assign step_index = step_index_reg;
  assign base = base_reg;
  assign busy = (|busy_reg) || reduce_reg;

endmodule
