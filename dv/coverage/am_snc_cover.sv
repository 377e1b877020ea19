module am_snc_cover
  import am_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             snc_csr_evt_valid,
    input logic [PORTS-1:0] ohm_snc_port_sf
);

  cov_snc_move :
  cover property (@(posedge clk) disable iff (!rst_n) snc_csr_evt_valid);
  cov_snc_both_ports_fail :
  cover property (@(posedge clk) disable iff (!rst_n) &ohm_snc_port_sf);

endmodule

bind am_snc am_snc_cover u_snc_cover (.*);
