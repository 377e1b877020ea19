module am_amp_cover
  import am_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic [CONTEXTS-1:0][5:0] amp_csr_jc
);

  // Transmit JC of each context, in bits 1:0
  logic njo_data;
  logic pjo_stuff;
  always_comb begin
    njo_data  = 1'b0;
    pjo_stuff = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      njo_data |= amp_csr_jc[c][1:0] == 2'b01;
      pjo_stuff |= amp_csr_jc[c][1:0] == 2'b11;
    end
  end

  cov_amp_njo_data :
  cover property (@(posedge clk) disable iff (!rst_n) njo_data);
  cov_amp_pjo_stuff :
  cover property (@(posedge clk) disable iff (!rst_n) pjo_stuff);

endmodule

bind am_amp am_amp_cover u_amp_cover (.*);
