// DAC model

class bgt_tb_dac;
  // One DAC LSB is 1/128 of a PAM5 level on the line
  function real level(int word);
    return real'(word) / 128.0;
  endfunction
endclass
