// Pair cover points

module bgt_pair_cover
  import bgt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input pair_config_t             reg_pair_config,
    input logic         [LANES-1:0] txh_reg_illegal,
    input logic         [LANES-1:0] ec_reg_clamp,
    input logic         [LANES-1:0] nx_reg_clamp
);

  // Deskew values
  covergroup deskew_cg @(posedge clk);
    delay: coverpoint reg_pair_config.deskew iff (rst_n) {bins value[] = {[0 : DESKEW_MAX]};}
  endgroup

  deskew_cg deskew_cg_inst = new();

  // Canceller clamps and illegal codes
  echo_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) ec_reg_clamp != '0);
  next_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) nx_reg_clamp != '0);
  illegal_tx_code :
  cover property (@(posedge clk) disable iff (!rst_n) txh_reg_illegal != '0);

endmodule

bind bgt_pair bgt_pair_cover u_pair_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_pair_config(reg_pair_config),
    .txh_reg_illegal(txh_reg_illegal),
    .ec_reg_clamp   (ec_reg_clamp),
    .nx_reg_clamp   (nx_reg_clamp)
);
