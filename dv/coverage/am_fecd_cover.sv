module am_fecd_cover
  import am_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         fecd_csr_evt_valid,
    input am_fecd_evt_t fecd_csr_evt,
    input am_fecd_cfg_t csr_fecd_cfg
);

  cov_fecd_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      fecd_csr_evt_valid && fecd_csr_evt.bytes != '0 && !csr_fecd_cfg.bypass);
  cov_fecd_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      fecd_csr_evt_valid && fecd_csr_evt.uncorrectable != '0 && !csr_fecd_cfg.bypass);
  cov_fecd_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) fecd_csr_evt_valid && csr_fecd_cfg.bypass);

endmodule

bind am_fecd am_fecd_cover u_fecd_cover (.*);
