// Training phase input

module bgt_phase_input
  import bgt_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic   [PHASE_CODE_W-1:0] ctl_seq_phase,
    input  logic                      ctl_seq_role,
    output phase_e                    seq_phase,
    output phase_e                    seq_phase_next,
    output role_e                     seq_role,
    output logic                      seq_reg_illegal
);

  logic phase_legal;
  logic role_load;

  // Refuse codes 4 to 7
  assign phase_legal = !ctl_seq_phase[PHASE_CODE_W-1];

  // Follow the port role while idle
  assign role_load   = (seq_phase == PHASE_IDLE);

  // Hold the last legal phase
  assign seq_phase_next = phase_legal ? phase_e'(ctl_seq_phase[$bits(phase_e)-1:0]) : seq_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_phase <= PHASE_IDLE;
    end else begin
      seq_phase <= seq_phase_next;
    end
  end

  // Capture the role
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_role <= ROLE_FOLLOWER;
    end else if (role_load) begin
      seq_role <= role_e'(ctl_seq_role);
    end
  end

  // Flag an illegal code
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_reg_illegal <= 1'b0;
    end else begin
      seq_reg_illegal <= !phase_legal;
    end
  end

endmodule
