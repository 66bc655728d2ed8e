// DFE and slicer cover points

module bgt_dfe_cover
  import bgt_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     reg_dfe_training,
    input soft_symbol_t [LANES-1:0] dfe_dsk_soft,
    input logic         [LANES-1:0] dfe_reg_sat,
    input logic         [LANES-1:0] dfe_reg_clamp
);

  logic [LANES-1:0] sat_high;
  logic [LANES-1:0] sat_low;

  initial bgt_cover_pkg::bgt_cover_write_at_exit();

  // Split the saturations by rail
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sat_high[l] = dfe_reg_sat[l] && !dfe_dsk_soft[l][SOFT_W-1];
      sat_low[l]  = dfe_reg_sat[l] && dfe_dsk_soft[l][SOFT_W-1];
    end
  end

  sum_sat_high :
  cover property (@(posedge clk) disable iff (!rst_n) sat_high != '0);
  sum_sat_low :
  cover property (@(posedge clk) disable iff (!rst_n) sat_low != '0);
  dfe_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) dfe_reg_clamp != '0);

  // Symbol sets
  training_set :
  cover property (@(posedge clk) disable iff (!rst_n) reg_dfe_training);
  pam5_set :
  cover property (@(posedge clk) disable iff (!rst_n) !reg_dfe_training);

endmodule

bind bgt_dfe_slicer bgt_dfe_cover u_dfe_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_dfe_training(reg_dfe_training),
    .dfe_dsk_soft    (dfe_dsk_soft),
    .dfe_reg_sat     (dfe_reg_sat),
    .dfe_reg_clamp   (dfe_reg_clamp)
);
