// Tracking testbench classes
package xt_trk_tb_pkg;
  import xt_tb_pkg::*;

  localparam bit [63:0] OVERLAP_BIT = 64'h1 << 49;

  // Gate closures of each link since reset, counted on the loop processor's context writes
  int gate_closures[8];

  // Indicator count of each link's last taken context write
  int slots_written[8];

  // Sample stream at one beat per cycle, with strobes in idle cycles before chosen beats
  class xt_trk_stream;
    virtual xt_tb_if vif;
    xt_scoreboard sb;
    beat_t beats[$];
    int strobe_gap[int];
    bit strobe_done[int];
    int pos;
    int limit;
    int strobes_sent;
    // Idle cycles after a beat, and after each of the first start_beats beats of a slot
    int beat_gap;
    int start_gap;
    int start_beats;
    int idle_gap;

    function new(virtual xt_tb_if vif, xt_scoreboard sb);
      this.vif = vif;
      this.sb  = sb;
    endfunction

    function automatic bit load(string path);
      int fd = $fopen(path, "r");
      bit [15:0] tdata;
      bit [3:0] tuser;
      bit tlast;
      if (fd == 0) return 0;
      while ($fscanf(
          fd, "%h %h %h", tdata, tuser, tlast
      ) == 3) begin
        beat_t beat;
        beat.tdata = tdata;
        beat.tuser = tuser;
        beat.tlast = tlast;
        beats.push_back(beat);
      end
      $fclose(fd);
      return 1;
    endfunction

    function automatic bit load_strobes(string path);
      int fd = $fopen(path, "r");
      int index, gap;
      if (fd == 0) return 0;
      while ($fscanf(fd, "%h %h", index, gap) == 2) strobe_gap[index] = gap;
      $fclose(fd);
      return 1;
    endfunction

    task idle();
      vif.sample_tvalid <= 0;
      vif.sample_tdata  <= 0;
      vif.sample_tuser  <= 0;
      vif.sample_tlast  <= 0;
    endtask

    // Drive beats up to limit; a strobe takes an idle cycle, so its time is the next beat's
    task automatic run();
      int gap_left = 0;
      int pace_left = 0;
      int slot_beats = 0;
      bit prev_active = 0;
      bit prev_last = 0;
      bit [2:0] prev_link = 0;
      idle();
      vif.time_strobe <= 0;
      forever begin
        @(posedge vif.clk);
        if (vif.sample_tvalid === 1'b1)
          sb.check(vif.sample_tready === 1'b1, $sformatf("beat %0d accepted", pos - 1));
        vif.time_strobe <= 0;
        if (vif.rst_n !== 1'b1) begin
          idle();
          gap_left = 0;
          pace_left = 0;
          prev_active = 0;
          continue;
        end
        if (gap_left > 0) begin
          idle();
          gap_left--;
          if (gap_left == 0) begin
            vif.time_strobe <= 1;
            strobes_sent++;
          end
          continue;
        end
        if (pos >= limit) begin
          idle();
          continue;
        end
        if (strobe_gap.exists(pos) && !strobe_done.exists(pos)) begin
          strobe_done[pos] = 1;
          idle();
          vif.time_strobe <= 1;
          strobes_sent++;
          gap_left = strobe_gap[pos];
          continue;
        end
        if (pace_left > 0) begin
          idle();
          pace_left--;
          continue;
        end
        if (beats[pos].tuser[3] && (!prev_active || prev_last || prev_link != beats[pos].tuser[2:0]))
          slot_beats = 0;
        if (beats[pos].tuser[3]) slot_beats++;
        prev_active = beats[pos].tuser[3];
        prev_last   = beats[pos].tlast;
        prev_link   = beats[pos].tuser[2:0];
        if (!beats[pos].tuser[3]) pace_left = idle_gap;
        else pace_left = (slot_beats <= start_beats) ? start_gap : beat_gap;
        vif.sample_tvalid <= 1;
        vif.sample_tdata  <= beats[pos].tdata;
        vif.sample_tuser  <= beats[pos].tuser;
        vif.sample_tlast  <= beats[pos].tlast;
        pos++;
      end
    endtask
  endclass

  // Expected records: acquisition fields, acceptable measurement records and injected truth
  class xt_trk_expect;
    xt_scoreboard sb;

    // Acquisition records in order
    longint acq_fields[$][10];

    // Measurement expectations
    longint meas_time[$];
    int meas_link[$];
    int meas_mode[$];
    int meas_first[$];
    int meas_count[$];
    bit meas_matched[$];
    int meas_index[string];
    bit [63:0] alt0[$];
    bit [63:0] alt1[$];
    bit [63:0] alt2[$];
    bit [63:0] alt3[$];

    // Truth at settled strobes
    int truth_index[string];
    longint truth_phase[$];
    longint truth_length[$];
    longint truth_tol[$];
    longint truth_fcw[$];
    longint truth_ftol[$];
    longint truth_rate[$];
    longint truth_rtol[$];
    int truth_k[$];
    int truth_state[$];

    // Carrier word that a record with carrier lock must be near, and the distance allowed
    int alias_index[string];
    longint alias_fcw[$];
    longint alias_tol[$];
    int alias_locked;

    // Records that match none of their model contexts, and settled records off the injected signal
    int meas_mismatches;
    int truth_misses;

    int overlaps;
    bit epoch_break[int];
    real worst[int];
    real square_sum[int];
    real error_sum[int];
    int worst_count[int];
    real worst_limit[int];

    function new(xt_scoreboard sb);
      this.sb = sb;
    endfunction

    static function string key(longint time_value, int link);
      return $sformatf("%0h_%0d", time_value, link);
    endfunction

    function automatic bit load(string path);
      int fd = $fopen(path, "r");
      string kind;
      if (fd == 0) return 0;
      while ($fscanf(
          fd, "%s", kind
      ) == 1) begin
        if (kind == "acq") begin
          longint f[10];
          void'($fscanf(
              fd,
              "%d %d %h %h %h %d %h %h %h %h",
              f[0],
              f[1],
              f[2],
              f[3],
              f[4],
              f[5],
              f[6],
              f[7],
              f[8],
              f[9]
          ));
          acq_fields.push_back(f);
        end else if (kind == "meas") begin
          longint t;
          int link, mode, count;
          void'($fscanf(fd, "%h %d %d %d", t, link, mode, count));
          meas_index[key(t, link)] = meas_time.size();
          meas_time.push_back(t);
          meas_link.push_back(link);
          meas_mode.push_back(mode);
          meas_first.push_back(alt0.size());
          meas_count.push_back(count);
          meas_matched.push_back(0);
          for (int a = 0; a < count; a++) begin
            bit [63:0] b0, b1, b2, b3;
            void'($fscanf(fd, "%h %h %h %h", b0, b1, b2, b3));
            alt0.push_back(b0);
            alt1.push_back(b1);
            alt2.push_back(b2);
            alt3.push_back(b3);
          end
        end else if (kind == "truth") begin
          longint t, phase, length, tol, fcw, ftol, rate, rtol;
          int link, k, state;
          void'($fscanf(
              fd,
              "%h %d %h %h %h %h %h %h %h %d %d",
              t,
              link,
              phase,
              length,
              tol,
              fcw,
              ftol,
              rate,
              rtol,
              k,
              state
          ));
          truth_index[key(t, link)] = truth_phase.size();
          truth_phase.push_back(phase);
          truth_length.push_back(length);
          truth_tol.push_back(tol);
          truth_fcw.push_back(fcw);
          truth_ftol.push_back(ftol);
          truth_rate.push_back(rate);
          truth_rtol.push_back(rtol);
          truth_k.push_back(k);
          truth_state.push_back(state);
        end else if (kind == "alias") begin
          longint t, fcw, tol;
          int link;
          void'($fscanf(fd, "%h %d %h %h", t, link, fcw, tol));
          alias_index[key(t, link)] = alias_fcw.size();
          alias_fcw.push_back(fcw);
          alias_tol.push_back(tol);
        end else if (kind == "overlaps") begin
          void'($fscanf(fd, "%d", overlaps));
        end else begin
          sb.check(0, {"unknown expectation line ", kind});
          break;
        end
      end
      $fclose(fd);
      return 1;
    endfunction

    // Physics of one record against the injected signal
    function automatic void check_truth(int t, bit [63:0] rec[4]);
      longint modulus = truth_length[t] << 32;
      longint phase = (longint'(rec[1][56:32]) << 32) | longint'(rec[1][31:0]);
      longint error = phase - truth_phase[t];
      longint signed_error;
      int fcw_error = int'(rec[2][31:0] - 32'(truth_fcw[t]));
      longint rate_error = longint'(rec[3][63:30]) - truth_rate[t];
      real in_steps;
      int k = truth_k[t];
      if (error > modulus / 2) error -= modulus;
      if (error < -modulus / 2) error += modulus;
      signed_error = error;
      if (error < 0) error = -error;
      in_steps = real'(error) / real'(longint'(1) << 24);
      if (!worst.exists(k)) begin
        worst[k] = 0.0;
        square_sum[k] = 0.0;
        error_sum[k] = 0.0;
        worst_count[k] = 0;
      end
      if (in_steps > worst[k]) worst[k] = in_steps;
      square_sum[k] += in_steps * in_steps;
      error_sum[k] += real'(signed_error) / real'(longint'(1) << 24);
      worst_count[k]++;
      worst_limit[k] = real'(truth_tol[t]) / real'(longint'(1) << 24);
      sb.check(error <= truth_tol[t], $sformatf(
               "link %0d at %0d: code phase %.3f/256 chip from the injected delay, limit %.3f",
               rec[0][55:53],
               rec[0][47:0],
               in_steps,
               worst_limit[k]
               ));
      if (fcw_error < 0) fcw_error = -fcw_error;
      sb.check(fcw_error <= truth_ftol[t], $sformatf(
               "link %0d at %0d: carrier word %0d from the injected %0d",
               rec[0][55:53],
               rec[0][47:0],
               fcw_error,
               truth_fcw[t]
               ));
      if (rate_error < 0) rate_error = -rate_error;
      sb.check(rate_error <= truth_rtol[t], $sformatf(
               "link %0d at %0d: code rate %0d from the injected %0d",
               rec[0][55:53],
               rec[0][47:0],
               rate_error,
               truth_rate[t]
               ));
      // Settled links hold track with both locks
      if (truth_state[t] >= 0)
        sb.check(rec[0][52:50] == 3'(truth_state[t]) && rec[3][17] && rec[3][16], $sformatf(
                 "link %0d at %0d: state %0d, code lock %0d, carrier lock %0d, expected state %0d with both locks",
                 rec[0][55:53],
                 rec[0][47:0],
                 rec[0][52:50],
                 rec[3][17],
                 rec[3][16],
                 truth_state[t]
                 ));
    endfunction

    function automatic void check_acq(int number, bit [63:0] rec[4]);
      string what;
      if (number >= acq_fields.size()) begin
        sb.check(0, $sformatf(
                 "unexpected acquisition record of link %0d state %0d", rec[0][55:53], rec[0][50:48]
                 ));
        return;
      end
      what = $sformatf("acquisition record %0d", number);
      sb.check_eq(rec[0][55:53], acq_fields[number][0], {what, " link"});
      sb.check_eq(rec[0][50:48], acq_fields[number][1], {what, " state"});
      sb.check_eq(rec[0][47:0], acq_fields[number][2], {what, " capture time"});
      sb.check_eq(rec[1][63:32], acq_fields[number][3], {what, " carrier word"});
      sb.check_eq(rec[1][31:24], acq_fields[number][4], {what, " bin"});
      sb.check_eq(rec[1][18:16], acq_fields[number][5], {what, " Ns"});
      sb.check_eq(rec[1][15:8], acq_fields[number][6], {what, " segment"});
      sb.check_eq(rec[2][32:8], acq_fields[number][7], {what, " chips"});
      sb.check_eq(rec[2][7:0], acq_fields[number][8], {what, " fraction"});
      sb.check_eq(rec[3][31:0], acq_fields[number][9], {what, " metric"});
    endfunction

    function automatic void check_meas(bit [63:0] rec[4]);
      longint t = longint'(rec[0][47:0]);
      int link = rec[0][55:53];
      string k = key(t, link);
      int e;
      bit found = 0;
      bit [63:0] mask;
      if (!meas_index.exists(k)) begin
        sb.check(0, $sformatf(
                 "unexpected measurement record of link %0d at strobe time %0d", link, t));
        return;
      end
      e = meas_index[k];
      sb.check(!meas_matched[e], $sformatf("one record of link %0d at strobe time %0d", link, t));
      meas_matched[e] = 1;
      mask = (meas_mode[e] & 2) ? ~OVERLAP_BIT : ~64'h0;
      for (int a = meas_first[e]; a < meas_first[e] + meas_count[e]; a++) begin
        if ((rec[0] & mask) == (alt0[a] & mask) && rec[1] == alt1[a] && rec[2] == alt2[a] &&
            rec[3] == alt3[a])
          found = 1;
      end
      sb.check(found, $sformatf(
               "record of link %0d at %0d matches one of %0d model contexts", link, t, meas_count[e]
               ));
      if (!found) begin
        meas_mismatches++;
        $display("  got      %016h %016h %016h %016h", rec[0], rec[1], rec[2], rec[3]);
        for (int a = meas_first[e]; a < meas_first[e] + meas_count[e]; a++)
        $display("  expected %016h %016h %016h %016h", alt0[a], alt1[a], alt2[a], alt3[a]);
      end
      if (truth_index.exists(k)) begin
        int errors_before = sb.errors;
        check_truth(truth_index[k], rec);
        if (sb.errors != errors_before) truth_misses++;
      end
      if (alias_index.exists(k) && rec[3][16]) check_alias(alias_index[k], rec);
    endfunction

    // A record with carrier lock must carry a word nearer the true carrier than any alias
    function automatic void check_alias(int a, bit [63:0] rec[4]);
      int error = int'(rec[2][31:0] - 32'(alias_fcw[a]));
      if (error < 0) error = -error;
      alias_locked++;
      sb.check(error <= alias_tol[a], $sformatf(
               "link %0d at %0d: carrier lock with carrier word %0d from the true %0d, limit %0d",
               rec[0][55:53],
               rec[0][47:0],
               error,
               alias_fcw[a],
               alias_tol[a]
               ));
    endfunction

    // Compare every received record and report the ranging figures
    function automatic void check_all(ref bit [63:0] records[$][4]);
      int acq_count = 0;
      int meas_count_seen = 0;
      int overlap_flags = 0;
      longint prev_time = -1;
      int prev_link = -1;
      foreach (records[r]) begin
        bit [63:0] rec[4] = records[r];
        // The sample counter restarts at a reset
        if (epoch_break.exists(r)) prev_time = -1;
        if (rec[0][63:56] == 8'h41) begin
          check_acq(acq_count, rec);
          acq_count++;
        end else if (rec[0][63:56] == 8'h54) begin
          longint t = longint'(rec[0][47:0]);
          int link = rec[0][55:53];
          sb.check(t >= prev_time, $sformatf("records in strobe order at strobe time %0d", t));
          if (t == prev_time)
            sb.check(link > prev_link, $sformatf("records of strobe %0d in link order", t));
          prev_time = t;
          prev_link = link;
          if (rec[0][49]) overlap_flags++;
          check_meas(rec);
          meas_count_seen++;
        end else sb.check(0, $sformatf("record type 0x%02h", rec[0][63:56]));
      end
      sb.check_eq(acq_count, acq_fields.size(), "acquisition records");
      foreach (meas_time[e]) begin
        if (!(meas_mode[e] & 1))
          sb.check(meas_matched[e], $sformatf(
                   "record of link %0d at strobe time %0d received", meas_link[e], meas_time[e]));
      end
      sb.check_eq(overlap_flags, overlaps, "records with the overlap flag");
      if (alias_fcw.size() > 0)
        $display("%0d of %0d alias-checked records with carrier lock near the true carrier",
                 alias_locked, alias_fcw.size());
      $display("%0d measurement records and %0d acquisition records checked against the model",
               meas_count_seen, acq_count);
      $display("%0d measurement records differ from every model context, %0d settled records miss the injected signal",
               meas_mismatches, truth_misses);
      foreach (worst[k])
      $display(
          "ranging K %0d: worst error %.3f/256 chip, mean %.3f, rms %.3f over %0d records (limit %.3f)",
          k,
          worst[k],
          error_sum[k] / worst_count[k],
          $sqrt(
              square_sum[k] / worst_count[k]
          ),
          worst_count[k],
          worst_limit[k]
      );
    endfunction
  endclass

endpackage
