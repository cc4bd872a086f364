// Sequencer event monitor for the job queue tests
`include "xt_defs.vh"

module xt_queue_cells_mon (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            cap_arm,
    input logic [                     2:0] cap_link,
    input logic                            cap_abort,
    input logic                            cap_start,
    input logic [                    47:0] cap_time,
    input logic                            cap_done,
    input logic                            cap_drop,
    input logic [`XT_BANKS*`XT_PORT_W-1:0] bank_owner,
    input logic                            s_cell_valid,
    input logic [                    15:0] s_cell_step,
    input logic [                     7:0] s_cell_bin,
    input logic                            s_cell_candidate,
    input logic                            verify_grant,
    input logic                            verify_abort,
    input logic                            s_vdone_valid,
    input logic                            s_vdone_confirmed,
    input logic                            res_valid,
    input logic [           `XT_RES_W-1:0] res,
    input logic                            job_abort,
    input logic [                     2:0] job_abort_link,
    input logic [                     2:0] m_prep_valid,
    input logic [                     2:0] s_prep_ready
);
  import xt_queue_pkg::*;

  logic arm_prev;
  logic [2:0] armed_link;
  logic [`XT_BANKS*`XT_PORT_W-1:0] owner_prev;

  // Log every event the specification names at the sequencer ports
  always @(posedge clk) begin
    if (!rst_n) begin
      arm_prev <= 1'b0;
    end else begin
      arm_prev <= cap_arm;
      if (cap_arm && !arm_prev) begin
        armed_link <= cap_link;
        // Arming needs every bank owner at none
        log_event(EV_ARM, int'(cap_link), 0, 0, 0, owner_prev == '0);
        if (owner_prev != '0) owner_violations++;
      end
      if (cap_abort) log_event(EV_CAP_ABORT, int'(armed_link), 0);
      if (cap_start) log_event(EV_START, int'(armed_link), longint'(cap_time));
      if (cap_done) log_event(EV_DONE, int'(armed_link), 0);
      if (cap_drop) log_event(EV_DROP, int'(armed_link), 0);
      if (s_cell_valid)
        log_event(EV_CELL, int'(armed_link), 0, int'(s_cell_bin), int'(s_cell_step),
                  s_cell_candidate);
      if (verify_grant) log_event(EV_GRANT, int'(armed_link), 0);
      if (verify_abort) log_event(EV_VERIFY_ABORT, int'(armed_link), 0);
      if (s_vdone_valid) log_event(EV_VDONE, int'(armed_link), 0, 0, 0, s_vdone_confirmed);
      if (res_valid)
        log_event(EV_RESULT, int'(res[`XT_RES_LINK]), longint'(res[`XT_RES_CYCLES]),
                  int'(res[`XT_RES_STATE]));
      if (job_abort) log_event(EV_JOB_ABORT, int'(job_abort_link), 0);
      // Descriptor offered to the product unit and not taken in this cycle
      if (m_prep_valid[2] && !s_prep_ready[2]) log_event(EV_PREP_PENDING, int'(armed_link), 0);
    end
    owner_prev <= bank_owner;
  end

endmodule
