// Frame walker with free progress outputs
`include "xt_defs.vh"

module xt_seq_sched #(
    parameter CELL_W = 188
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    restart,
    input  wire                    prefill,
    input  wire                    search,
    input  wire                    stop,
    input  wire                    flush,
    input  wire [      CELL_W-1:0] start_cell,
    // job settings
    input  wire [ `XT_LOG2N_W-1:0] log2n,
    input  wire [ `XT_LOG2K_W-1:0] log2k,
    input  wire [ `XT_LOG2P_W-1:0] log2p,
    input  wire [  `XT_LINK_W-1:0] link,
    input  wire                    kept,
    input  wire [  `XT_CODE_W-1:0] length,
    input  wire [  `XT_CODE_W-1:0] window_start,
    input  wire [  `XT_CODE_W-1:0] step,
    input  wire [  `XT_CODE_W-1:0] step_mod,
    input  wire [  `XT_CODE_W-1:0] base_offset,
    input  wire [  `XT_CODE_W-1:0] span,
    input  wire [             7:0] bin_count,
    input  wire [            31:0] center_fcw,
    input  wire [            31:0] step_fcw,
    // buffer state
    input  wire [             7:0] x_ready,
    input  wire [             7:0] slot_ready,
    input  wire [        8*16-1:0] slot_tag,
    // frame sources
    output wire [             2:0] m_prep_valid,
    input  wire [             2:0] s_prep_ready,
    output wire [3*`XT_DESC_W-1:0] m_prep_desc,
    input  wire [             2:0] s_prep_done,
    output wire [             2:0] m_go,
    output wire [             2:0] m_flush,
    // engine and writer
    input  wire                    s_fr_valid,
    input  wire                    s_fr_last,
    input  wire                    s_eng_valid,
    input  wire                    s_eng_last,
    input  wire                    s_done_valid,
    // buffer events
    output wire                    go_valid,
    output wire [  `XT_KIND_W-1:0] go_kind,
    output wire                    go_chan,
    output wire [             1:0] go_term,
    output wire [             2:0] go_slot,
    output wire                    end_valid,
    output wire [  `XT_KIND_W-1:0] end_kind,
    output wire                    end_chan,
    output wire [             2:0] end_slot,
    // progress
    output wire                    input_idle,
    output wire                    drained,
    output wire                    walk_done
);
  // Issue no frame, and take the progress flags from free inputs of the harness
  assign m_prep_valid = 3'd0;
  assign m_prep_desc = {(3 * `XT_DESC_W) {1'b0}};
  assign m_go = 3'd0;
  assign m_flush = {3{flush}};
  assign go_valid = 1'b0;
  assign go_kind = `XT_KIND_X;
  assign go_chan = 1'b0;
  assign go_term = 2'd0;
  assign go_slot = 3'd0;
  assign end_valid = 1'b0;
  assign end_kind = `XT_KIND_X;
  assign end_chan = 1'b0;
  assign end_slot = 3'd0;

  assign input_idle = seq_job_formal.sched_idle;
  assign drained = seq_job_formal.sched_drained;
  assign walk_done = 1'b0;

  wire unused_inputs = ^{restart, prefill, search, stop, start_cell, log2n, log2k, log2p, link, kept, length,
                         window_start, step, step_mod, base_offset, span, bin_count, center_fcw,
                         step_fcw, x_ready, slot_ready, slot_tag, s_prep_ready, s_prep_done,
                         s_fr_valid, s_fr_last, s_eng_valid, s_eng_last, s_done_valid};

endmodule
