// Coefficient bank cover points

module bgt_bank_cover (
    input logic clk,
    input logic rst_n,
    input logic load_clamped,
    input logic load_meets_update
);

  load_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) load_clamped);
  load_with_update :
  cover property (@(posedge clk) disable iff (!rst_n) load_meets_update);

endmodule

bind bgt_coef_bank bgt_bank_cover u_bank_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_clamped     (reg_bank_load && reg_bank_clamp_unused),
    .load_meets_update(reg_bank_load && ((reg_bank_hit & lms_bank_update & ADAPTIVE) != '0))
);

bind bgt_cancel_bank bgt_bank_cover u_bank_cover (
    .clk              (clk),
    .rst_n            (rst_n),
    .load_clamped     (reg_cbk_coef_req.load && reg_cbk_clamp_unused),
    .load_meets_update((reg_cbk_write & lms_cbk_write) != '0)
);
