// Link-partner transmitter

class bgt_tb_partner;
  partner_mode_e mode;
  bit force_silent;
  longint next_index;
  int symbols[NUM_PAIRS][SYMBOL_HISTORY];
  int level_count[5];
  bgt_tb_rng rng;

  // Symbol clock: the partner sends symbol m at m * T_L, with
  // T_L = T_f * (1 + frequency_offset_ppm * 1e-6)
  real frequency_offset_ppm;
  real applied_ppm;
  real period_ratio;
  real anchor_local;
  real anchor_partner;
  real arrival_offset;

  function new(bgt_tb_rng generator);
    rng = generator;
    mode = PARTNER_SILENT;
    force_silent = 1'b0;
    next_index = 0;
    frequency_offset_ppm = 0.0;
    applied_ppm = 0.0;
    period_ratio = 1.0;
    anchor_local = 0.0;
    anchor_partner = 0.0;
    arrival_offset = 0.0;
    foreach (symbols[pair, index]) symbols[pair][index] = 0;
    foreach (level_count[level]) level_count[level] = 0;
  endfunction

  function int draw();
    int pick;
    if (force_silent) return 0;
    case (mode)
      PARTNER_PAM5: return rng.range(-2, 2);
      PARTNER_TRAINING: begin
        pick = rng.range(0, 3);
        return (pick == 0) ? -2 : (pick == 3) ? 2 : 0;
      end
      default: return 0;
    endcase
  endfunction

  // Send every symbol up to the given index into the channel
  function void advance(longint last_index, bgt_tb_channel channel);
    int symbol;
    while (next_index <= last_index) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        symbol = draw();
        symbols[pair][int'(next_index&SYMBOL_HISTORY_MASK)] = symbol;
        channel.push_partner(pair, next_index, real'(symbol));
        level_count[symbol+2]++;
      end
      next_index++;
    end
  endfunction

  // Symbol sent on a pair, or -99 where it is unknown or older than depth
  function int symbol(int pair, longint index, int depth = HISTORY);
    if (index < 0 || index >= next_index || index <= next_index - 64'(depth)) return -99;
    return symbols[pair][int'(index&SYMBOL_HISTORY_MASK)];
  endfunction

  // Partner time, in partner symbols, of a local time in follower symbols.
  // A change of the offset restarts the mapping where it stands, so that the
  // partner clock never jumps.
  function real partner_time(real local_time);
    if (frequency_offset_ppm != applied_ppm) begin
      anchor_partner = anchor_partner + (local_time - anchor_local) * period_ratio;
      anchor_local = local_time;
      period_ratio = 1.0 / (1.0 + frequency_offset_ppm * 1.0e-6);
      applied_ppm = frequency_offset_ppm;
    end
    return anchor_partner + (local_time - anchor_local) * period_ratio + arrival_offset;
  endfunction

  // Move the partner's clock forward by less than one symbol, so that its
  // symbol instants fall on the local ones. A pending change of the offset
  // is applied first. Call it only while the partner is silent.
  function void align_clock(real local_time);
    real lead;
    lead = partner_time(local_time) - local_time;
    arrival_offset += $ceil(lead) - lead;
  endfunction

endclass
