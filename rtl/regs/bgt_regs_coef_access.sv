// Coefficient command path

module bgt_regs_coef_access
  import bgt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic regs_coef_issue,
    input coef_cmd_e regs_coef_cmd,
    input logic [$bits(coef_unit_e)-1:0] regs_coef_unit,
    input logic [PAIR_IDX_W-1:0] regs_coef_pair,
    input logic [COEF_FILTER_W-1:0] regs_coef_filter,
    input logic [COEF_TAP_W-1:0] regs_coef_tap,
    input logic [COEF_DATA_W-1:0] regs_coef_wdata,
    input logic [NUM_PAIRS-1:0][COEF_SLOTS-1:0][COEF_DATA_W-1:0] pair_coef_rdata,
    output logic coef_regs_addr_valid,
    output logic coef_regs_busy,
    output logic [APB_DATA_W-1:0] coef_regs_rdata,
    output coef_req_t coef_pair_req
);

  logic                         filter_zero;
  coef_slot_e                   issue_slot;
  logic                         request_active_s1;
  logic       [ PAIR_IDX_W-1:0] read_pair_s1;
  coef_slot_e                   read_slot_s1;
  logic                         read_select_s2;
  logic                         busy_s2;
  logic       [COEF_DATA_W-1:0] read_value_s2;

  // Check the address against the unit sizes
  assign filter_zero = (regs_coef_filter == '0);

  always_comb begin
    case (regs_coef_unit)
      COEF_UNIT_ECHO: coef_regs_addr_valid = filter_zero && (int'(regs_coef_tap) < EC_TAPS);
      COEF_UNIT_NEXT:
      coef_regs_addr_valid = (int'(regs_coef_filter) < NEXT_FILTERS) &&
          (int'(regs_coef_tap) < NEXT_TAPS);
      COEF_UNIT_FFE: coef_regs_addr_valid = filter_zero && (int'(regs_coef_tap) < FFE_TAPS);
      COEF_UNIT_DFE: coef_regs_addr_valid = filter_zero && (int'(regs_coef_tap) < DFE_TAPS);
      COEF_UNIT_GAIN: coef_regs_addr_valid = filter_zero && (regs_coef_tap == '0);
      default: coef_regs_addr_valid = 1'b0;
    endcase
  end

  // Map the unit to its read slot
  always_comb begin
    case (regs_coef_unit)
      COEF_UNIT_ECHO: issue_slot = COEF_SLOT_ECHO;
      COEF_UNIT_NEXT: issue_slot = COEF_SLOT_NEXT;
      COEF_UNIT_DFE: issue_slot = COEF_SLOT_DFE;
      default: issue_slot = COEF_SLOT_FFE;
    endcase
  end

  // Issue the request pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_pair_req.read <= 1'b0;
      coef_pair_req.load <= 1'b0;
    end else begin
      coef_pair_req.read <= regs_coef_issue && (regs_coef_cmd == COEF_CMD_READ);
      coef_pair_req.load <= regs_coef_issue && (regs_coef_cmd == COEF_CMD_LOAD);
    end
  end

  // Capture the address and data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_pair_req.unit   <= COEF_UNIT_ECHO;
      coef_pair_req.pair   <= '0;
      coef_pair_req.filter <= '0;
      coef_pair_req.tap    <= '0;
      coef_pair_req.data   <= '0;
      read_pair_s1         <= '0;
      read_slot_s1         <= COEF_SLOT_ECHO;
    end else if (regs_coef_issue) begin
      coef_pair_req.unit   <= coef_unit_e'(regs_coef_unit);
      coef_pair_req.pair   <= regs_coef_pair;
      coef_pair_req.filter <= regs_coef_filter;
      coef_pair_req.tap    <= regs_coef_tap;
      coef_pair_req.data   <= regs_coef_wdata;
      read_pair_s1         <= regs_coef_pair;
      read_slot_s1         <= issue_slot;
    end
  end

  assign request_active_s1 = coef_pair_req.read || coef_pair_req.load;

  // Track the second busy cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_select_s2 <= 1'b0;
      busy_s2        <= 1'b0;
    end else begin
      read_select_s2 <= coef_pair_req.read;
      busy_s2        <= request_active_s1;
    end
  end

  assign coef_regs_busy = request_active_s1 || busy_s2;

  // Select the unit value registered at the end of C1
  assign read_value_s2  = pair_coef_rdata[read_pair_s1][read_slot_s1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_regs_rdata <= '0;
    end else if (read_select_s2) begin
      coef_regs_rdata <= APB_DATA_W'($signed(read_value_s2));
    end
  end

endmodule
