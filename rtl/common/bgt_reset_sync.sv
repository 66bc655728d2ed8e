// Reset synchronizer

module bgt_reset_sync (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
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

endmodule
