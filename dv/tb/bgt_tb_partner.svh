// Link-partner transmitter

class bgt_tb_partner;
  partner_mode_e mode;
  real frequency_offset_ppm;
  real drift;
  longint next_index;
  int symbols[NUM_PAIRS][HISTORY];
  int level_count[5];
  bgt_tb_rng rng;

  function new(bgt_tb_rng generator);
    rng = generator;
    mode = PARTNER_SILENT;
    frequency_offset_ppm = 0.0;
    drift = 0.0;
    next_index = 0;
    foreach (symbols[pair, index]) symbols[pair][index] = 0;
    foreach (level_count[level]) level_count[level] = 0;
  endfunction

  function int draw();
    int pick;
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
        symbols[pair][int'(next_index&HISTORY_MASK)] = symbol;
        channel.push_partner(pair, next_index, real'(symbol));
        level_count[symbol+2]++;
      end
      drift += frequency_offset_ppm * 1.0e-6 * PHASES;
      next_index++;
    end
  endfunction

  function int symbol(int pair, longint index);
    if (index < 0 || index >= next_index || index <= next_index - 64'(HISTORY)) return -99;
    return symbols[pair][int'(index&HISTORY_MASK)];
  endfunction

  // Sampling position offset of the partner signal, in 1/128 UI
  function int position_offset();
    return int'($floor(drift));
  endfunction

endclass
