// ADC model

class bgt_tb_adc;
  int  position;
  real gain;
  int  phase_queue[$];
  int  gain_queue [$];
  int  clip_count;
  int  peak;

  function new();
    position = 0;
    gain = 1.0;
    clip_count = 0;
    peak = 0;
  endfunction

  // Record the commands on the port in this cycle
  function void command(int phase_code, int gain_code);
    phase_queue.push_back(phase_code);
    gain_queue.push_back(gain_code);
    if (phase_queue.size() > AFE_COMMAND_DELAY) void'(phase_queue.pop_front());
    if (gain_queue.size() > AFE_COMMAND_DELAY) void'(gain_queue.pop_front());
  endfunction

  // Move one code toward the command of three cycles ago, the shorter way round
  function void step();
    int distance;
    if (phase_queue.size() < AFE_COMMAND_DELAY) return;
    distance = (phase_queue[0] - position) & (PHASES - 1);
    if (distance != 0) position += (distance <= PHASES / 2) ? 1 : -1;
    gain = 2.0 ** ((real'(gain_queue[0]) - 32.0) / 16.0);
  endfunction

  // Quantize one sample to 10 bits with rails
  function int convert(real line_value, output real gained);
    real rounded;
    int  code;
    gained  = line_value * gain;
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
