module am_lrx_cover
  import am_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input am_lrx_status_t lrx_csr_status
);

  logic in_frame;
  assign in_frame = !lrx_csr_status.align.oof && !lrx_csr_status.align.lof;

  cov_lrx_offset_first :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && lrx_csr_status.offset == 8'd0);
  cov_lrx_offset_last :
  cover property (@(posedge clk) disable iff (!rst_n) in_frame && lrx_csr_status.offset == 8'd255);
  cov_lrx_lof :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_csr_status.align.lof);
  cov_lrx_lom :
  cover property (@(posedge clk) disable iff (!rst_n) !lrx_csr_status.align.lof && lrx_csr_status.align.lom);
  cov_lrx_los :
  cover property (@(posedge clk) disable iff (!rst_n) lrx_csr_status.los);

endmodule

bind am_lrx am_lrx_cover u_lrx_cover (.*);
