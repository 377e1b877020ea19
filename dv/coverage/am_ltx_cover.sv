module am_ltx_cover
  import am_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input am_ltx_cfg_t csr_ltx_cfg,
    input logic        ltx_gbx_valid,
    input logic        gbx_ltx_ready
);

  cov_ltx_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ltx_gbx_valid && !gbx_ltx_ready);
  cov_ltx_send_ais :
  cover property (@(posedge clk) disable iff (!rst_n)
      ltx_gbx_valid && csr_ltx_cfg.maint == MAINT_AIS);
  cov_ltx_send_lck :
  cover property (@(posedge clk) disable iff (!rst_n)
      ltx_gbx_valid && csr_ltx_cfg.maint == MAINT_LCK);

endmodule

bind am_ltx am_ltx_cover u_ltx_cover (.*);
