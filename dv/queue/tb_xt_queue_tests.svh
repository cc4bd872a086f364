// Job queue test scenarios, included in tb_xt_queue

// Eight links queued at once complete in round-robin order
task automatic test_eight_links();
  bit [31:0] data;
  int order[8];
  int remaining = 8'hFF;
  env.write(REG_IRQ_ENABLE, 32'h8F);
  for (int j = 0; j < 8; j++) submit_job(j);
  for (int r = 0; r < 8; r++) order[r] = int'(field($sformatf("order_%0d", r)));
  if (perturb == "order") begin
    int first = order[0];
    for (int r = 0; r < 7; r++) order[r] = order[r+1];
    order[7] = first;
  end
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[7:0], 8'hFF, "STATUS shows eight queued links");
  for (int link = 0; link < 8; link++) begin
    env.read(REG_RES_BASE + 12'(link * 32), data);
    env.sb.check_eq(data[2:0], 1, $sformatf("RES_STATE of link %0d queued before any slot", link));
  end
  $display(
      "[cycle %0d] eight jobs queued, expected completion order %0d %0d %0d %0d %0d %0d %0d %0d",
      vif.cycle, order[0], order[1], order[2], order[3], order[4], order[5], order[6], order[7]);
  feed_to(stream.size());
  for (int r = 0; r < 8; r++) begin
    int link, job;
    wait_records(r + 1, 200000, $sformatf("record %0d of eight", r));
    link = env.records.records[r][0][55:53];
    job  = job_of_link(order[r]);
    env.sb.check_eq(link, order[r], $sformatf(
                    "record %0d from the next link in round-robin order", r));
    check_record(job, env.records.records[r], int'(expected[job][0].state), $sformatf(
                 "job %0d (record %0d)", job, r));
    remaining &= ~(1 << link);
    env.read(REG_STATUS, data);
    env.sb.check_eq(data[7:0], remaining, $sformatf("STATUS after record %0d", r));
  end
  check_captures(1);
  env.sb.check_eq(count_events(EV_ARM), 8, "eight armings");
  check_clean_end(0);
endtask

// A pass split by the budget covers every cell once
task automatic test_budget_split();
  longint budget;
  longint limit;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  budget = job_budget(0);
  feed_to(stream.size());
  limit = 60000 * grid[0].size();
  wait_records(1, limit, "not-found record of the split pass");
  check_record(0, env.records.records[0], 4, "split pass");
  check_pass(0, int'(field("link_0")), 0, budget, (budget == 1) ? grid[0].size() : 0, "split pass");
  $display("split pass: %0d candidates, %0d verifications", count_candidates(), count_events(EV_VDONE));
  if ($test$plusargs("false_alarms")) begin
    env.sb.check(count_events(EV_VDONE) >= 1, "false alarms verified during the split pass");
    env.sb.check_eq(count_confirmed(), 0, "no verification confirmed");
  end
  if ($test$plusargs("false_alarms") && budget == 1)
    env.sb.check(count_parked_candidates() >= 1, "a candidate arrived after its activation parked");
  check_captures(1);
  check_clean_end(0);
endtask

// Abort in the middle of a split pass, then resubmit and cover the new pass
task automatic test_budget_abort();
  longint budget;
  int link = int'(field("link_0"));
  int from;
  longint cap_time;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  budget = job_budget(0);
  feed_to(stream.size());
  wait_event(EV_START, link, 2, 200000, "second activation of the split pass");
  wait_event(EV_CELL, link, count_events(EV_CELL, link) + 1, 100000,
             "a cell of the second activation");
  abort_link(link);
  wait_records(1, 20000, "aborted record");
  check_record(0, env.records.records[0], 5, "aborted pass");
  cap_time = env.records.records[0][0][47:0];
  env.sb.check_eq(cap_time, events_value(EV_START, link, 1),
                  "aborted record has the second capture");
  from = events.size();
  submit_job(1);
  wait_records(2, 60000 * grid[1].size(), "not-found record of the resubmitted pass");
  check_record(1, env.records.records[1], 4, "resubmitted pass");
  check_pass(1, link, from, budget, 0, "resubmitted pass");
  check_captures(1);
  check_clean_end(0);
endtask

function automatic longint job_budget(int job);
  int fd = $fopen($sformatf("%s/job_%0d.txt", cases, job), "r");
  bit [31:0] addr, data;
  longint budget = 0;
  while ($fscanf(fd, "%h %h", addr, data) == 2) if (addr == REG_JOB_BUDGET) budget = data;
  $fclose(fd);
  return budget;
endfunction

function automatic longint events_value(event_e kind, int link, int nth);
  int seen = 0;
  foreach (events[i])
  if (events[i].kind == kind && events[i].link == link) begin
    if (seen == nth) return events[i].value;
    seen++;
  end
  return -1;
endfunction

// Slots that end during the capture drop it, and the job waits for the next slot
task automatic test_capture_drop();
  bit [31:0] data;
  int link = int'(field("link_0"));
  int drops = int'(field("drops"));
  int n = int'(field("n_0"));
  int short_slots = 0;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  foreach (slots[i]) begin
    if (slots[i].link != link || slots[i].length >= 4 * n) continue;
    short_slots++;
    feed_to(slots[i].start + slots[i].length + 100);
    wait_event(EV_DROP, link, short_slots, 20000, $sformatf("capture drop %0d", short_slots));
    env.wait_cycles(4);
    env.read(REG_CAPTURE_DROPS, data);
    env.sb.check_eq(data, short_slots, $sformatf("CAPTURE_DROPS after short slot %0d", short_slots
                    ));
    env.read(REG_IRQ_STATUS, data);
    env.sb.check(data[IRQ_CAPTURE_DROP], "capture-drop interrupt pending");
    env.sb.check(vif.irq === 1'b1, "irq high with interrupt 7 enabled");
    env.write(REG_IRQ_STATUS, 32'h80);
    wait_event(EV_ARM, link, short_slots + 1, 20000, $sformatf("arming after drop %0d", short_slots
               ));
    env.read(REG_RES_BASE + 12'(link * 32), data);
    env.sb.check_eq(data[2:0], 1, "job queued and armed again after the drop");
    env.read(REG_STATUS, data);
    env.sb.check(data[link], "STATUS still shows the link");
    env.sb.check(env.records.records.size() == 0, "no record after a drop");
  end
  env.sb.check_eq(short_slots, drops, "short slots in the case");
  feed_to(stream.size());
  wait_records(1, 200000, "record after the full slot");
  check_record(0, env.records.records[0], int'(expected[0][0].state), "dropped then captured");
  env.sb.check_eq(env.records.records[0][0][47:0], next_slot(link, 0, 4 * n),
                  "capture at the first full slot");
  env.sb.check_eq(count_events(EV_DROP), drops, "capture drops at the sequencer");
  check_captures(1);
  env.write(REG_CAPTURE_DROPS, 32'h0);
  check_clean_end(0);
endtask

// The slot ends with the capture, and later slots of the link do not disturb the search
task automatic test_slot_end_search();
  int link = int'(field("link_0"));
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  feed_to(stream.size());
  wait_records(1, 300000, "record of the search on stored data");
  check_record(0, env.records.records[0], int'(expected[0][0].state), "search after the slot end");
  env.sb.check_eq(env.records.records[0][0][47:0], slots[0].start, "capture at the first slot");
  env.sb.check_eq(count_events(EV_START), 1, "one capture");
  env.sb.check(count_events(EV_CELL, link) >= 1, "cells searched after the slot ended");
  env.sb.check(events_cycle(EV_CELL, link, 0) > events_cycle(EV_DONE, link, 0),
               "cells follow the capture end");
  check_clean_end(0);
endtask

function automatic longint events_cycle(event_e kind, int link, int nth);
  int seen = 0;
  foreach (events[i])
  if (events[i].kind == kind && events[i].link == link) begin
    if (seen == nth) return events[i].cycle;
    seen++;
  end
  return -1;
endfunction

// Wait for an aborted record and the block to be idle
task automatic expect_abort(int job, int count, longint cap_time, bit [31:0] status, string tag);
  bit [31:0] data;
  wait_records(count, 20000, {tag, " aborted record"});
  check_record(job, env.records.records[count-1], 5, tag);
  env.sb.check_eq(env.records.records[count-1][0][47:0], cap_time, {tag, " record capture time"});
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, status, {tag, " STATUS after the abort"});
  env.read(REG_BANK_ERROR, data);
  env.sb.check_eq(data, 0, {tag, " BANK_ERROR zero"});
endtask

// Abort while queued, armed, capturing, searching and verifying
task automatic test_abort_stages();
  bit [31:0] data;
  int n = int'(field("n_2"));
  env.write(REG_IRQ_ENABLE, 32'h87);

  // Queued behind an armed job, then the armed job
  submit_job(0);
  submit_job(1);
  wait_event(EV_ARM, 0, 1, 2000, "arming of link 0");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[7:0], 8'h09, "STATUS with links 0 and 3 queued");
  $display("[cycle %0d] abort the queued job of link 3", vif.cycle);
  abort_link(3);
  expect_abort(1, 1, 0, 32'h01, "queued abort");
  env.sb.check_eq(count_events(EV_CAP_ABORT), 0, "no capture abort for a queued job");
  env.read(REG_STATUS, data);
  $display("[cycle %0d] abort the armed job of link 0", vif.cycle);
  abort_link(0);
  expect_abort(0, 2, 0, 0, "armed abort");
  env.sb.check(count_events(EV_CAP_ABORT) >= 1, "capture abort for the armed job");

  // During the capture
  submit_job(2);
  feed_to(field("slot_2") + n);
  wait_samples(field("slot_2") + n, 20000, "capture of link 4 half way");
  $display("[cycle %0d] abort link 4 during its capture", vif.cycle);
  abort_link(4);
  expect_abort(2, 3, field("slot_2"), 0, "capturing abort");
  feed_to(field("end_2"));

  // During the search
  submit_job(3);
  feed_to(field("end_3"));
  wait_event(EV_DONE, 5, 1, 40000, "capture of link 5");
  env.wait_cycles(3 * n);
  env.sb.check_eq(count_events(EV_RESULT, 5), 0, "link 5 still searching");
  $display("[cycle %0d] abort link 5 during its search", vif.cycle);
  abort_link(5);
  expect_abort(3, 4, field("slot_3"), 0, "searching abort");

  // During the verification
  submit_job(4);
  feed_to(field("end_4"));
  wait_event(EV_GRANT, 6, 1, 100000, "verification of link 6");
  env.wait_cycles(50);
  env.sb.check_eq(count_events(EV_VDONE, 6), 0, "link 6 still verifying");
  $display("[cycle %0d] abort link 6 during its verification", vif.cycle);
  abort_link(6);
  expect_abort(4, 5, field("slot_4"), 0, "verifying abort");
  env.sb.check_eq(count_events(EV_VERIFY_ABORT), 1, "verify abort pulse");

  // A job after the aborts runs to its result
  submit_job(5);
  feed_to(stream.size());
  wait_records(6, 200000, "detection after the aborts");
  check_record(5, env.records.records[5], int'(expected[5][0].state), "detection after the aborts");
  check_captures(1);
  check_clean_end(0);
endtask

// Abort between a candidate and its grant, then a detection on another link
task automatic test_abort_candidate();
  bit found = 0;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(4);
  feed_to(field("end_4"));

  // Wait for the first candidate cell of link 6
  arm_watchdog(100000, "candidate of link 6");
  while (!found) begin
    @(posedge clk);
    foreach (events[i]) if (events[i].kind == EV_CELL && events[i].link == 6 && events[i].flag) found = 1;
  end
  disarm_watchdog();
  $display("[cycle %0d] abort link 6 right after its candidate, before the grant", vif.cycle);
  abort_link(6);
  expect_abort(4, 1, field("slot_4"), 0, "abort after the candidate");

  // The next search must still receive its cells and detect
  submit_job(5);
  feed_to(stream.size());
  wait_records(2, 200000, "detection after the abort");
  check_record(5, env.records.records[1], int'(expected[5][0].state), "detection after the abort");
  check_clean_end(0);
endtask

// Sequencer states and outcome read by the tests below
localparam int SEQ_S_SEARCH = 6;
localparam int SEQ_S_STOP = 7;
localparam int SEQ_S_DRAIN = 8;
localparam int SEQ_OUT_VERIFY = 1;
localparam int DECIDE_ST_HOLD = 8;

// Wait until the sequencer reaches a state with a candidate to verify
task automatic wait_candidate_state(int state, longint bound, string what);
  arm_watchdog(bound, what);
  @(negedge clk);
  while (!(dut.u_seq.state_reg == 4'(state) && dut.u_seq.u_control.outcome_reg == 3'(SEQ_OUT_VERIFY)))
    @(negedge clk);
  disarm_watchdog();
endtask

// Decision stage of the verifier holds a candidate
function automatic bit candidate_held();
  return dut.u_verify.u_decide.state_reg == 4'(DECIDE_ST_HOLD);
endfunction

// Last sequencer event is a non-candidate cell of a link at a step
function automatic bit last_event_is_cell(int link, int step);
  seq_event_t last;
  if (events.size() == 0) return 0;
  last = events[events.size()-1];
  return last.kind == EV_CELL && last.link == link && last.step == step && !last.flag;
endfunction

// Values forced onto the sequencer's ports
logic [2:0] forced_abort_link;
logic [5:0] forced_mem_error;

// Pulse an abort at the sequencer's port for one cycle, below the register block
task automatic port_abort(int link);
  forced_abort_link = 3'(link);
  force dut.job_abort_link = forced_abort_link;
  force dut.job_abort = 1'b1;
  @(negedge clk);
  release dut.job_abort;
  release dut.job_abort_link;
endtask

// Pulse a bank access error of one memory port for one cycle
task automatic port_mem_error(int port);
  forced_mem_error = 6'(1 << port);
  force dut.mem_err_pulse = forced_mem_error;
  @(negedge clk);
  release dut.mem_err_pulse;
endtask

// Link 7 after a candidate left held: it must capture, search and detect
task automatic detect_after_held(int records, string tag);
  env.sb.check(candidate_held(), {tag, ": candidate of link 6 still held in the verifier"});
  submit_job(5);
  feed_to(stream.size());
  wait_records(records, 200000, {tag, ": detection on link 7"});
  check_record(5, env.records.records[records-1], int'(expected[5][0].state), {
               tag, ": detection on link 7"});
  env.sb.check(count_events(EV_CELL, 7) >= 1, {tag, ": cells of the link 7 search"});
endtask

// Abort at the port while stopping with a candidate, then a detection on another link
task automatic test_abort_in_stop();
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(4);
  feed_to(field("end_4"));
  wait_candidate_state(SEQ_S_STOP, 100000, "stop of link 6 with a candidate");
  $display("[cycle %0d] abort link 6 at the sequencer port in its stop state", vif.cycle);
  port_abort(6);
  expect_abort(4, 1, field("slot_4"), 0, "abort in the stop state");
  env.sb.check_eq(count_events(EV_GRANT, 6), 0, "no grant for the aborted candidate");
  env.sb.check_eq(count_events(EV_VERIFY_ABORT), 0, "no verify abort for the aborted candidate");
  detect_after_held(2, "abort in the stop state");
  check_captures(1);
  check_clean_end(0);
endtask

// Memory error while draining with a candidate, then a detection on another link
task automatic test_error_in_drain();
  bit [31:0] data;
  bit [63:0] rec[4];
  int port = 1;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(4);
  feed_to(field("end_4"));
  wait_candidate_state(SEQ_S_DRAIN, 100000, "drain of link 6 with a candidate");
  $display("[cycle %0d] bank error of port %0d while link 6 drains", vif.cycle, port);
  port_mem_error(port);
  wait_records(1, 20000, "error record of link 6");
  rec = env.records.records[0];
  env.sb.check_eq(rec[0][55:53], 6, "error record link");
  env.sb.check_eq(rec[0][50:48], 6, "error record state");
  env.sb.check_eq(rec[0][47:0], field("slot_4"), "error record capture time");
  env.sb.check_eq({rec[1][63:24], rec[1][18:8], rec[2][32:0], rec[3][31:0]}, 0,
                  "detection fields zero in the error record");
  env.read(REG_RES_BASE + 12'(6 * 32), data);
  env.sb.check_eq(data[2:0], 6, "RES_STATE of link 6 shows the error");
  env.read(REG_BANK_ERROR, data);
  env.sb.check_eq(data, 1 << port, "BANK_ERROR names the port");
  env.read(REG_IRQ_STATUS, data);
  env.sb.check(data[6], "bank error interrupt pending");
  env.write(REG_BANK_ERROR, 32'(1 << port));
  env.write(REG_IRQ_STATUS, 32'hFF);
  env.sb.check_eq(count_events(EV_GRANT, 6), 0, "no grant for the candidate of the failed job");
  detect_after_held(2, "error in the drain state");
  check_captures(1);
  check_clean_end(0);
endtask

// Abort in the search while the frames of a decoy cell are in flight, then a new pass
task automatic test_abort_in_flight();
  longint budget = job_budget(0);
  int link = int'(field("link_0"));
  int clean_step = int'(field("clean_step"));
  int from;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  feed_to(stream.size());

  // Stop on the last cell before the decoy, whose frames are then in flight
  arm_watchdog(200000, "cell before the decoy");
  @(negedge clk);
  while (!(last_event_is_cell(link, clean_step) && dut.u_seq.state_reg == 4'(SEQ_S_SEARCH)))
    @(negedge clk);
  disarm_watchdog();
  $display("[cycle %0d] abort link %0d in its search before the decoy cell", vif.cycle, link);
  abort_link(link);
  wait_records(1, 20000, "aborted record");
  check_record(0, env.records.records[0], 5, "abort before the decoy");
  env.wait_cycles(1000);
  env.sb.check(count_candidates() >= 1, "decoy candidate arrived after the abort");
  env.sb.check(candidate_held(), "decoy candidate held in the verifier after the abort");

  // The resubmitted pass must cover every cell again
  from = events.size();
  submit_job(0);
  wait_records(2, 60000 * grid[0].size(), "not-found record of the resubmitted pass");
  check_record(0, env.records.records[1], 4, "resubmitted pass");
  check_pass(0, link, from, budget, (budget == 0) ? 1 : 0, "resubmitted pass");
  env.sb.check(count_events(EV_VDONE) >= 1, "decoy verified in the resubmitted pass");
  env.sb.check_eq(count_confirmed(), 0, "no verification confirmed");
  check_captures(1);
  check_clean_end(0);
endtask

// A queued job waits until the earlier job has released the banks
task automatic test_bank_wait();
  bit [31:0] data;
  longint early = field("early");
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  submit_job(1);
  feed_to(stream.size());
  wait_event(EV_START, 1, 1, 20000, "capture of link 1");
  wait_samples(early + 10, 20000, "slot of link 2 during the search");
  env.read(REG_RES_BASE + 12'(1 * 32), data);
  env.sb.check_eq(data[2:0], 2, "link 1 active");
  env.read(REG_RES_BASE + 12'(2 * 32), data);
  env.sb.check_eq(data[2:0], 1, "link 2 queued while link 1 holds the banks");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 32'h106, "STATUS with links 1 and 2 and the engine busy");
  wait_records(1, 200000, "record of the first job");
  check_record(0, env.records.records[0], 4, "first job");
  wait_records(2, 200000, "record of the waiting job");
  check_record(1, env.records.records[1], int'(expected[1][0].state), "waiting job");
  env.sb.check(env.records.records[1][0][47:0] != early,
               "slot during the first search not captured");
  env.sb.check(events_cycle(EV_ARM, 2, 0) > events_cycle(EV_RESULT, 1, 0),
               "link 2 armed after the first result");
  check_captures(1);
  check_clean_end(0);
endtask

// Shadow registers of one job for the rejection test
typedef struct {
  int link;
  int log2n;
  int f;
  int log2k;
  int nth;
  int step;
  int span;
  int bin_count;
  int excl;
  int peak_thr;
} reject_job_t;

function automatic reject_job_t legal(int link);
  reject_job_t j;
  j.link = link;
  j.log2n = 10;
  j.f = 6;
  j.log2k = 0;
  j.nth = 2;
  j.step = 4096;
  j.span = 8192;
  j.bin_count = 2;
  j.excl = 16;
  j.peak_thr = 0;
  return j;
endfunction

task automatic write_reject_job(reject_job_t j);
  env.write(REG_JOB_CTRL,
            (j.link & 7) | ((j.log2n & 15) << 4) | ((j.f & 63) << 8) |
            ((j.log2k & 3) << 16) | ((j.nth & 7) << 20));
  env.write(REG_JOB_STEP, j.step);
  env.write(REG_JOB_WIN_SPAN, j.span);
  env.write(REG_JOB_BINS, j.bin_count);
  env.write(REG_JOB_EXCL, j.excl);
  env.write(REG_JOB_PEAK_THR, j.peak_thr);
  env.write(REG_JOB_CONF_THR, 32'hFFFF_FFFF);
endtask

// Every rejection reason, the lowest one when several apply, JOB_RESULT and interrupt 3
task automatic test_reject();
  bit [31:0] result, data, status_before;
  reject_job_t j;
  int reasons = 0;
  env.write(REG_IRQ_ENABLE, 32'h08);
  // A job queued on link 0 for the busy-link reason
  j = legal(0);
  write_reject_job(j);
  submit(result);
  env.sb.check_eq(result, 32'h101, "legal job on link 0 accepted");
  for (int reason = 1; reason <= 13; reason++) begin
    for (int variant = 0; variant < 3; variant++) begin
      int expected_reason = reason;
      int link = 1 + (reason + variant) % 7;
      j = legal(link);
      case (reason)
        1: j.log2n = (variant == 0) ? 9 : (variant == 1) ? 14 : 0;
        2: j.f = (variant == 0) ? 0 : 33 + variant;
        3:
        if (variant == 0) j.log2k = 3;
        else begin
          j.log2n = (variant == 1) ? 13 : 12;
          j.log2k = (variant == 1) ? 2 : 3;
        end
        4: j.nth = (variant == 0) ? 0 : 5 + variant;
        5: begin
          j.f = (variant == 0) ? 1 : (variant == 1) ? 4 : 3;
          j.nth = (variant == 0) ? 2 : 4;
          j.step = 1;
        end
        6: j.step = 0;
        7: j.step = (variant == 0) ? 4097 : (variant == 1) ? 32'h01FF_FFFF : 5000;
        8: begin
          j.nth = 1;
          j.peak_thr = 0;
        end
        9: j.link = 0;
        10: j.bin_count = 0;
        11: j.span = (variant == 0) ? 0 : 131072 + variant;
        12: ;
        13: j.excl = (variant == 0) ? 1024 : (variant == 1) ? 16383 : 1025;
        default: ;
      endcase
      // Several failing checks report the lowest code
      if (variant == 2 && reason == 6) j.bin_count = 0;
      if (variant == 2 && reason == 11) j.excl = 2000;
      if (variant == 2 && reason == 2) j.nth = 0;
      if (reason == 12) begin
        env.write(REG_CODE_BASE + 12'(link * 16) + 4, (variant == 0) ? 4 : 26);
        if (variant == 2) env.write(REG_CODE_BASE + 12'(link * 16) + 4, 31);
      end
      if (perturb == "reason" && reason == 7) expected_reason = 6;
      write_reject_job(j);
      env.read(REG_STATUS, status_before);
      env.write(REG_IRQ_STATUS, 32'hFF);
      submit(result);
      env.sb.check_eq(result, 32'h102 | (expected_reason << 4), $sformatf(
                      "JOB_RESULT for reason %0d variant %0d", reason, variant));
      env.read(REG_IRQ_STATUS, data);
      env.sb.check_eq(data, 32'h08, $sformatf("interrupt 3 alone for reason %0d", reason));
      env.sb.check(vif.irq === 1'b1, "irq high with interrupt 3 enabled");
      env.read(REG_STATUS, data);
      env.sb.check_eq(data, status_before, "STATUS unchanged by a rejection");
      env.read(REG_RES_BASE + 12'(link * 32), data);
      env.sb.check_eq(data[2:0], (link == 0) ? 1 : 0, "RES_STATE unchanged by a rejection");
      if (reason == 12) begin
        env.write(REG_CODE_BASE + 12'(link * 16) + 4, 17);
        env.write(REG_CODE_BASE + 12'(link * 16) + 12, 131071);
      end
      reasons++;
      $display("reason %0d variant %0d: JOB_RESULT 0x%0h", reason, variant, result);
    end
  end

  // Interrupt 3 pending but disabled leaves irq low
  env.write(REG_IRQ_ENABLE, 32'h00);
  env.wait_cycles(2);
  env.read(REG_IRQ_STATUS, data);
  env.sb.check(data[IRQ_REJECTED], "interrupt 3 pending while disabled");
  env.sb.check(vif.irq === 1'b0, "irq low with interrupt 3 disabled");
  env.write(REG_IRQ_STATUS, 32'h08);
  env.read(REG_IRQ_STATUS, data);
  env.sb.check_eq(data, 0, "interrupt 3 cleared");

  // A legal job after the rejections is accepted, and no rejection made a record
  j = legal(5);
  write_reject_job(j);
  submit(result);
  env.sb.check_eq(result, 32'h101, "legal job accepted after the rejections");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[7:0], 8'h21, "STATUS with links 0 and 5");
  env.wait_cycles(100);
  env.sb.check_eq(env.records.records.size(), 0, "no record from a rejection");
  $display("%0d rejections checked", reasons);
endtask

// Reset alone with eight jobs queued and one searching, then a job on a clean block
task automatic test_reset_queue();
  bit [31:0] data;
  bit [1:0] resp;
  longint cycle;
  int job = job_of_link(0);
  int n = int'(field("n_0"));
  env.write(REG_IRQ_ENABLE, 32'h8F);
  for (int j = 0; j < 8; j++) submit_job(j);
  feed_to(stream.size());
  wait_event(EV_DONE, -1, 1, 60000, "first capture");
  env.wait_cycles($urandom_range(3 * n, n));
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 32'h1FF, "eight links and the engine busy before the reset");
  env.sb.check_eq(env.records.records.size(), 0, "no record before the reset");

  // Reset alone, every driver idle
  $display("[cycle %0d] reset with eight jobs queued and one searching", vif.cycle);
  vif.rst_n <= 1'b0;
  env.samples.stop = 1;
  env.samples.beats.delete();
  env.wait_cycles($urandom_range(8, 2));
  env.samples.idle();
  env.axil.idle();
  env.axil.valid_delay_max = 0;
  env.axil.ready_delay_max = 0;
  events.delete();
  fed = 0;

  // STATUS read in the first cycle after reset
  vif.rst_n <= 1'b1;
  env.regs.reset();
  env.sample_mon.requant = 0;
  fork
    env.axil.read(REG_STATUS, data, resp, cycle);
    begin
      @(posedge clk);
      env.sb.check(vif.arready && vif.awready && vif.wready,
                   "register port ready in the first cycle");
    end
  join
  env.sb.check_eq(data, 0, "STATUS in the first cycle after reset");
  env.sb.check(resp == RESP_OKAY, "STATUS response after reset");
  env.axil.valid_delay_max = 2;
  env.axil.ready_delay_max = 2;
  for (int link = 0; link < 8; link++) begin
    env.read(REG_RES_BASE + 12'(link * 32), data);
    env.sb.check_eq(data, 0, $sformatf("RES_STATE of link %0d after reset", link));
  end
  env.read(REG_IRQ_STATUS, data);
  env.sb.check_eq(data, 0, "IRQ_STATUS after reset");
  env.read(REG_TIME_LO, data);
  env.sb.check_eq(data, 0, "sample counter restarted");
  env.wait_cycles(200);
  env.sb.check_eq(env.records.records.size(), 0, "no record from the reset queue");
  env.sb.check_eq(count_events(EV_ARM), 0, "nothing armed after reset");

  // One job on the clean block matches the model
  env.write(REG_IRQ_ENABLE, 32'h8F);
  submit_job(job);
  feed_to(stream.size());
  wait_records(1, 200000, "record of the job after the reset");
  check_record(job, env.records.records[0], int'(expected[job][0].state), "job after reset");
  check_captures(1);
  check_clean_end(0);
endtask

function automatic int count_candidates();
  int n = 0;
  foreach (events[i]) if (events[i].kind == EV_CELL && events[i].flag) n++;
  return n;
endfunction

function automatic int count_confirmed();
  int n = 0;
  foreach (events[i]) if (events[i].kind == EV_VDONE && events[i].flag) n++;
  return n;
endfunction

// Candidates that arrive after the first cell of their activation, when every activation parks there
function automatic int count_parked_candidates();
  int n = 0;
  int cells = 0;
  foreach (events[i]) begin
    if (events[i].kind == EV_START) cells = 0;
    if (events[i].kind == EV_CELL) begin
      if (events[i].flag && cells >= 1) n++;
      cells++;
    end
  end
  return n;
endfunction

// Sequencer state and link states read by the abort tests
localparam int SEQ_S_IDLE = 0;
localparam int SEQ_S_END = 11;
localparam int JSTATE_QUEUED = 1;
localparam int JSTATE_NOT_FOUND = 4;
localparam int JSTATE_ABORTED = 5;

// Results of a link at the sequencer, of one state or of any state
function automatic int count_results(int link, int state = -1);
  int n = 0;
  foreach (events[i])
  if (events[i].kind == EV_RESULT && events[i].link == link && (state < 0 || events[i].bin == state))
    n++;
  return n;
endfunction

// Wait at a falling edge until the sequencer is in a state
task automatic wait_seq_state(int state, longint bound, string what);
  arm_watchdog(bound, what);
  @(negedge clk);
  while (dut.u_seq.state_reg != 4'(state)) @(negedge clk);
  disarm_watchdog();
endtask

// Let the results settle, then match every record to a result and check the counts of a link
task automatic settle_results(longint cycles, string tag);
  int results;
  int record = 0;
  env.wait_cycles(int'(cycles));
  results = count_events(EV_RESULT);
  wait_records(results, 20000, {tag, ": a record for every result"});
  env.sb.check_eq(env.records.records.size(), results, {tag, ": records equal the results"});
  foreach (events[i]) begin
    if (events[i].kind != EV_RESULT) continue;
    if (record < env.records.records.size()) begin
      env.sb.check_eq(env.records.records[record][0][55:53], events[i].link, $sformatf(
                      "%s: record %0d link", tag, record));
      env.sb.check_eq(env.records.records[record][0][50:48], events[i].bin, $sformatf(
                      "%s: record %0d state", tag, record));
    end
    record++;
  end
endtask

task automatic check_link(int link, int aborted, int results, int arms, string tag, bit queued = 0);
  bit [31:0] data;
  env.sb.check_eq(count_results(link, JSTATE_ABORTED), aborted, $sformatf(
                  "%s: aborted results of link %0d", tag, link));
  env.sb.check_eq(count_results(link), results, $sformatf("%s: results of link %0d", tag, link));
  env.sb.check_eq(count_events(EV_ARM, link), arms, $sformatf("%s: armings of link %0d", tag, link
                  ));
  if (aborted == results && aborted > 0 && !queued) begin
    env.read(REG_RES_BASE + 12'(link * 32), data);
    env.sb.check_eq(data[2:0], JSTATE_ABORTED, $sformatf("%s: RES_STATE of link %0d", tag, link));
  end
  $display("[cycle %0d] %s: link %0d has %0d results, %0d aborted, %0d armings", vif.cycle, tag,
           link, count_results(link), count_results(link, JSTATE_ABORTED), count_events(EV_ARM, link
           ));
endtask

// Clear the outcome interrupts of the aborts
task automatic clear_outcomes();
  env.write(REG_IRQ_STATUS, 32'h07);
endtask

// Link 4 armed on its first job, links 0 and 3 queued behind it
task automatic queue_pairs();
  bit [31:0] data;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  wait_event(EV_ARM, 4, 1, 2000, "arming of link 4");
  submit_job(1);
  submit_job(2);
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[7:0], 8'h19, "STATUS with link 4 armed and links 0 and 3 queued");
endtask

// Every job of links 0, 3 and 4 has its result
function automatic bit pairs_ended(int aborted);
  return count_results(0) > aborted && count_results(3) > aborted && count_results(4) > 0;
endfunction

// The jobs of links 0 and 3 submitted after the aborts run to their results
task automatic run_after_aborts(bit link3_queued, int aborted, string tag);
  bit [31:0] data;
  submit_job(1);
  if (!link3_queued) submit_job(2);
  env.read(REG_STATUS, data);
  env.sb.check_eq(data[3:0], 4'h9, {tag, ": STATUS with links 0 and 3 queued again"});
  feed_to(stream.size());
  arm_watchdog(400000, {tag, ": results of links 0, 3 and 4"});
  while (!pairs_ended(aborted)) @(posedge clk);
  disarm_watchdog();
  settle_results(200, tag);
  check_link(4, 0, 1, 1, tag);
  check_link(0, aborted, aborted + 1, 1, tag);
  check_link(3, aborted, aborted + 1, 1, tag);
  foreach (events[i])
    if (events[i].kind == EV_RESULT && events[i].bin != JSTATE_ABORTED)
      env.sb.check_eq(events[i].bin, JSTATE_NOT_FOUND, $sformatf(
                      "%s: link %0d searched its window without a detection", tag, events[i].link));
  check_captures(1);
  check_clean_end(0);
endtask

// Two aborts of queued links in consecutive cycles, the second meeting the emit of the first
task automatic test_abort_at_emit();
  bit [31:0] data;
  queue_pairs();

  // Register writes back to back: two links, then one link twice
  env.axil.valid_delay_max = 0;
  env.axil.ready_delay_max = 0;
  $display("[cycle %0d] abort links 0, 3 and 3 by register writes back to back", vif.cycle);
  abort_link(0);
  abort_link(3);
  abort_link(3);
  env.axil.valid_delay_max = 2;
  env.axil.ready_delay_max = 2;
  settle_results(300, "register aborts");
  check_link(0, 1, 1, 0, "register aborts");
  check_link(3, 1, 1, 0, "register aborts");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 32'h10, "STATUS with link 4 alone after the register aborts");
  clear_outcomes();

  // At the port in consecutive cycles
  submit_job(1);
  submit_job(2);
  @(negedge clk);
  $display("[cycle %0d] abort links 0 and 3 at the port in consecutive cycles", vif.cycle);
  port_abort(0);
  port_abort(3);
  settle_results(300, "port aborts");
  check_link(0, 2, 2, 0, "port aborts");
  check_link(3, 2, 2, 0, "port aborts");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 32'h10, "STATUS with link 4 alone after the port aborts");
  clear_outcomes();
  run_after_aborts(0, 2, "after the aborts at the emit");
endtask

// Two aborts of queued links while the state machine ends a job and in the cycle after
task automatic test_abort_two_at_end();
  queue_pairs();
  feed_to(field("end_0"));
  wait_seq_state(SEQ_S_END, 200000, "end of the link 4 job");
  $display("[cycle %0d] abort links 0 and 3 at the port as link 4 ends", vif.cycle);
  port_abort(0);
  port_abort(3);
  settle_results(500, "aborts at the end");
  check_link(4, 0, 1, 1, "aborts at the end");
  check_link(0, 1, 1, 0, "aborts at the end");
  check_link(3, 1, 1, 0, "aborts at the end");
  clear_outcomes();
  run_after_aborts(0, 1, "after the aborts at the end");
endtask

// Repeated aborts of one queued link around its emit, and a job accepted as a repeat arrives
task automatic test_abort_twice();
  bit [31:0] data;
  queue_pairs();

  // Link 0 in the cycle of the abort, of its emit and of its state write
  @(negedge clk);
  $display("[cycle %0d] abort link 0 at the port in three consecutive cycles", vif.cycle);
  port_abort(0);
  port_abort(0);
  port_abort(0);
  settle_results(300, "link 0 aborted three times");
  check_link(0, 1, 1, 0, "link 0 aborted three times");

  // Link 3 in the cycle before a new job of link 3 is submitted and again in the cycle of its
  // state write, so that a repeated result would meet the acceptance
  program_job(2);
  fork
    begin
      bit [31:0] result;
      submit(result);
      env.sb.check_eq(result, 32'h101, "JOB_RESULT of the job submitted between the aborts");
    end
    begin
      arm_watchdog(2000, "JOB_CMD write of the link 3 submission");
      @(negedge clk);
      while (!dut.u_csr.wr_job_cmd) @(negedge clk);
      disarm_watchdog();
      $display("[cycle %0d] abort link 3, submit its next job, abort link 3 again", vif.cycle);
      port_abort(3);
      @(negedge clk);
      port_abort(3);
    end
  join
  settle_results(300, "link 3 aborted around a submission");
  check_link(3, 1, 1, 0, "link 3 aborted around a submission", 1);
  env.read(REG_RES_BASE + 12'(3 * 32), data);
  env.sb.check_eq(data[2:0], JSTATE_QUEUED, "the job submitted between the aborts is queued");
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 32'h18, "STATUS with link 4 armed and link 3 queued");
  clear_outcomes();
  run_after_aborts(1, 1, "after the repeated aborts");
endtask

// Abort in the cycle in which a parked job is written back to queued
task automatic test_abort_after_park();
  longint budget = job_budget(0);
  int link = int'(field("link_0"));
  int arms;
  int from;
  env.write(REG_IRQ_ENABLE, 32'h87);
  submit_job(0);
  feed_to(stream.size());
  arm_watchdog(300000, "park of the split pass");
  @(negedge clk);
  while (!(dut.u_seq.state_reg == 4'(SEQ_S_IDLE) && dut.u_seq.set_state &&
           dut.u_seq.set_link == 3'(link) && dut.u_seq.set_value == 3'(JSTATE_QUEUED)))
    @(negedge clk);
  disarm_watchdog();
  arms = count_events(EV_ARM, link);
  $display("[cycle %0d] abort link %0d at the port as its parked job is queued again", vif.cycle,
           link);
  port_abort(link);
  settle_results(3000, "abort at the park");
  check_link(link, 1, 1, arms, "abort at the park");
  if (env.records.records.size() >= 1)
    check_record(0, env.records.records[0], 5, "abort at the park");

  // A new pass after the abort covers every cell
  from = events.size();
  submit_job(1);
  wait_records(2, 60000 * grid[1].size(), "not-found record of the pass after the abort");
  check_record(1, env.records.records[1], 4, "pass after the abort");
  check_pass(1, link, from, budget, 0, "pass after the abort");
  check_link(link, 1, 2, count_events(EV_ARM, link), "pass after the abort");
  check_captures(1);
  check_clean_end(0);
endtask

// Samples between a trial's submission and the start of its slot
localparam int TRIAL_LEAD = 200;
localparam int TRIAL_LINK = 3;
localparam int BEHIND_LINK = 5;
localparam int IRQ_BANK_ERROR = 6;

longint trial_submitted;

// Expected state of the model for a capture of a job, or -1 without one
function automatic int model_state(int job, longint cap_time);
  foreach (expected[job][i]) if (expected[job][i].cap_time == cap_time) return int'(expected[job][i].state);
  return -1;
endfunction

// Submit a job a fixed number of samples before a slot, with the register port at full speed
task automatic submit_before(int job, longint slot, string tag);
  bit [31:0] result;
  env.axil.valid_delay_max = 0;
  env.axil.ready_delay_max = 0;
  program_job(job);
  env.sb.check(samples_now < slot - TRIAL_LEAD, $sformatf(
               "%s: earlier trial over before sample %0d", tag, slot - TRIAL_LEAD));
  wait_samples(slot - TRIAL_LEAD, 400000, {tag, ": lead of the slot"});
  env.write(REG_JOB_CMD, 32'h1);
  trial_submitted = vif.cycle;
  env.read(REG_JOB_RESULT, result);
  env.sb.check_eq(result, 32'h101, {tag, ": JOB_RESULT accepted"});
  $display("[cycle %0d] %s: submitted, slot at sample %0d", trial_submitted, tag, slot);
endtask

// Submit the job of a queued link right after the trial's own
task automatic submit_behind(int job, string tag);
  bit [31:0] result;
  program_job(job);
  submit(result);
  env.sb.check_eq(result, 32'h101, {tag, ": JOB_RESULT of the queued job accepted"});
endtask

// First event of a link at or after a cycle, or -1
function automatic longint event_after(event_e kind, int link, longint from);
  foreach (events[i])
  if (events[i].kind == kind && events[i].link == link && events[i].cycle >= from) return events[i].cycle;
  return -1;
endfunction

// Record of a job that must match the model at its capture
task automatic check_model_record(int job, int index, longint slot, string tag);
  bit [63:0] rec[4] = env.records.records[index];
  int state = model_state(job, rec[0][47:0]);
  if (slot >= 0) env.sb.check_eq(rec[0][47:0], slot, {tag, ": capture at the slot after the submission"});
  env.sb.check(state >= 0, $sformatf("%s: record state %0d with capture time %0d, a slot the model has no outcome for",
                                     tag, rec[0][50:48], rec[0][47:0]));
  if (state >= 0) check_record(job, rec, state, tag);
endtask

// No bank error and no interrupt 6 some time after a job ended
task automatic check_no_bank_error(int cycles, string tag);
  bit [31:0] data;
  env.wait_cycles(cycles);
  env.read(REG_BANK_ERROR, data);
  env.sb.check_eq(data, 0, {tag, ": BANK_ERROR"});
  // Clear an error, so that the next trial is judged on its own
  if (data != 0) env.write(REG_BANK_ERROR, data);
  env.read(REG_IRQ_STATUS, data);
  env.sb.check_eq(data[IRQ_BANK_ERROR], 0, {tag, ": interrupt 6 not pending"});
  env.sb.check(vif.irq === 1'b0, {tag, ": irq low"});
  env.write(REG_IRQ_STATUS, 32'hFF);
  env.read(REG_STATUS, data);
  env.sb.check_eq(data, 0, {tag, ": STATUS idle"});
endtask

// A trial that runs to its result, which gives the verification interval of the job of link 3
task automatic reference_trial(int trial, bit behind, output longint grant, output longint vdone);
  string tag = $sformatf("trial %0d without abort", trial);
  int records = env.records.records.size();
  longint slot = field($sformatf("trial_%0d", trial));
  submit_before(0, slot, tag);
  if (behind) submit_behind(1, tag);
  wait_records(records + 1, 100000, {tag, ": record of link 3"});
  check_model_record(0, records, slot, {tag, ": link 3"});
  if (behind) begin
    wait_records(records + 2, 150000, {tag, ": record of link 5"});
    check_model_record(1, records + 1, -1, {tag, ": link 5"});
  end
  grant = event_after(EV_GRANT, TRIAL_LINK, trial_submitted) - trial_submitted;
  vdone = event_after(EV_VDONE, TRIAL_LINK, trial_submitted) - trial_submitted;
  env.sb.check(grant > 0 && vdone > grant, $sformatf(
               "%s: verification from cycle %0d to %0d after the submission", tag, grant, vdone));
  $display("[cycle %0d] %s: link 3 verifies from %0d to %0d cycles after its submission", vif.cycle, tag,
           grant, vdone);
  check_no_bank_error(2000, tag);
endtask

// A trial whose job of link 3 is aborted a number of cycles after its submission
task automatic abort_trial(int trial, longint offset, bit behind, bit in_verify);
  string tag = $sformatf("trial %0d with an abort %0d cycles after the submission", trial, offset);
  int records = env.records.records.size();
  int verify_aborts = count_events(EV_VERIFY_ABORT, TRIAL_LINK);
  longint slot = field($sformatf("trial_%0d", trial));
  submit_before(0, slot, tag);
  if (behind) submit_behind(1, tag);
  env.sb.check(vif.cycle < trial_submitted + offset, {tag, ": abort point not yet passed"});
  while (vif.cycle < trial_submitted + offset) @(posedge clk);
  $display("[cycle %0d] %s", vif.cycle, tag);
  abort_link(TRIAL_LINK);
  wait_records(records + 1, 40000, {tag, ": aborted record"});
  check_record(0, env.records.records[records], 5, {tag, ": link 3"});
  env.sb.check_eq(env.records.records[records][0][47:0], slot, {tag, ": aborted record capture time"});
  if (in_verify)
    env.sb.check_eq(count_events(EV_VERIFY_ABORT, TRIAL_LINK), verify_aborts + 1, {
                    tag, ": the abort met the verification"});
  else
    env.sb.check_eq(count_events(EV_VERIFY_ABORT, TRIAL_LINK), verify_aborts, {
                    tag, ": the abort came before any verification"});
  if (behind) begin
    wait_records(records + 2, 150000, {tag, ": record of link 5"});
    check_model_record(1, records + 1, -1, {tag, ": link 5"});
  end
  check_no_bank_error(2000, tag);
endtask

// Aborts at points spread over the verification of link 3, alone or with link 5 queued behind it
task automatic test_abort_verify();
  bit behind = $test$plusargs("behind");
  int trials = int'(field("trials"));
  int aborts = int'(field("aborts"));
  longint grant, vdone;
  env.samples.gap_percent = 0;
  env.write(REG_IRQ_ENABLE, 32'h47);
  feed_to(stream.size());
  reference_trial(0, behind, grant, vdone);
  env.sb.check_eq(trials, aborts + 2, "one trial for each abort point, one before and one after");
  for (int a = 0; a < aborts; a++)
    abort_trial(a + 1, grant + (vdone - grant) * field($sformatf("abort_%0d", a)) / 1000, behind, 1);
  reference_trial(trials - 1, behind, grant, vdone);
  check_captures(1);
  check_clean_end(0);
endtask

// Aborts one cycle apart around the first cycle of the first bin's search in which a descriptor was
// offered to the product unit and not taken, then a job that detects
task automatic test_abort_first_bin();
  int trials = int'(field("trials"));
  int lead;
  longint grant, vdone, pending, done;
  longint first_port = -1, last_port = -1;
  if (!$value$plusargs("lead=%d", lead)) lead = 16;
  env.samples.gap_percent = 0;
  env.write(REG_IRQ_ENABLE, 32'h47);
  feed_to(stream.size());
  reference_trial(0, 0, grant, vdone);
  done = event_after(EV_DONE, TRIAL_LINK, trial_submitted) - trial_submitted;
  pending = event_after(EV_PREP_PENDING, TRIAL_LINK, trial_submitted) - trial_submitted;
  $display("reference: capture done at %0d, first pending product descriptor at %0d, grant at %0d", done,
           pending, grant);
  env.sb.check(pending > done && pending < grant, $sformatf(
               "a descriptor pending at the product unit in the first bin's search (cycle %0d)", pending));
  for (int t = 1; t + 1 < trials; t++) begin
    longint port;
    abort_trial(t, pending - lead + t - 1, 0, 0);
    port = event_after(EV_JOB_ABORT, TRIAL_LINK, trial_submitted) - trial_submitted;
    env.sb.check(t == 1 || port == last_port + 1, $sformatf(
                 "trial %0d: abort at the sequencer one cycle after the last trial's (%0d, %0d)", t, port,
                 last_port));
    if (t == 1) first_port = port;
    last_port = port;
  end
  $display("aborts reached the sequencer from cycle %0d to %0d, the pending descriptor at %0d", first_port,
           last_port, pending);
  env.sb.check(first_port + 8 <= pending && last_port >= pending, $sformatf(
               "aborts at the sequencer from cycle %0d to %0d cover the 8 cycles up to the pending descriptor at %0d",
               first_port, last_port, pending));
  reference_trial(trials - 1, 0, grant, vdone);
  check_captures(1);
  check_clean_end(0);
endtask
