// FFE cover points

module bgt_ffe_cover
  import bgt_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input ffe_out_t [LANES-1:0] ffe_dfe_out,
    input logic     [LANES-1:0] ffe_reg_sat,
    input logic     [LANES-1:0] ffe_reg_clamp
);

  logic [LANES-1:0] sat_high;
  logic [LANES-1:0] sat_low;

  // Split the saturations by rail
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sat_high[l] = ffe_reg_sat[l] && !ffe_dfe_out[l][FFE_OUT_W-1];
      sat_low[l]  = ffe_reg_sat[l] && ffe_dfe_out[l][FFE_OUT_W-1];
    end
  end

  ffe_sat_high :
  cover property (@(posedge clk) disable iff (!rst_n) sat_high != '0);
  ffe_sat_low :
  cover property (@(posedge clk) disable iff (!rst_n) sat_low != '0);
  ffe_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) ffe_reg_clamp != '0);

endmodule

bind bgt_ffe bgt_ffe_cover u_ffe_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .ffe_dfe_out  (ffe_dfe_out),
    .ffe_reg_sat  (ffe_reg_sat),
    .ffe_reg_clamp(ffe_reg_clamp)
);
