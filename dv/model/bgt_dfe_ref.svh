// Serial DFE and slicer of one pair

class bgt_dfe_ref;

  localparam int RING = 64;

  // Symbol streams, indexed by symbol mod RING
  longint early_sum [RING];
  longint cancel_sum[RING];
  int     soft_value[RING];
  int     decision  [RING];
  int     error     [RING];
  int     residual  [RING];
  bit     saturated [RING];

  function new();
    reset();
  endfunction

  function void reset();
    foreach (early_sum[index]) begin
      early_sum[index] = 0;
      cancel_sum[index] = 0;
      soft_value[index] = 0;
      decision[index] = 0;
      error[index] = 0;
      residual[index] = 0;
      saturated[index] = 0;
    end
  endfunction

  function int slot(int symbol);
    return ((symbol % RING) + RING) % RING;
  endfunction

  function int decision_at(int symbol);
    return symbol < 0 ? 0 : decision[slot(symbol)];
  endfunction

  function int soft_at(int symbol);
    return symbol < 0 ? 0 : soft_value[slot(symbol)];
  endfunction

  function int error_at(int symbol);
    return symbol < 0 ? 0 : error[slot(symbol)];
  endfunction

  function int residual_at(int symbol);
    return symbol < 0 ? 0 : residual[slot(symbol)];
  endfunction

  function bit saturated_at(int symbol);
    return symbol < 0 ? 0 : saturated[slot(symbol)];
  endfunction

  // Cycle n+7: canceller sum and the taps read early
  function void early(int n, longint ffe_out[2], longint echo_est[2], longint next_est[2],
                      int taps[DFE_TAPS+1]);
    for (int lane = 0; lane < 2; lane++) begin
      int     symbol = 2 * n + lane;
      longint base = ffe_out[lane] * (1 << SUM_EXTRA_FRAC) - echo_est[lane] - next_est[lane];
      longint partial = base;
      for (int k = 4; k <= DFE_TAPS; k++) partial -= longint'(taps[k]) * decision_at(symbol - k);
      if (lane == 0) partial -= longint'(taps[3]) * decision_at(symbol - 3);
      cancel_sum[slot(symbol)] = base;
      early_sum[slot(symbol)]  = partial;
    end
  endfunction

  // Cycle n+8: loop taps, slicing and error
  function void close(int n, int taps[DFE_TAPS+1], bit training);
    for (int lane = 0; lane < 2; lane++) begin
      int     symbol = 2 * n + lane;
      longint sum = early_sum[slot(symbol)] - longint'(taps[2]) * decision_at(symbol - 2);
      longint unbounded;
      longint value;
      if (lane == 1) sum -= longint'(taps[3]) * decision_at(symbol - 3);
      unbounded = rnd(sum - longint'(taps[1]) * decision_at(symbol - 1), SUM_EXTRA_FRAC);
      value = sat(unbounded, SOFT_W);
      soft_value[slot(symbol)] = int'(value);
      saturated[slot(symbol)] = value != unbounded;
      decision[slot(symbol)] = slice(value, training);
      error[slot(symbol)] = int'(value) - SOFT_LEVEL * decision[slot(symbol)];
      residual[slot(symbol)] = int'(sat(rnd(cancel_sum[slot(symbol)], SUM_EXTRA_FRAC), SOFT_W));
    end
  endfunction

endclass
