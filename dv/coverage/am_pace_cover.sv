module am_pace_cover
  import am_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         egr_tvalid,
    input logic         egr_tready,
    input logic         pace_csr_evt_valid,
    input am_pace_evt_t pace_csr_evt,
    input logic         tbuf_pace_rd_refused
);

  cov_pace_stall :
  cover property (@(posedge clk) disable iff (!rst_n) egr_tvalid && !egr_tready);
  cov_pace_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) pace_csr_evt_valid && pace_csr_evt.underflow);
  cov_pace_refund :
  cover property (@(posedge clk) disable iff (!rst_n) tbuf_pace_rd_refused);

endmodule

bind am_pace am_pace_cover u_pace_cover (.*);
