// Statistics counter of the register map

class bgt_event_counter;

  localparam int LIMIT = (1 << COUNTER_W) - 1;

  int          clear_cycle;
  int unsigned settled;
  int unsigned total;
  int          counting_cycles[$];

  function new();
    reset();
  endfunction

  function void reset();
    clear_cycle = 0;
    settled = 0;
    total = 0;
    counting_cycles.delete();
  endfunction

  // Record one event, counted at the end of counting_cycle
  function void add(int counting_cycle);
    counting_cycles.push_back(counting_cycle);
    total++;
  endfunction

  // Drop the events counted before the clear cycle, keep those of the clear cycle itself
  function void clear(int cycle);
    clear_cycle = cycle;
    settled = 0;
  endfunction

  // Fold the events counted up to the end of this cycle
  function void settle(int cycle);
    while (counting_cycles.size() > 0 && counting_cycles[0] <= cycle) begin
      if (counting_cycles[0] >= clear_cycle && settled < LIMIT) settled++;
      void'(counting_cycles.pop_front());
    end
  endfunction

  // Value returned by a read that completes in read_cycle
  function int unsigned value(int read_cycle);
    int unsigned count = settled;
    foreach (counting_cycles[index]) begin
      if (counting_cycles[index] >= clear_cycle && counting_cycles[index] < read_cycle) count++;
    end
    return count > LIMIT ? LIMIT : count;
  endfunction

endclass
