// IDEAL CLOCK METER
// Between two words the count less rate times time only falls, so its lowest
// point is just before a word and its highest just after one. Taking both at
// every egress word gives the exact range of the deviation over a window.
class am_tb_pace_meter;
  real rate[CONTEXTS];  // words per cycle of the ideal clock
  bit armed[CONTEXTS];
  bit seen[CONTEXTS];
  real low[CONTEXTS];
  real high[CONTEXTS];
  longint unsigned words[CONTEXTS];
  longint unsigned first_cycle[CONTEXTS];
  longint unsigned last_cycle[CONTEXTS];

  function new();
    foreach (armed[c]) begin
      rate[c]  = 0.0;
      armed[c] = 0;
      clear(c);
    end
  endfunction

  function void clear(int c);
    seen[c] = 0;
    low[c] = 0.0;
    high[c] = 0.0;
    words[c] = 0;
    first_cycle[c] = 0;
    last_cycle[c] = 0;
  endfunction

  // Measuring resumes on the same line after a pause, as long as no word was lost
  function void start(int c, real words_per_cycle);
    rate[c]  = words_per_cycle;
    armed[c] = 1;
  endfunction

  function void pause(int c);
    armed[c] = 0;
  endfunction

  // Called for each egress word with the context's count after it
  function void word(int c, longint unsigned count, longint unsigned cycle);
    real after;
    if (c >= CONTEXTS || !armed[c]) return;
    after = real'(count) - rate[c] * real'(cycle);
    if (!seen[c]) begin
      low[c] = after - 1.0;
      high[c] = after;
      first_cycle[c] = cycle;
      seen[c] = 1;
    end else begin
      if (after - 1.0 < low[c]) low[c] = after - 1.0;
      if (after > high[c]) high[c] = after;
    end
    words[c]++;
    last_cycle[c] = cycle;
  endfunction

  // Half the range of the deviation, which is the distance to the best ideal clock
  function real half_range(int c);
    return seen[c] ? (high[c] - low[c]) / 2.0 : 1.0e9;
  endfunction
endclass
