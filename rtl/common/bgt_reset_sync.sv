// Reset synchronizer

module bgt_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n,
    output logic rst_ready_n
);

  logic sync_first_s1;

  // Assert at once, release on the second edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_first_s1 <= 1'b0;
      rst_sync_n    <= 1'b0;
    end else begin
      sync_first_s1 <= 1'b1;
      rst_sync_n    <= sync_first_s1;
    end
  end

  // Release the APB ready term on the same edge
  // This flop feeds only PREADY, so the output path avoids the reset tree. It
  // holds itself once released, because synthesis merges a plain copy of
  // rst_sync_n back into that flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_ready_n <= 1'b0;
    end else begin
      rst_ready_n <= sync_first_s1 || rst_ready_n;
    end
  end

endmodule
