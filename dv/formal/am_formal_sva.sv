// SVA forms of the proof properties, bound into am_tbuf, am_tbuf_bank and am_gmx.
module am_tbuf_sva
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter int unsigned CTX_COUNT  = CONTEXTS,
    parameter int unsigned POOL_PAGES = TBUF_POOL_PAGES,
    parameter int unsigned WRITERS    = 1
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input am_tbuf_ctx_t   [ CTX_COUNT-1:0]            ctx_q,
    input logic           [ CTX_COUNT-1:0]            flush_mask,
    input logic                                       ra_valid_q,
    input logic                                       ra_in_range_q,
    input logic           [     CTX_W-1:0]            ra_ctx_q,
    input logic           [   WRITERS-1:0]            wa_valid_q,
    input logic           [   WRITERS-1:0][CTX_W-1:0] wa_ctx_q,
    input logic           [POOL_PAGES-1:0]            pool_used_q,
    input logic           [POOL_PAGES-1:0][CTX_W-1:0] pool_owner_q,
    input am_tbuf_chain_t [POOL_PAGES-1:0]            chain_q,
    input logic                                       read_commit,
    input am_tbuf_read_t                              read_result
);

  logic [CTX_COUNT-1:0] touched;

  always_comb begin
    touched = flush_mask;
    if (ra_valid_q && ra_in_range_q && 32'(ra_ctx_q) < CTX_COUNT) begin
      touched[ra_ctx_q] = 1'b1;
    end
    for (int unsigned w = 0; w < WRITERS; w++) begin
      if (wa_valid_q[w] && 32'(wa_ctx_q[w]) < CTX_COUNT) begin
        touched[wa_ctx_q[w]] = 1'b1;
      end
    end
  end

  logic [ CTX_COUNT-1:0] touched_q;
  logic [POOL_PAGES-1:0] owner_touched;
  logic [POOL_PAGES-1:0] owner_was_touched;

  always_ff @(posedge clk) begin
    touched_q <= touched;
  end

  always_comb begin
    for (int unsigned p = 0; p < POOL_PAGES; p++) begin
      owner_touched[p] = touched[pool_owner_q[p][$clog2(CTX_COUNT)-1:0]];
      owner_was_touched[p] = touched_q[pool_owner_q[p][$clog2(CTX_COUNT)-1:0]];
    end
  end

  // CONTEXT STATE
  for (genvar c = 0; c < CTX_COUNT; c++) begin : g_ctx
    a_ctx_isolation :
    assert property (@(posedge clk) disable iff (!rst_n) !touched[c] |=> $stable(ctx_q[c]))
    else $error("context %0d state moved without its own traffic", c);
  end

  // POOL PAGES
  for (genvar p = 0; p < POOL_PAGES; p++) begin : g_page
    a_page_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_used_q[p] && !owner_touched[p] |=>
        pool_used_q[p] && $stable(
        pool_owner_q[p]
    ) && $stable(
        chain_q[p]
    ))
    else $error("pool page %0d left its owner without the owner's traffic", p);

    a_page_taken :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pool_used_q[p] ##1 pool_used_q[p] |-> owner_was_touched[p])
    else $error("pool page %0d taken without traffic of its new owner", p);
  end

  a_release_own :
  assert property (@(posedge clk) disable iff (!rst_n) read_commit && read_result.release_valid |->
      pool_used_q[read_result.release_page] &&
      pool_owner_q[read_result.release_page] == ra_ctx_q)
  else $error("read released a pool page of another context");

endmodule

module am_tbuf_bank_sva
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter  int unsigned CTX_COUNT   = CONTEXTS,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic         [  COUNT_W-1:0]            queue_count,
    input logic                                    retire_write,
    input am_tbuf_tag_t                            head_tag,
    input logic         [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen
);

  a_generation :
  assert property (@(posedge clk) disable iff (!rst_n) retire_write |->
      32'(head_tag.ctx) < CTX_COUNT && head_tag.gen == ctx_gen[head_tag.ctx])
  else $error("staged write of a flushed generation reached the RAM");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH)
  else $error("staging queue counts %0d entries", queue_count);

endmodule

module am_gmx_sva
  import am_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      issue,
    input logic                                      mf_end,
    input logic                                      bank_q,
    input logic                                      switch_q,
    input logic           [WORD_W-1:0]               tb_word_q,
    input logic           [  MF_W-1:0]               tb_mf_q,
    input am_slot_entry_t [       1:0][   SLOTS-1:0] tbl_slot,
    input am_gmx_ctx_t    [       1:0][CONTEXTS-1:0] tbl_ctx
);

  logic issued_q;
  logic issue_bank_q;
  am_slot_entry_t [SLOTS-1:0] live_slot;
  am_gmx_ctx_t [CONTEXTS-1:0] live_ctx;

  assign live_slot = tbl_slot[bank_q];
  assign live_ctx  = tbl_ctx[bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= 1'b0;
      issue_bank_q <= 1'b0;
    end else if (issue) begin
      issued_q <= 1'b1;
      issue_bank_q <= bank_q;
    end
  end

  a_flip_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) !mf_end |=> $stable(bank_q))
  else $error("transmit bank flipped inside a multiframe");

  a_switch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 switch_q == $changed(bank_q))
  else $error("switch pulse does not match the bank flip");

  a_live_stable :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $stable(
      bank_q
  ) |-> $stable(
      live_slot
  ) && $stable(
      live_ctx
  ))
  else $error("table in force changed without a switch");

  a_live_whole :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 $changed(
      bank_q
  ) |-> (bank_q ? live_slot == $past(
      tbl_slot[1]
  ) && live_ctx == $past(
      tbl_ctx[1]
  ) : live_slot == $past(
      tbl_slot[0]
  ) && live_ctx == $past(
      tbl_ctx[0]
  )))
  else $error("shadow table changed in the cycle of the flip");

  a_one_bank_per_multiframe :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_q && bank_q != issue_bank_q |-> tb_word_q == '0 && tb_mf_q == '0)
  else $error("multiframe mixes two banks");

endmodule
