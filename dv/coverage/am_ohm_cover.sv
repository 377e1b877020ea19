module am_ohm_cover
  import am_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           ohm_port_sf,
    input am_ohm_status_t ohm_csr_status,
    input logic           ohm_csr_evt_valid,
    input am_ohm_evt_t    ohm_csr_evt
);

  cov_ohm_server_fail :
  cover property (@(posedge clk) disable iff (!rst_n) ohm_port_sf);
  cov_ohm_sm_tim :
  cover property (@(posedge clk) disable iff (!rst_n) ohm_csr_status.sm.tim);
  cov_ohm_sm_bip :
  cover property (@(posedge clk) disable iff (!rst_n) ohm_csr_evt_valid && ohm_csr_evt.sm_bip != '0);
  cov_ohm_sm_bei :
  cover property (@(posedge clk) disable iff (!rst_n) ohm_csr_evt_valid && ohm_csr_evt.sm_bei != '0);

endmodule

bind am_ohm am_ohm_cover u_ohm_cover (.*);
