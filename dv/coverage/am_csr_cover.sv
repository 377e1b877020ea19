module am_csr_cover (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic pm_tick,
    input logic s_axil_arvalid,
    input logic s_axil_awvalid
);

  cov_csr_irq :
  cover property (@(posedge clk) disable iff (!rst_n) irq);
  cov_csr_pm_tick :
  cover property (@(posedge clk) disable iff (!rst_n) pm_tick);
  cov_csr_read_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_arvalid && s_axil_awvalid);

endmodule

bind am_csr am_csr_cover u_csr_cover (.*);
