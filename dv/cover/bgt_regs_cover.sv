// Register block cover points

module bgt_regs_cover
  import bgt_pkg::*;
  import bgt_regs_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         psel,
    input logic                         penable,
    input logic                         pwrite,
    input logic                         pready,
    input logic                         pslverr,
    input logic        [APB_STRB_W-1:0] pstrb,
    input reg_select_e                  reg_select,
    input coef_cmd_e                    write_cmd,
    input logic                         addr_read_only,
    input logic                         coef_addr_valid,
    input logic                         apb_stall,
    input seq_status_t                  seq_reg_status
);

  logic complete;

  assign complete = psel && penable && pready;

  // Refused transfers, one case each
  error_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && pslverr && !pwrite && reg_select == SEL_NONE);
  error_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && pslverr && pwrite && reg_select == SEL_NONE);
  error_read_only_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && pslverr && pwrite && addr_read_only && pstrb == '1);
  error_partial_strobe :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && pslverr && pwrite && reg_select != SEL_NONE && !addr_read_only && pstrb != '1);
  error_coef_address :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && pslverr && pwrite && reg_select == SEL_COEF_CMD && pstrb == '1 &&
    !coef_addr_valid && (write_cmd == COEF_CMD_READ || write_cmd == COEF_CMD_LOAD));

  // Second FFE start seen by software
  collapse_start_read :
  cover property (@(posedge clk) disable iff (!rst_n)
    complete && !pwrite && reg_select == SEL_COLLAPSE_START && seq_reg_status.alt_start != '0);

  // Wait states while BUSY
  wait_coef_rdata :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && apb_stall && !pwrite);
  wait_coef_command :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && apb_stall && pwrite);

endmodule

bind bgt_apb_regs bgt_regs_cover u_regs_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pready         (pready),
    .pslverr        (pslverr),
    .pstrb          (pstrb),
    .reg_select     (reg_select),
    .write_cmd      (write_cmd),
    .addr_read_only (addr_read_only),
    .coef_addr_valid(coef_addr_valid),
    .apb_stall      (apb_stall),
    .seq_reg_status (seq_reg_status)
);
