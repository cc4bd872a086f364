// Saturating event count

`ifndef XT_COUNT_W
`define XT_COUNT_W 32
`endif

// Count one event, hold at the maximum, restart on a clear. Each module that
// keeps a counter includes this inside its body, so the function itself has
// no include guard.
function [`XT_COUNT_W-1:0] count_step;
  input [`XT_COUNT_W-1:0] count;
  input event_pulse;
  input clear;
  begin
    if (clear) count_step = {{(`XT_COUNT_W - 1) {1'b0}}, event_pulse};
    else if (event_pulse && (count != {`XT_COUNT_W{1'b1}})) count_step = count + 1'b1;
    else count_step = count;
  end
endfunction
