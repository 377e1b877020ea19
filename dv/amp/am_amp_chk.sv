// Assertions on the AMP unit's read latency, buffer reads and sub-tributary outputs.
module am_amp_chk
  import am_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      gmx_amp_rd_valid,
    input am_amp_rd_t                                gmx_amp_rd,
    input logic                                      amp_gmx_rd_valid,
    input am_ctx_word_t                              amp_gmx_rd_word,
    input logic                                      amp_tbuf_rd_valid,
    input logic         [   CTX_W-1:0]               amp_tbuf_rd_ctx,
    input logic         [CONTEXTS-1:0][  FILL_W-1:0] tbuf_amp_fill,
    input logic         [         1:0][CONTEXTS-1:0] amp_carrier,
    input logic         [   PORTS-1:0]               amp_egr_valid,
    input am_ctx_word_t [   PORTS-1:0]               amp_egr_word,
    input logic                                      amp_looh_tap_valid
);

  int unsigned cycles_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < 1000) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // REQUEST TO WORD
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > AMP_MUX_LATENCY) |-> (amp_gmx_rd_valid == $past(
      gmx_amp_rd_valid, AMP_MUX_LATENCY
  )));

  a_same_ctx :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > AMP_MUX_LATENCY) && amp_gmx_rd_valid |-> (amp_gmx_rd_word.ctx == $past(
      gmx_amp_rd.ctx, AMP_MUX_LATENCY
  )));

  // BUFFER READS
  // A carrier holds no pages, so the buffer is never read for one
  a_no_carrier_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      amp_tbuf_rd_valid |-> !(amp_carrier[0][amp_tbuf_rd_ctx] && amp_carrier[1][amp_tbuf_rd_ctx]));

  a_read_has_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      amp_tbuf_rd_valid |-> (tbuf_amp_fill[amp_tbuf_rd_ctx] != '0));

  // SUB-TRIBUTARY OUTPUTS
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_egress_not_carrier :
    assert property (@(posedge clk) disable iff (!rst_n)
        amp_egr_valid[p] |-> !amp_carrier[0][amp_egr_word[p].ctx]
        || !amp_carrier[1][amp_egr_word[p].ctx]);
  end

  a_tap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(amp_looh_tap_valid));

endmodule
