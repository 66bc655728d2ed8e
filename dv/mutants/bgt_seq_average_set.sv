// Sequencer averages as the sequencer sets them

module bgt_seq_average_set
  import bgt_pkg::*;
(
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic     [          LANES-1:0][ ERR_W-1:0] pair_set_error,
    input  logic     [          LANES-1:0][CODE_W-1:0] pair_set_decision,
    input  logic     [          LANES-1:0][SOFT_W-1:0] pair_set_residual,
    input  logic     [AVERAGE_SHIFT_W-1:0]             reg_set_shift,
    input  logic                                       seq_set_enable,
    input  logic                                       seq_set_clear,
    output average_t [                2:0]             set_seq_value
);

  bgt_seq_average #(
      .SAMPLE_W   (ERR_W),
      .SCALE_SHIFT(AVERAGE_FRAC),
      .CLEAR_VALUE(AVERAGE_MAX)
  ) u_mse (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_avg_sample(pair_set_error),
      .reg_avg_shift  (reg_set_shift),
      .seq_avg_enable (seq_set_enable),
      .seq_avg_clear  (seq_set_clear),
      .avg_seq_value  (set_seq_value[0])
  );

  bgt_seq_average #(
      .SAMPLE_W   (CODE_W),
      .SCALE_SHIFT(2 * SOFT_FRAC + AVERAGE_FRAC),
      .CLEAR_VALUE('0)
  ) u_signal (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_avg_sample(pair_set_decision),
      .reg_avg_shift  (reg_set_shift),
      .seq_avg_enable (seq_set_enable),
      .seq_avg_clear  (seq_set_clear),
      .avg_seq_value  (set_seq_value[1])
  );

  bgt_seq_average #(
      .SAMPLE_W   (SOFT_W),
      .SCALE_SHIFT(AVERAGE_FRAC),
      .CLEAR_VALUE('0)
  ) u_residual (
      .clk            (clk),
      .rst_n          (rst_n),
      .pair_avg_sample(pair_set_residual),
      .reg_avg_shift  (reg_set_shift),
      .seq_avg_enable (seq_set_enable),
      .seq_avg_clear  (seq_set_clear),
      .avg_seq_value  (set_seq_value[2])
  );

endmodule
