// Statistics counter with a latency window

// The interface does not fix the cycles from an event to its counter, so each
// event may arrive in any of SLACK + 1 cycles from its nominal cycle. A read
// then accepts every value between the events that have surely arrived and the
// events that may have arrived.
class bgt_event_counter;

  localparam int SLACK = 3;
  localparam int LIMIT = (1 << COUNTER_W) - 1;

  int          clear_cycle;
  int unsigned settled_low;
  int unsigned settled_high;
  int unsigned total;
  int          pending[$];

  function new();
    reset();
  endfunction

  function void reset();
    clear_cycle = 0;
    settled_low = 0;
    settled_high = 0;
    total = 0;
    pending.delete();
  endfunction

  function void add(int nominal_cycle);
    pending.push_back(nominal_cycle);
    total++;
  endfunction

  // Keep the events of the clear cycle, drop the older ones
  function void clear(int cycle);
    clear_cycle = cycle;
    settled_low = 0;
    settled_high = 0;
  endfunction

  // Fold events that have surely arrived by this cycle
  function void settle(int cycle);
    while (pending.size() > 0 && pending[0] + SLACK < cycle) begin
      if (pending[0] >= clear_cycle) settled_low++;
      if (pending[0] + SLACK >= clear_cycle) settled_high++;
      void'(pending.pop_front());
    end
  endfunction

  function void bounds(int read_cycle, output int unsigned low, output int unsigned high);
    settle(read_cycle);
    low = settled_low;
    high = settled_high;
    foreach (pending[index]) begin
      if (pending[index] >= clear_cycle && pending[index] + SLACK < read_cycle) low++;
      if (pending[index] + SLACK >= clear_cycle && pending[index] < read_cycle) high++;
    end
    if (low > LIMIT) low = LIMIT;
    if (high > LIMIT) high = LIMIT;
  endfunction

endclass
