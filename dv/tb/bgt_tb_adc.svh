// AFE and ADC model

class bgt_tb_adc;
  // Interpolator position in 1/128 UI, unwrapped, and the delay of the commands
  int position;
  int command_delay;
  real gain;
  int phase_queue[$];
  int gain_queue[$];

  // Interpolator checks
  // The command check runs only where a test turns it on.
  bit check_commands;
  longint steps_checked;
  longint slew_cycles;
  int wraps_forward;
  int wraps_backward;
  int port_wraps_forward;
  int port_wraps_backward;
  int last_phase_command;
  bit phase_command_seen;
  longint command_jumps;
  longint reset_jumps;
  int largest_reset_jump;

  // Saturation burst, in symbols, and the pairs that it hits
  int burst_symbols;
  int burst_pairs;

  int clip_count;
  int peak;

  function new();
    position = 0;
    command_delay = AFE_COMMAND_DELAY;
    gain = 1.0;
    clip_count = 0;
    peak = 0;
    burst_symbols = 0;
    burst_pairs = 'hF;
    check_commands = 1'b0;
    clear_checks();
  endfunction

  function void clear_checks();
    steps_checked = 0;
    slew_cycles = 0;
    wraps_forward = 0;
    wraps_backward = 0;
    port_wraps_forward = 0;
    port_wraps_backward = 0;
    phase_command_seen = 1'b0;
    command_jumps = 0;
    reset_jumps = 0;
    largest_reset_jump = 0;
  endfunction

  function void set_command_delay(int delay);
    if (delay < 2 || delay > 4) $fatal(1, "bgt_tb: AFE command delay %0d is outside 2 to 4", delay);
    command_delay = delay;
    while (phase_queue.size() > command_delay) void'(phase_queue.pop_front());
    while (gain_queue.size() > command_delay) void'(gain_queue.pop_front());
  endfunction

  // Record the commands on the port in this cycle. A jump of more than one
  // code is allowed only while the block is in reset or leaving it.
  function void command(int phase_code, int gain_code, bit in_reset, output string problem);
    int jump;
    problem = "";
    if (phase_command_seen) begin
      jump = (phase_code - last_phase_command) & (PHASES - 1);
      if (jump > PHASES / 2) jump = jump - PHASES;
      if (jump == 1 && phase_code == 0) port_wraps_forward++;
      if (jump == -1 && phase_code == PHASES - 1) port_wraps_backward++;
      if (jump > 1 || jump < -1) begin
        if (in_reset) begin
          reset_jumps++;
          if (jump < 0) jump = -jump;
          if (jump > largest_reset_jump) largest_reset_jump = jump;
        end else if (check_commands) begin
          command_jumps++;
          problem = $sformatf("dsp_afe_phase jumped from %0d to %0d outside reset",
                              last_phase_command, phase_code);
        end
      end
    end
    last_phase_command = phase_code;
    phase_command_seen = 1'b1;

    phase_queue.push_back(phase_code);
    gain_queue.push_back(gain_code);
    if (phase_queue.size() > command_delay) void'(phase_queue.pop_front());
    if (gain_queue.size() > command_delay) void'(gain_queue.pop_front());
  endfunction

  // Move one code toward the delayed command, the shorter way round and
  // forward on a tie, and count wraps and the cycles spent slewing
  function void step();
    int distance;
    int previous;
    if (phase_queue.size() < command_delay) return;
    distance = (phase_queue[0] - position) & (PHASES - 1);
    previous = position;
    if (distance != 0) position += (distance <= PHASES / 2) ? 1 : -1;
    steps_checked++;
    if (distance > 1 && distance < PHASES - 1) slew_cycles++;
    if ((previous >>> 7) < (position >>> 7)) wraps_forward++;
    if ((previous >>> 7) > (position >>> 7)) wraps_backward++;
    gain = 2.0 ** ((real'(gain_queue[0]) - 32.0) / 16.0);
  endfunction

  // Interpolator code as the AFE holds it
  function int phase_code();
    return position & (PHASES - 1);
  endfunction

  // Quantize one sample to 10 bits with rails, with noise added after the gain
  function int convert(real line_value, output real gained, input real noise = 0.0);
    real rounded;
    int  code;
    gained  = line_value * gain + noise;
    rounded = $floor(gained + 0.5);
    if (rounded > 511.0) code = 511;
    else if (rounded < -512.0) code = -512;
    else code = int'(rounded);
    if (code == 511 || code == -512) clip_count++;
    if (code > peak) peak = code;
    if (-code > peak) peak = -code;
    return code;
  endfunction

endclass
