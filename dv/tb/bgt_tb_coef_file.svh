// Coefficient set from the double-precision model

class bgt_tb_coef_file;
  int afe_phase;
  int afe_gain;
  int delay[NUM_PAIRS];
  int deskew[NUM_PAIRS];
  int echo_shift[NUM_PAIRS];
  int next_shift[NUM_PAIRS];
  int gain[NUM_PAIRS];
  int ffe[NUM_PAIRS][FFE_TAPS];
  int echo[NUM_PAIRS][EC_TAPS];
  int next[NUM_PAIRS][NEXT_FILTERS][NEXT_TAPS];
  int dfe[NUM_PAIRS][DFE_TAPS];
  real metric[string];

  function bit load(string file_path);
    int fd;
    int pair;
    int filter;
    int tap;
    real value;
    string key;
    fd = $fopen(file_path, "r");
    if (fd == 0) begin
      $display("bgt_tb: cannot open coefficient file %s", file_path);
      return 0;
    end
    forever begin
      if ($fscanf(fd, "%s %d %d %d %e", key, pair, filter, tap, value) != 5) begin
        $display("bgt_tb: coefficient file %s ends without an end line", file_path);
        $fclose(fd);
        return 0;
      end
      if (key == "end") break;
      case (key)
        "afe_phase": afe_phase = int'(value);
        "afe_gain": afe_gain = int'(value);
        "delay": delay[pair] = int'(value);
        "deskew": deskew[pair] = int'(value);
        "echo_shift": echo_shift[pair] = int'(value);
        "next_shift": next_shift[pair] = int'(value);
        "gain": gain[pair] = int'(value);
        "ffe": ffe[pair][tap] = int'(value);
        "echo": echo[pair][tap] = int'(value);
        "next": next[pair][filter][tap] = int'(value);
        "dfe": dfe[pair][tap] = int'(value);
        default: metric[$sformatf("%s %0d", key, pair)] = value;
      endcase
    end
    $fclose(fd);
    return 1;
  endfunction

  function bit has_metric(string name, int pair);
    return metric.exists($sformatf("m_%s %0d", name, pair));
  endfunction

  function real get_metric(string name, int pair);
    string key;
    key = $sformatf("m_%s %0d", name, pair);
    if (!metric.exists(key)) return 0.0;
    return metric[key];
  endfunction

  function int word(int unit, int pair, int filter, int tap);
    case (unit)
      0: return echo[pair][tap];
      1: return next[pair][filter][tap];
      2: return ffe[pair][tap];
      3: return dfe[pair][tap];
      default: return gain[pair];
    endcase
  endfunction

  function void set_word(int unit, int pair, int filter, int tap, int value);
    case (unit)
      0: echo[pair][tap] = value;
      1: next[pair][filter][tap] = value;
      2: ffe[pair][tap] = value;
      3: dfe[pair][tap] = value;
      default: gain[pair] = value;
    endcase
  endfunction

  function bgt_tb_coef_file copy();
    bgt_tb_coef_file twin;
    twin = new();
    twin.afe_phase = afe_phase;
    twin.afe_gain = afe_gain;
    twin.delay = delay;
    twin.deskew = deskew;
    twin.echo_shift = echo_shift;
    twin.next_shift = next_shift;
    twin.gain = gain;
    twin.ffe = ffe;
    twin.echo = echo;
    twin.next = next;
    twin.dfe = dfe;
    twin.metric = metric;
    return twin;
  endfunction

  function int unsigned cancel_shift_word();
    int unsigned word = 0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) word |= cancel_shift_pair(pair, echo_shift[pair], next_shift[pair]);
    return word;
  endfunction

  // Used values of the FFE taps and the gain trim
  function real ffe_used(int pair, int tap);
    return real'(round_shift(longint'(ffe[pair][tap]), FFE_DROP));
  endfunction

  function real gain_used(int pair);
    return real'(round_shift(longint'(gain[pair]), GAIN_DROP));
  endfunction

endclass
