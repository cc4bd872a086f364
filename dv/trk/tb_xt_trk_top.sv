// Top-level tracking testbench
module tb_xt_trk_top;
  import xt_tb_pkg::*;
  import xt_trk_tb_pkg::*;

  localparam bit [11:0] REG_JOB_CMD_ADDR = 12'h234;
  localparam bit [11:0] REG_JOB_RESULT_ADDR = 12'h238;

  `include "xt_tb_dut.svh"

xt_scoreboard sb;
  xt_reg_model regs;
  xt_axil_driver axil;
  xt_record_monitor records;
  xt_trk_stream stream;
  xt_trk_expect expect_model;
  string test_name;
  string cases;
  int seed;
  longint max_cycles;

  // Event under the watchdog, its start cycle and its cycle limit
  string watch_what = "";
  longint watch_start = 0;
  longint watch_limit = 0;

  // Cycle of named marks, and beat position of the last poll match
  longint mark_cycle[string];
  longint poll_beat;

  // TRK_STATUS of each link, sampled once per slot round, with the link's gate closures then
  bit [31:0] status_samples[8][$];
  int closure_samples[8][$];

  // Indicator count of each link's last context write, sampled with TRK_STATUS
  int slot_count_samples[8][$];

  // Stop a test that runs too long
  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    repeat (max_cycles) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
    $finish;
  end

  // Fail an event that does not finish within its limit
  initial begin
    forever begin
      @(posedge clk);
      if (watch_limit > 0 && vif.cycle - watch_start > watch_limit) begin
        $display("TEST FAILED: watchdog, %s not done within %0d cycles (beat %0d)", watch_what,
                 watch_limit, stream.pos);
        $finish;
      end
    end
  end

  task automatic watch(string what, longint limit);
    watch_what  = what;
    watch_start = vif.cycle;
    watch_limit = limit;
  endtask

  // Report progress
  initial begin
    forever begin
      repeat (100000) @(posedge clk);
      if (stream != null)
        $display(
            "cycle %0d: beat %0d of %0d, %0d strobes, %0d records",
            vif.cycle,
            stream.pos,
            stream.beats.size(),
            stream.strobes_sent,
            records.records.size()
        );
    end
  end

  // Every ready and valid output low in reset
  always @(posedge clk) begin
    if (sb != null && vif.rst_n === 1'b0) begin
      sb.check(!vif.awready && !vif.wready && !vif.arready && !vif.bvalid && !vif.rvalid,
               "register port readies and valids low in reset");
      sb.check(!vif.irq, "irq low in reset");
    end
  end

  // Text after the first count words of a line, without the newline
  function automatic string words_after(string line, int count);
    int i = 0;
    for (int w = 0; w < count; w++) begin
      while (i < line.len() && (line[i] == " " || line[i] == "\t")) i++;
      while (i < line.len() && line[i] != " " && line[i] != "\t" && line[i] != "\n") i++;
    end
    while (i < line.len() && line[i] == " ") i++;
    if (i >= line.len()) return "";
    if (line[line.len()-1] == "\n") return line.substr(i, line.len() - 2);
    return line.substr(i, line.len() - 1);
  endfunction

  task automatic reg_write(bit [11:0] addr, bit [31:0] data);
    bit [1:0] resp;
    longint cycle;
    axil.write(addr, data, 4'hF, resp, cycle);
    sb.check(resp == RESP_OKAY, $sformatf("write 0x%03h answered OKAY", addr));
  endtask

  task automatic reg_read(bit [11:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    longint cycle;
    axil.read(addr, data, resp, cycle);
    sb.check(resp == RESP_OKAY, $sformatf("read 0x%03h answered OKAY", addr));
  endtask

  // Read until the masked value matches or the cycle limit passes
  task automatic poll(bit [11:0] addr, bit [31:0] value, bit [31:0] mask, longint limit,
                      string what);
    bit [31:0] data;
    longint start = vif.cycle;
    do reg_read(addr, data); while ((data & mask) != value && vif.cycle - start < limit);
    poll_beat = stream.pos;
    sb.check(
        (data & mask) == value, $sformatf(
        "%s: 0x%03h reads 0x%08h, expected 0x%08h under mask 0x%08h", what, addr, data, value, mask
        ));
    $display("[%0d] %s after %0d cycles, at beat %0d", vif.cycle, what, vif.cycle - start,
             stream.pos);
  endtask

  // Wait until the last beat given to the driver has been accepted
  task automatic wait_stream();
    while (stream.pos < stream.limit) @(posedge clk);
    @(posedge clk);
  endtask

  // Reset alone with the stream stopped, then one read in the first cycle after it
  task automatic reset_and_read(int cycles, bit [11:0] addr, bit [31:0] value, bit [31:0] mask,
                                string what);
    bit [31:0] data;
    bit [1:0] resp;
    longint cycle;
    int valid_delay = axil.valid_delay_max;
    int ready_delay = axil.ready_delay_max;
    sb.check(stream.pos == stream.limit, "stream stopped at the reset");
    $display("[%0d] reset during tracking", vif.cycle);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    axil.idle();
    axil.valid_delay_max = 0;
    axil.ready_delay_max = 0;
    vif.rst_n <= 1'b1;
    expect_model.epoch_break[records.records.size()] = 1;
    fork
      axil.read(addr, data, resp, cycle);
      begin
        @(posedge clk);
        sb.check(vif.arready === 1'b1, "arready in the first cycle after reset");
      end
    join
    sb.check(resp == RESP_OKAY, {what, " response"});
    sb.check((data & mask) == value, $sformatf("%s: 0x%08h", what, data));
    axil.valid_delay_max = valid_delay;
    axil.ready_delay_max = ready_delay;
  endtask

  // Reset alone with the stream stopped, then a write and a read accepted together in the first cycle
  // after it, of which the write takes effect first
  task automatic reset_write_read(int cycles, bit [11:0] waddr, bit [31:0] wdata, bit [11:0] raddr,
                                  string what);
    bit [31:0] data;
    bit [1:0] wresp, rresp;
    longint wcycle, rcycle;
    int valid_delay = axil.valid_delay_max;
    int ready_delay = axil.ready_delay_max;
    sb.check(stream.pos == stream.limit, "stream stopped at the reset");
    $display("[%0d] reset of %0d clock edges", vif.cycle, cycles);
    vif.rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    axil.idle();
    axil.valid_delay_max = 0;
    axil.ready_delay_max = 0;
    vif.rst_n <= 1'b1;
    expect_model.epoch_break[records.records.size()] = 1;
    regs.reset();
    void'(regs.write(waddr, wdata, 4'hF));
    fork
      axil.write(waddr, wdata, 4'hF, wresp, wcycle);
      axil.read(raddr, data, rresp, rcycle);
      begin
        @(posedge clk);
        sb.check(vif.awready === 1'b1 && vif.wready === 1'b1 && vif.arready === 1'b1,
                 {what, ": awready, wready and arready in the first cycle after reset"});
        sb.check(vif.sample_tready === 1'b1, {what, ": tready in the first cycle after reset"});
      end
    join
    sb.check(wcycle == rcycle, $sformatf("%s: write and read accepted in the same cycle (%0d, %0d)", what,
                                         wcycle, rcycle));
    sb.check(wresp == RESP_OKAY && rresp == RESP_OKAY, {what, ": responses OKAY"});
    sb.check_eq(data, regs.read(raddr), {what, ": read returns the value of the write"});
    $display("[%0d] %s: 0x%03h written with 0x%08h, 0x%03h read 0x%08h", vif.cycle, what, waddr, wdata,
             raddr, data);
    axil.valid_delay_max = valid_delay;
    axil.ready_delay_max = ready_delay;
  endtask

  // Read every register and compare it with the register model
  task automatic check_registers(string what);
    int mismatches = 0;
    int count = 0;
    for (int w = 0; w < 1024; w++) begin
      bit [31:0] data;
      bit [11:0] addr = 12'(w << 2);
      if (!regs.mapped[w]) continue;
      reg_read(addr, data);
      count++;
      if (data != regs.read(addr)) mismatches++;
      sb.check_eq(data, regs.read(addr), $sformatf("%s: %s", what, regs.reg_name(addr)));
    end
    $display("[%0d] %s: %0d registers read, %0d differ", vif.cycle, what, count, mismatches);
  endtask

  function automatic bit in_track(bit [31:0] word);
    return word[2:0] == 3'd3 && word[4] && word[5];
  endfunction

  // Check that a link reaches track within bound samples from sample from and holds it with
  // both locks for hold more samples; with after_clear, only a track after a sample out of it counts
  task automatic check_track(int link, int from, int bound, int hold, bit after_clear,
                             string what);
    int count = status_samples[link].size();
    int first = -1;
    int changes = 0;
    int held = 0;
    bit cleared = !after_clear;
    for (int i = from; i < count; i++) begin
      if (i > from && status_samples[link][i][2:0] != status_samples[link][i-1][2:0]) changes++;
      if (!in_track(status_samples[link][i])) cleared = 1;
      else if (first < 0 && cleared) first = i;
    end
    if (first >= 0)
      for (int i = first + 1; i < count && i <= first + hold && in_track(status_samples[link][i]); i++)
        held++;
    $display("[%0d] %s: link %0d in track after %0d slots (limit %0d), held %0d of %0d slots, %0d state changes over %0d slots",
             vif.cycle, what, link, first < 0 ? -1 : first - from + 1, bound, held, hold, changes,
             count - from);
    sb.check(first >= 0 && first - from + 1 <= bound, $sformatf(
             "%s: link %0d in track within %0d slots (first after %0d)", what, link, bound,
             first < 0 ? -1 : first - from + 1));
    sb.check(held == hold, $sformatf(
             "%s: link %0d holds state 3 with both locks for %0d slots after reaching it (%0d)",
             what, link, hold, held));
  endtask

  // Gate closures of a link from sample from to the last one, against the model's count
  task automatic check_closures(int link, int from, int model_count, string what);
    int count = closure_samples[link].size();
    int closures = (count > from) ? closure_samples[link][count-1] - closure_samples[link][from] : -1;
    $display("[%0d] %s: link %0d, %0d gate closures over %0d slots (model %0d)", vif.cycle, what,
             link, closures, count - from, model_count);
    sb.check(closures == model_count, $sformatf(
             "%s: link %0d gate closures %0d, model %0d", what, link, closures, model_count));
  endtask

  // From the first sample in track after sample from: gate closures and falls out of track
  task automatic check_hold(int link, int from, int model_count, int allowed, int falls_allowed,
                            string what);
    int count = status_samples[link].size();
    int first = -1;
    int closures = 0;
    int falls = 0;
    for (int i = from; i < count && first < 0; i++) if (in_track(status_samples[link][i])) first = i;
    if (first >= 0) begin
      closures = closure_samples[link][count-1] - closure_samples[link][first];
      for (int i = first + 1; i < count; i++)
        if (in_track(status_samples[link][i-1]) && !in_track(status_samples[link][i])) falls++;
    end
    $display("[%0d] %s: link %0d after reaching track, %0d gate closures (model %0d, %0d allowed), %0d falls out of track (%0d allowed) over %0d slots",
             vif.cycle, what, link, closures, model_count, allowed, falls, falls_allowed,
             first < 0 ? 0 : count - first);
    sb.check(first >= 0, $sformatf("%s: link %0d reaches track", what, link));
    sb.check(closures == model_count, $sformatf(
             "%s: link %0d gate closures after track %0d, model %0d", what, link, closures,
             model_count));
    sb.check(closures <= allowed, $sformatf(
             "%s: link %0d gate closures after track %0d, %0d allowed", what, link, closures,
             allowed));
    sb.check(falls <= falls_allowed, $sformatf(
             "%s: link %0d falls out of track %0d, %0d allowed", what, link, falls, falls_allowed));
  endtask

  // Check that the indicator count of a link moved by moved between its last two status samples
  task automatic check_count_moved(int link, int moved, string what);
    int count = slot_count_samples[link].size();
    int earlier = (count >= 2) ? slot_count_samples[link][count-2] : -1;
    int later = (count >= 1) ? slot_count_samples[link][count-1] : -1;
    $display("[%0d] %s: link %0d indicator count %0d to %0d, expected a move of %0d", vif.cycle, what,
             link, earlier, later, moved);
    sb.check(count >= 2 && later - earlier == moved, $sformatf(
             "%s: link %0d indicator count moved from %0d to %0d, expected by %0d", what, link, earlier,
             later, moved));
  endtask

  // Check that carrier lock of a link clears within bound samples from sample from
  task automatic check_clear(int link, int from, int bound, string what);
    int count = status_samples[link].size();
    int first = -1;
    for (int i = from; i < count && first < 0; i++)
      if (!status_samples[link][i][5] || status_samples[link][i][2:0] != 3'd3) first = i;
    $display("[%0d] %s: link %0d carrier lock clear after %0d slots (limit %0d)", vif.cycle, what,
             link, first < 0 ? -1 : first - from + 1, bound);
    sb.check(first >= 0 && first - from + 1 <= bound, $sformatf(
             "%s: link %0d carrier lock clear and out of track within %0d slots (after %0d)", what,
             link, bound, first < 0 ? -1 : first - from + 1));
  endtask

  // Run the register and stream commands of the case
  task automatic run_script(string path);
    int fd = $fopen(path, "r");
    string line, command, what;
    bit [31:0] addr, data, value, mask;
    longint count, limit;
    int lines = 0;
    if (fd == 0) begin
      sb.check(0, {"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      if ($sscanf(line, "%s", command) != 1) continue;
      lines++;
      watch({command, " command of script line ", $sformatf("%0d", lines)}, 20000);
      case (command)
        "M": $display("[%0d] %s", vif.cycle, words_after(line, 1));
        "W": begin
          void'($sscanf(line, "W %h %h", addr, data));
          reg_write(12'(addr), data);
        end
        "R": begin
          void'($sscanf(line, "R %h %h %h", addr, value, mask));
          reg_read(12'(addr), data);
          sb.check((data & mask) == value, $sformatf(
                   "%s: 0x%03h reads 0x%08h, expected 0x%08h under 0x%08h",
                   words_after(
                       line, 4
                   ),
                   addr,
                   data,
                   value,
                   mask
                   ));
        end
        "P": begin
          void'($sscanf(line, "P %h %h %h %h", addr, value, mask, limit));
          watch(words_after(line, 5), limit + 20000);
          poll(12'(addr), value, mask, limit, words_after(line, 5));
        end
        "U": begin
          void'($sscanf(line, "U %h", value));
          reg_write(REG_JOB_CMD_ADDR, 32'h1);
          reg_read(REG_JOB_RESULT_ADDR, data);
          sb.check_eq(data, value, {"JOB_RESULT of ", words_after(line, 2)});
          $display("[%0d] submitted %s: JOB_RESULT 0x%03h", vif.cycle, words_after(line, 2), data);
        end
        "S": begin
          void'($sscanf(line, "S %h", count));
          stream.limit += int'(count);
          watch($sformatf("stream up to beat %0d", stream.limit),
                (stream.limit - stream.pos) * (stream.start_gap + 2) + 100000);
          wait_stream();
        end
        "A": begin
          void'($sscanf(line, "A %h", count));
          sb.check(count < stream.limit, $sformatf("beat %0d lies in the streamed range", count));
          watch($sformatf("beat %0d", count),
                (count - stream.pos) * (stream.start_gap + 2) + 100000);
          while (stream.pos <= count && count < stream.limit) @(posedge clk);
          $display("[%0d] beat %0d driven", vif.cycle, count);
        end
        "Z": begin
          void'($sscanf(line, "Z %s", what));
          mark_cycle[what] = vif.cycle;
        end
        "Y": begin
          void'($sscanf(line, "Y %s %h", what, limit));
          sb.check(mark_cycle.exists(what), {"mark ", what});
          if (mark_cycle.exists(what)) begin
            $display("[%0d] %s: %0d cycles (limit %0d)", vif.cycle, words_after(line, 3),
                     vif.cycle - mark_cycle[what], limit);
            sb.check(vif.cycle - mark_cycle[what] <= limit, $sformatf(
                     "%s: %0d cycles, limit %0d",
                     words_after(
                         line, 3
                     ),
                     vif.cycle - mark_cycle[what],
                     limit
                     ));
          end
        end
        "G": begin
          void'($sscanf(line, "G %h %h", count, limit));
          $display("[%0d] %s: last poll matched at beat %0d, expected %0d to %0d", vif.cycle,
                   words_after(line, 3), poll_beat, count, limit);
          sb.check(poll_beat >= count && poll_beat <= limit, $sformatf(
                   "%s: last poll matched at beat %0d, expected %0d to %0d",
                   words_after(
                       line, 3
                   ),
                   poll_beat,
                   count,
                   limit
                   ));
        end
        "B": begin
          void'($sscanf(line, "B %h", count));
          stream.limit += int'(count);
        end
        "J": begin
          watch("end of the background stream",
                (stream.limit - stream.pos) * (stream.start_gap + 2) + 100000);
          wait_stream();
        end
        "K": sb.check(stream.pos < stream.limit, words_after(line, 1));
        "C": begin
          void'($sscanf(line, "C %h", count));
          watch("wait", count + 100);
          repeat (count) @(posedge clk);
        end
        "Q": begin
          longint start = vif.cycle;
          void'($sscanf(line, "Q %h %h", count, limit));
          watch("records", limit + 100);
          while (records.records.size() < count && vif.cycle - start < limit) @(posedge clk);
          sb.check(records.records.size() >= count, $sformatf(
                   "%0d records within %0d cycles", count, limit));
        end
        "X": begin
          void'($sscanf(line, "X %h %h %h %h", count, addr, value, mask));
          watch("reset", count + 20000);
          reset_and_read(int'(count), 12'(addr), value, mask, words_after(line, 5));
        end
        "D": begin
          bit [31:0] raddr;
          void'($sscanf(line, "D %h %h %h %h", count, addr, data, raddr));
          watch("reset with a write and a read", count + 20000);
          reset_write_read(int'(count), 12'(addr), data, 12'(raddr), words_after(line, 5));
        end
        "O": begin
          watch("register reads", 40000);
          check_registers(words_after(line, 1));
        end
        "T": begin
          int link;
          void'($sscanf(line, "T %d %h %h", link, value, mask));
          reg_read(12'h600 + 12'(link) * 12'h20 + 12'h18, data);
          sb.check((data & mask) == value, $sformatf(
                   "%s: TRK_STATUS of link %0d reads 0x%08h, expected 0x%08h under 0x%08h",
                   words_after(
                       line, 4
                   ),
                   link,
                   data,
                   value,
                   mask
                   ));
          status_samples[link].push_back(data);
          closure_samples[link].push_back(gate_closures[link]);
          slot_count_samples[link].push_back(slots_written[link]);
        end
        "L": begin
          int link, moved;
          void'($sscanf(line, "L %d %d", link, moved));
          check_count_moved(link, moved, words_after(line, 3));
        end
        "V": begin
          int link, from, bound, hold, after_clear;
          void'($sscanf(line, "V %d %d %d %d %d", link, from, bound, hold, after_clear));
          check_track(link, from, bound, hold, after_clear[0], words_after(line, 6));
        end
        "N": begin
          int link, from, model_count;
          void'($sscanf(line, "N %d %d %d", link, from, model_count));
          check_closures(link, from, model_count, words_after(line, 4));
        end
        "H": begin
          int link, from, model_count, allowed, falls_allowed;
          void'($sscanf(line, "H %d %d %d %d %d", link, from, model_count, allowed, falls_allowed));
          check_hold(link, from, model_count, allowed, falls_allowed, words_after(line, 6));
        end
        "F": begin
          int link, from, bound;
          void'($sscanf(line, "F %d %d %d", link, from, bound));
          check_clear(link, from, bound, words_after(line, 4));
        end
        "I": begin
          void'($sscanf(line, "I %h", value));
          sb.check(vif.irq === value[0], words_after(line, 2));
        end
        "E": begin
          $display("[%0d] checking %0d records", vif.cycle, records.records.size());
          expect_model.check_all(records.records);
        end
        default: sb.check(0, {"unknown script command ", command});
      endcase
    end
    watch("", 0);
    $fclose(fd);
    $display("%0d script lines run, %0d strobes sent", lines, stream.strobes_sent);
  endtask

  initial begin
    vif.rst_n = 1'b0;
    vif.time_strobe = 1'b0;
    vif.meas_tready = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "handoff_track";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cases=%s", cases)) cases = ".";
    void'($urandom(seed));
    sb = new(test_name);
    regs = new();
    axil = new(vif, sb);
    records = new(vif, sb);
    stream = new(vif, sb);
    expect_model = new(sb);
    if (!$value$plusargs("beat_gap=%d", stream.beat_gap)) stream.beat_gap = 1;
    if (!$value$plusargs("start_gap=%d", stream.start_gap)) stream.start_gap = 11;
    if (!$value$plusargs("start_beats=%d", stream.start_beats)) stream.start_beats = 64;
    if (!$value$plusargs("idle_gap=%d", stream.idle_gap)) stream.idle_gap = 0;
    $display(
        "sample pacing: %0d idle cycles after a beat in a slot, %0d after each of the first %0d beats of a slot, %0d after a beat outside slots",
        stream.beat_gap, stream.start_gap, stream.start_beats, stream.idle_gap);
    axil.valid_delay_max = 2;
    axil.ready_delay_max = 2;
    axil.idle();
    $display("test %s, seed %0d", test_name, seed);
    sb.check(stream.load({cases, "/stream.hex"}), "stream file read");
    sb.check(stream.load_strobes({cases, "/strobes.txt"}), "strobe file read");
    sb.check(expect_model.load({cases, "/expected.txt"}), "expected records read");
    $display("%0d beats, %0d strobes, %0d expected measurement records", stream.beats.size(),
             stream.strobe_gap.size(), expect_model.meas_time.size());
    fork
      records.run();
      stream.run();
    join_none
    repeat (10) @(posedge clk);
    vif.rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    run_script({cases, "/script.txt"});
    repeat (10) @(posedge clk);
    sb.report();
    $finish;
  end
endmodule
