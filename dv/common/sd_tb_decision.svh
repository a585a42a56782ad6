// First bank decision at or after clock t. The including module declares
// decision_base and decision_period, because each bench sets them per test.
function automatic longint next_decision(input longint t);
  longint k;
  k = (t <= decision_base) ? 0 : (t - decision_base + decision_period - 1) / decision_period;
  return decision_base + k * decision_period;
endfunction
