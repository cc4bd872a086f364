// Job queue testbench events
package xt_queue_pkg;

  typedef enum int {
    EV_ARM,
    EV_START,
    EV_DONE,
    EV_DROP,
    EV_CAP_ABORT,
    EV_CELL,
    EV_GRANT,
    EV_VERIFY_ABORT,
    EV_VDONE,
    EV_RESULT,
    EV_JOB_ABORT,
    EV_PREP_PENDING
  } event_e;

  typedef struct {
    event_e kind;
    longint cycle;
    longint samples;
    int     link;
    longint value;
    int     bin;
    int     step;
    bit     flag;
  } seq_event_t;

  // Filled by the sequencer monitor, read by the testbench
  seq_event_t events[$];
  longint cycle_now;
  longint samples_now;
  int owner_violations;

  function automatic string event_name(event_e kind);
    case (kind)
      EV_ARM: return "arm";
      EV_START: return "capture start";
      EV_DONE: return "capture done";
      EV_DROP: return "capture drop";
      EV_CAP_ABORT: return "capture abort";
      EV_CELL: return "cell";
      EV_GRANT: return "verify grant";
      EV_VERIFY_ABORT: return "verify abort";
      EV_VDONE: return "verify done";
      EV_RESULT: return "result";
      EV_JOB_ABORT: return "job abort";
      EV_PREP_PENDING: return "product descriptor pending";
      default: return "?";
    endcase
  endfunction

  function automatic void log_event(event_e kind, int link, longint value, int bin = 0,
                                    int step = 0, bit flag = 0);
    seq_event_t e;
    e.kind = kind;
    e.cycle = cycle_now;
    e.samples = samples_now;
    e.link = link;
    e.value = value;
    e.bin = bin;
    e.step = step;
    e.flag = flag;
    events.push_back(e);
  endfunction

  function automatic int count_events(event_e kind, int link = -1);
    int n = 0;
    foreach (events[i]) if (events[i].kind == kind && (link < 0 || events[i].link == link)) n++;
    return n;
  endfunction

  // Print the last events, for a watchdog or a failed check
  function automatic void dump_events(int last = 24);
    int first = (events.size() > last) ? events.size() - last : 0;
    $display("last %0d of %0d sequencer events:", events.size() - first, events.size());
    for (int i = first; i < events.size(); i++)
    $display(
        "  cycle %0d samples %0d: %s link %0d value %0d bin %0d step %0d flag %0d",
        events[i].cycle,
        events[i].samples,
        event_name(
            events[i].kind
        ),
        events[i].link,
        events[i].value,
        events[i].bin,
        events[i].step,
        events[i].flag
    );
  endfunction

endpackage
