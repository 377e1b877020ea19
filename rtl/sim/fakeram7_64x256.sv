// Simulation model of the ASAP7 fakeram7_64x256 macro.
module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input logic [5:0] addr_in,
    input logic we_in,
    input logic [255:0] wd_in,
    input logic clk,
    input logic ce_in
);

  logic [255:0] mem_q[64];

  // Read data changes only on a read, as in the macro's timing model.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
