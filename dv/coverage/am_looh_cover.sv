module am_looh_cover (
    input logic clk,
    input logic rst_n,
    input logic pm_tick,
    input logic looh_csr_defect_change
);

  cov_looh_defect_change :
  cover property (@(posedge clk) disable iff (!rst_n) looh_csr_defect_change);
  cov_looh_pm_tick :
  cover property (@(posedge clk) disable iff (!rst_n) pm_tick);

endmodule

bind am_looh am_looh_cover u_looh_cover (.*);
