module am_tbuf_cover
  import am_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         gmx_tbuf_switch,
    input logic         flush_tbuf_valid,
    input logic         tbuf_csr_evt_valid,
    input am_tbuf_evt_t tbuf_csr_evt
);

  cov_tbuf_switch :
  cover property (@(posedge clk) disable iff (!rst_n) gmx_tbuf_switch);
  cov_tbuf_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_tbuf_valid);
  cov_tbuf_overflow :
  cover property (@(posedge clk) disable iff (!rst_n) tbuf_csr_evt_valid && tbuf_csr_evt.overflow);
  cov_tbuf_underflow :
  cover property (@(posedge clk) disable iff (!rst_n) tbuf_csr_evt_valid && tbuf_csr_evt.underflow);

endmodule

bind am_tbuf am_tbuf_cover u_tbuf_cover (.*);
