// Reset synchronizer: asynchronous assertion, synchronous release.
module am_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  logic [STAGES-1:0] rst_chain_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rst_chain_n <= '0;
    end else begin
      rst_chain_n <= {rst_chain_n[STAGES-2:0], 1'b1};
    end
  end

  assign rst_sync_n = rst_chain_n[STAGES-1];

endmodule
