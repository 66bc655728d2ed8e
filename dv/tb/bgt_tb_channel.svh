// Cable channel model

class bgt_tb_channel;
  real length_m;
  real level_lsb;
  real noise_rms;
  real adc_noise_rms;
  int echo_latency;
  real arrival_ui[NUM_PAIRS];

  // Tables are phase-major: entry phase * taps + tap
  int il_taps;
  int fext_taps;
  int echo_taps;
  int next_taps;
  real il_table[NUM_PAIRS][];
  real fext_table[NUM_PAIRS][NUM_PAIRS][];
  real echo_table[NUM_PAIRS][];
  real next_table[NUM_PAIRS][NUM_PAIRS][];

  // Line histories: partner symbols by symbol index, local DAC levels by port time
  real partner_history[NUM_PAIRS][HISTORY];
  real local_history[NUM_PAIRS][HISTORY];

  bit partner_on;
  bit echo_on;
  bit next_on;
  bit fext_on;
  bit noise_on;
  bgt_tb_rng rng;

  // Stimulus levels and the echo-path change of a replug
  real partner_scale;
  real fext_scale;
  real noise_scale;
  real echo_scale;
  int echo_delay;

  function new(bgt_tb_rng generator);
    rng = generator;
    partner_on = 1;
    echo_on = 1;
    next_on = 1;
    fext_on = 1;
    noise_on = 1;
    partner_scale = 1.0;
    fext_scale = 1.0;
    noise_scale = 1.0;
    echo_scale = 1.0;
    echo_delay = 0;
    adc_noise_rms = 0.0;
    foreach (arrival_ui[pair]) arrival_ui[pair] = 0.0;
    clear();
  endfunction

  function void clear();
    foreach (partner_history[pair, index]) partner_history[pair][index] = 0.0;
    foreach (local_history[pair, index]) local_history[pair][index] = 0.0;
  endfunction

  function bit load(string file_path);
    int fd;
    int count;
    int first;
    int second;
    int taps;
    real value;
    real entry;
    string key;
    real values[];
    fd = $fopen(file_path, "r");
    if (fd == 0) begin
      $display("bgt_tb: cannot open channel file %s", file_path);
      return 0;
    end
    forever begin
      count = $fscanf(fd, "%s %d %d %e", key, first, second, value);
      if (count != 4) begin
        $display("bgt_tb: channel file %s ends without an end line", file_path);
        $fclose(fd);
        return 0;
      end
      if (key == "end") break;
      if (key == "il" || key == "echo" || key == "next" || key == "fext") begin
        taps   = int'(value);
        values = new[PHASES * taps];
        for (int index = 0; index < PHASES * taps; index++) begin
          if ($fscanf(fd, "%e", entry) != 1) begin
            $display("bgt_tb: channel file %s is truncated", file_path);
            $fclose(fd);
            return 0;
          end
          values[index] = entry;
        end
        case (key)
          "il": begin
            il_taps = taps;
            il_table[first] = values;
          end
          "fext": begin
            fext_taps = taps;
            fext_table[first][second] = values;
          end
          "echo": begin
            echo_taps = taps;
            echo_table[first] = values;
          end
          default: begin
            next_taps = taps;
            next_table[first][second] = values;
          end
        endcase
      end else begin
        case (key)
          "length": length_m = value;
          "level_lsb": level_lsb = value;
          "noise_rms": noise_rms = value;
          "adc_noise_rms": adc_noise_rms = value;
          "arrival_ui": arrival_ui[first] = value;
          "echo_latency": echo_latency = int'(value);
          default: ;
        endcase
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  function void push_partner(int pair, longint index, real level);
    partner_history[pair][int'(index&HISTORY_MASK)] = level;
  endfunction

  function void push_local(int pair, longint port_time, real level);
    local_history[pair][int'(port_time&HISTORY_MASK)] = level;
  endfunction

  // Sum a partner path at an interpolator position that may lie outside one UI
  function real partner_path(int pair, int source, longint index, int position);
    int base;
    longint newest;
    real sum;
    newest = index + 64'(position >>> 7);
    sum = 0.0;
    if (source == pair) begin
      base = (position & (PHASES - 1)) * il_taps;
      for (int tap = 0; tap < il_taps; tap++)
      sum += il_table[pair][base+tap] * partner_history[source][int'((newest - 64'(tap)) & HISTORY_MASK)];
    end else begin
      base = (position & (PHASES - 1)) * fext_taps;
      for (int tap = 0; tap < fext_taps; tap++)
      sum += fext_table[pair][source][base+tap]
            * partner_history[source][int'((newest - 64'(tap)) & HISTORY_MASK)];
    end
    return sum;
  endfunction

  // Sum an echo or NEXT path, driven by the DAC port history
  function real local_path(int pair, int source, longint index, int position);
    int lag;
    int base;
    longint newest;
    real sum;
    lag = (position >>> 7) - echo_latency + 2 * DAC_LATENCY - echo_delay;
    newest = index + 64'(lag);
    sum = 0.0;
    if (source == pair) begin
      base = (position & (PHASES - 1)) * echo_taps;
      for (int tap = 0; tap < echo_taps; tap++)
      sum += echo_table[pair][base+tap] * local_history[source][int'((newest - 64'(tap)) & HISTORY_MASK)];
    end else begin
      base = (position & (PHASES - 1)) * next_taps;
      for (int tap = 0; tap < next_taps; tap++)
      sum += next_table[pair][source][base+tap]
            * local_history[source][int'((newest - 64'(tap)) & HISTORY_MASK)];
    end
    return sum;
  endfunction

  // Partner signal and FEXT at a partner time in symbols, between two phase codes
  function real far_end(int pair, real partner_time);
    longint index;
    real code;
    int position;
    real weight;
    real value;
    index = longint'($floor(partner_time));
    code = (partner_time - real'(index)) * real'(PHASES);
    position = int'($floor(code));
    weight = code - real'(position);
    value = far_end_at(pair, index, position);
    if (weight > 0.0)
      value = (1.0 - weight) * value + weight * far_end_at(pair, index, position + 1);
    return value;
  endfunction

  function real far_end_at(int pair, longint index, int position);
    real value;
    value = partner_path(pair, pair, index, position);
    if (fext_on)
      for (int source = 0; source < NUM_PAIRS; source++)
      if (source != pair) value += fext_scale * partner_path(pair, source, index, position);
    return value;
  endfunction

  // ADC input of one pair at nominal gain, in ADC LSB. The echo and NEXT are
  // taken at the local position and the far end at the partner time.
  function real sample (int pair, longint index, int position, real partner_time);
    real value;
    value = 0.0;
    if (partner_on) value += partner_scale * far_end(pair, partner_time);
    if (echo_on) value += echo_scale * local_path(pair, pair, index, position);
    if (next_on)
      for (int source = 0; source < NUM_PAIRS; source++)
      if (source != pair) value += echo_scale * local_path(pair, source, index, position);
    if (noise_on) value += noise_scale * noise_rms * rng.gauss();
    return value;
  endfunction

  // Noise added at the ADC after the AFE gain
  // Channels without it draw no random number here, so their stimulus does
  // not depend on this noise.
  function real adc_noise();
    if (adc_noise_rms == 0.0 || !noise_on) return 0.0;
    return noise_scale * adc_noise_rms * rng.gauss();
  endfunction

  // Largest two neighbouring taps of a pair's far-end response at a partner
  // phase, in levels, as the pulse samples that the pair sees there
  function void pulse_samples(int pair, real phase, output real first, output real second);
    int row;
    int best;
    row = int'($floor(phase * real'(PHASES))) & (PHASES - 1);
    best = 0;
    for (int tap = 1; tap < il_taps - 1; tap++)
      if (il_table[pair][row*il_taps+tap] > il_table[pair][row*il_taps+best]) best = tap;
    if (best > 0 && il_table[pair][row*il_taps+best-1] > il_table[pair][row*il_taps+best+1]) best--;
    first = il_table[pair][row*il_taps+best] / level_lsb;
    second = il_table[pair][row*il_taps+best+1] / level_lsb;
  endfunction

endclass
