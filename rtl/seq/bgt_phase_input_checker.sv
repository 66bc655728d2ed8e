// Phase input checker

module bgt_phase_input_checker
  import bgt_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic   [PHASE_CODE_W-1:0] ctl_seq_phase,
    input logic                      ctl_seq_role,
    input phase_e                    seq_phase,
    input phase_e                    seq_phase_next,
    input role_e                     seq_role,
    input logic                      seq_reg_illegal
);

  logic   port_illegal;
  phase_e port_phase;

  assign port_illegal = ctl_seq_phase[PHASE_CODE_W-1];
  assign port_phase   = phase_e'(ctl_seq_phase[$bits(phase_e)-1:0]);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Keep the phase on an illegal code
  a_illegal_event :
  assert property (port_illegal |=> seq_reg_illegal && $stable(seq_phase));

  // Load a legal code
  a_legal_load :
  assert property (!port_illegal |=> !seq_reg_illegal && (seq_phase == $past(port_phase)));

  // Follow the port role only while idle
  a_role_held :
  assert property (seq_phase != PHASE_IDLE |=> $stable(seq_role));

  a_role_follows :
  assert property (seq_phase == PHASE_IDLE |=> seq_role == $past(ctl_seq_role));

  // Announce the phase of the next cycle
  a_phase_next :
  assert property (1'b1 |=> seq_phase == $past(seq_phase_next));

endmodule

bind bgt_phase_input bgt_phase_input_checker u_phase_input_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_seq_phase  (ctl_seq_phase),
    .ctl_seq_role   (ctl_seq_role),
    .seq_phase      (seq_phase),
    .seq_phase_next (seq_phase_next),
    .seq_role       (seq_role),
    .seq_reg_illegal(seq_reg_illegal)
);
