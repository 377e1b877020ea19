// Stream and buffer-read checks of am_pace, bound from the testbench.
module am_pace_chk
  import am_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pace_tbuf_rd_valid,
    input logic         [    CTX_W-1:0] pace_tbuf_rd_ctx,
    input logic                         tbuf_pace_rd_refused,
    input logic                         tbuf_pace_rd_valid,
    input am_ctx_word_t                 tbuf_pace_rd_word,
    input logic         [WORD_BITS-1:0] egr_tdata,
    input logic                         egr_tvalid,
    input logic         [    CTX_W-1:0] egr_tdest,
    input logic                         egr_tuser,
    input logic                         egr_tready
);

  // EGRESS STREAM HOLDS WHILE STALLED
  assert property (@(posedge clk) disable iff (!rst_n)
                   egr_tvalid && !egr_tready |=> egr_tvalid && $stable(
      egr_tdata
  ) && $stable(
      egr_tdest
  ) && $stable(
      egr_tuser
  ))
  else $error("egress word dropped or changed while stalled");

  // READS NAME A CONTEXT AND RETURN IN ORDER
  assert property (@(posedge clk) disable iff (!rst_n)
                   pace_tbuf_rd_valid |-> pace_tbuf_rd_ctx < CTX_W'(CONTEXTS))
  else $error("read of context %0d", pace_tbuf_rd_ctx);

  assert property (@(posedge clk) disable iff (!rst_n)
                   pace_tbuf_rd_valid ##1 !tbuf_pace_rd_refused |-> ##(TBUF_RD_LATENCY - 1)
                   tbuf_pace_rd_valid && tbuf_pace_rd_word.ctx == $past(
      pace_tbuf_rd_ctx, TBUF_RD_LATENCY
  ))
  else $error("read data of another context");

  // A REFUSAL ANSWERS A READ
  assert property (@(posedge clk) disable iff (!rst_n) tbuf_pace_rd_refused |-> $past(
      pace_tbuf_rd_valid
  ))
  else $error("refusal without a read");

endmodule
