// Assertions on the mapper's pull, buffer and bank handshakes.
module am_gmx_chk
  import am_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic         [PORTS-1:0] ltx_gmx_pull,
    input logic         [PORTS-1:0] ltx_gmx_sync,
    input logic                     gmx_ltx_valid,
    input am_odu_word_t             gmx_ltx_word,
    input logic                     gmx_tbuf_rd_valid,
    input logic         [CTX_W-1:0] gmx_tbuf_rd_ctx,
    input logic                     tbuf_gmx_rd_valid,
    input am_ctx_word_t             tbuf_gmx_rd_word,
    input logic                     gmx_tx_bank,
    input logic                     gmx_tx_switch,
    input logic                     bank_q,
    input logic                     announce_q,
    input logic                     announcing_q
);

  int unsigned cycles_since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_since_reset <= 0;
    end else if (cycles_since_reset < 1000) begin
      cycles_since_reset <= cycles_since_reset + 1;
    end
  end

  // PULL TO WORD
  a_pull_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > GMX_PULL_LATENCY) |-> (gmx_ltx_valid == $past(
      (|ltx_gmx_sync) ? |(ltx_gmx_pull & ltx_gmx_sync) : |ltx_gmx_pull, GMX_PULL_LATENCY
  )));

  logic seen_word_q;
  logic [WORD_W-1:0] last_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_word_q  <= 1'b0;
      last_index_q <= '0;
    end else if (gmx_ltx_valid) begin
      seen_word_q  <= 1'b1;
      last_index_q <= gmx_ltx_word.index;
    end
  end

  a_index_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      gmx_ltx_valid |-> (gmx_ltx_word.index == (seen_word_q ?
      ((last_index_q == WORD_W'(ODU_WORDS - 1)) ? '0 : last_index_q + 1'b1) : '0)));

  // BUFFER READS, RETURNED THROUGH THE AMP MUX AND THE OVERHEAD TAP
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > GMX_RD_LATENCY) |-> (tbuf_gmx_rd_valid == $past(
      gmx_tbuf_rd_valid, GMX_RD_LATENCY
  )));

  a_read_context :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > GMX_RD_LATENCY) && tbuf_gmx_rd_valid |-> (tbuf_gmx_rd_word.ctx == $past(
      gmx_tbuf_rd_ctx, GMX_RD_LATENCY
  )));

  // BANK FLIP
  a_switch_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cycles_since_reset > 1) |-> (gmx_tx_switch == (gmx_tx_bank != $past(
      gmx_tx_bank
  ))));

  a_announcing_mirror :
  assert property (@(posedge clk) disable iff (!rst_n) announcing_q == (announce_q != bank_q));

endmodule
