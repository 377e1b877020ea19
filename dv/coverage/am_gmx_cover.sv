module am_gmx_cover
  import am_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             gmx_tx_switch,
    input logic [PORTS-1:0] ltx_gmx_pull
);

  cov_gmx_switch :
  cover property (@(posedge clk) disable iff (!rst_n) gmx_tx_switch);
  cov_gmx_one_port_pulls :
  cover property (@(posedge clk) disable iff (!rst_n) ^ltx_gmx_pull);

endmodule

bind am_gmx am_gmx_cover u_gmx_cover (.*);
