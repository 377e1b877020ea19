module am_top_cover
  import am_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           gmx_tx_switch,
    input am_lrx_status_t lrx_csr_status_0,
    input am_lrx_status_t lrx_csr_status_1
);

  cov_top_switch_in_lof :
  cover property (@(posedge clk) disable iff (!rst_n)
      gmx_tx_switch && (lrx_csr_status_0.align.lof != lrx_csr_status_1.align.lof));
  cov_top_both_ports_lof :
  cover property (@(posedge clk) disable iff (!rst_n)
      lrx_csr_status_0.align.lof && lrx_csr_status_1.align.lof);

endmodule

bind am_top am_top_cover u_top_cover (.*);
