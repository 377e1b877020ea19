// Assertions on the tributary buffer, bound into am_tbuf.
module am_tbuf_chk
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter bit          EGRESS      = 1'b0,
    parameter int unsigned CTX_COUNT   = CONTEXTS,
    parameter int unsigned SLOT_COUNT  = SLOTS,
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned CAP_PAGES   = TBUF_CAP_PAGES,
    parameter int unsigned BANK_DEPTH  = 256,
    parameter int unsigned STALL_LIMIT = 2 * CTX_COUNT + 4
) (
    input logic clk,
    input logic rst_n,
    input am_tbuf_ctx_t [CTX_COUNT-1:0] ctx_q,
    input am_tbuf_ring_t [CTX_COUNT-1:0] ctx_ring,
    input logic [CTX_COUNT-1:0] ctx_ready,
    input logic ra_valid_q,
    input logic ra_in_range_q,
    input logic [CTX_W-1:0] ra_ctx_q,
    input logic [1:0] wa_valid_q,
    input logic [1:0][CTX_W-1:0] wa_ctx_q,
    input logic [CTX_COUNT-1:0] flush_mask,
    input logic [TBUF_BANKS-1:0][$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    input logic [TBUF_BANKS-1:0] bank_fwd_hit,
    input logic [1:0] write_commit,
    input am_tbuf_tag_t [1:0] enq_tag,
    input logic s1_hit_q,
    input am_tbuf_tag_t s1_tag_q,
    input logic tbuf_src_wr_ready,
    input logic [PORTS-1:0] src_tbuf_wr_valid,
    input logic dst_tbuf_rd_valid,
    input logic [CTX_W-1:0] dst_tbuf_rd_ctx,
    input logic tbuf_dst_rd_refused
);

  // OWN TRAFFIC ONLY
  logic [CTX_COUNT-1:0] touched;

  always_comb begin
    touched = flush_mask;
    if (ra_valid_q && ra_in_range_q) touched[ra_ctx_q] = 1'b1;
    for (int unsigned w = 0; w < 2; w++) begin
      if (wa_valid_q[w] && 32'(wa_ctx_q[w]) < CTX_COUNT) touched[wa_ctx_q[w]] = 1'b1;
    end
  end

  for (genvar c = 0; c < CTX_COUNT; c++) begin : g_ctx
    a_isolation :
    assert property (@(posedge clk) disable iff (!rst_n) !touched[c] |=> $stable(ctx_q[c]))
    else $error("context %0d moved without its own traffic", c);

    a_cap :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ctx_q[c].pooled) < (CAP_PAGES + 1) * TBUF_PAGE_WORDS &&
        32'(ctx_q[c].held) <= CAP_PAGES + 1)
    else $error("context %0d holds more pool words or pages than its cap allows", c);

    a_pooled :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ctx_q[c].count) == 32'(ctx_q[c].ring_count) + 32'(ctx_q[c].pooled))
    else $error("context %0d pool word count disagrees with its fill", c);

    a_ring_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_ready[c] |->
        32'(ctx_q[c].ring_count) <= 4 * (32'(ctx_ring[c].last) + 1))
    else $error("context %0d holds more ring words than its pages", c);

    a_fill_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(ctx_q[c].count) <= 32'(ctx_q[c].ring_count) + 4 * 32'(ctx_q[c].held))
    else $error("context %0d counts more words than its cells", c);

    a_chains_held :
    assert property (@(posedge clk) disable iff (!rst_n) ctx_q[c].chains <= ctx_q[c].held);

    a_gen_on_flush :
    assert property (@(posedge clk) disable iff (!rst_n) flush_mask[c] |=> ctx_q[c].gen == $past(
        ctx_q[c].gen
    ) + 1'b1 && ctx_q[c].count == '0 && ctx_q[c].held == '0);
  end

  // STAGING QUEUES
  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_bank
    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count[b]) <= QUEUE_DEPTH)
    else $error("bank %0d staging queue overflow", b);

    a_forward_from_queue :
    assert property (@(posedge clk) disable iff (!rst_n) bank_fwd_hit[b] |-> queue_count[b] != '0);
  end

  // CELL ADDRESSES
  for (genvar w = 0; w < 2; w++) begin : g_writer
    a_write_in_bank :
    assert property (@(posedge clk) disable iff (!rst_n) write_commit[w] |->
        32'(enq_tag[w].addr) < BANK_DEPTH)
    else
      $error(
          "write of writer %0d addresses row %0d of a %0d-row bank", w, enq_tag[w].addr, BANK_DEPTH
      );
  end

  a_read_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n) s1_hit_q |-> 32'(s1_tag_q.addr) < BANK_DEPTH)
  else $error("read addresses row %0d of a %0d-row bank", s1_tag_q.addr, BANK_DEPTH);

  // WRITER STALL BOUND
  int stall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall <= 0;
    end else if (!EGRESS && src_tbuf_wr_valid[0] && !tbuf_src_wr_ready) begin
      stall <= stall + 1;
    end else begin
      stall <= 0;
    end
  end

  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stall <= STALL_LIMIT)
  else $error("ingress writer stalled more than %0d cycles", STALL_LIMIT);

  if (EGRESS) begin : g_egress
    a_writers_ready :
    assert property (@(posedge clk) disable iff (!rst_n) tbuf_src_wr_ready);
  end

  // READ ANSWERS
  // The bank under the head is found again from the context state rather than taken from the
  // buffer, so a wrong head bank in the buffer also fails the refusal check.
  function automatic int unsigned head_bank_of(input am_tbuf_ctx_t state);
    int unsigned page;
    int unsigned word;
    if (state.chains != '0 && state.head_gap == '0) begin
      page = TBUF_PAGES_PER_SLOT * SLOT_COUNT + 32'(state.head_page);
      word = 32'(state.head_word);
    end else begin
      page = TBUF_PAGES_PER_SLOT * 32'(state.head_pos.slot) + 32'(state.head_pos.part);
      word = 32'(state.head_pos.word);
    end
    return (page + word) % TBUF_BANKS;
  endfunction

  logic read_meets_two;
  logic refusal_due_q;

  always_comb begin
    read_meets_two = 1'b0;
    if (EGRESS && 32'(dst_tbuf_rd_ctx) < CTX_COUNT) begin
      read_meets_two = 32'(queue_count[head_bank_of(ctx_q[dst_tbuf_rd_ctx])]) >= 2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refusal_due_q <= 1'b0;
    end else begin
      refusal_due_q <= dst_tbuf_rd_valid && read_meets_two;
    end
  end

  a_refusal_answers_read :
  assert property (@(posedge clk) disable iff (!rst_n) tbuf_dst_rd_refused |-> $past(
      dst_tbuf_rd_valid
  ) && !ra_valid_q)
  else $error("refusal without a read, or a refused read stepped");

  a_refusal_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tbuf_dst_rd_refused == refusal_due_q)
  else
    $error(
        "read refused %0d where two staged writes under the head give %0d",
        tbuf_dst_rd_refused,
        refusal_due_q
    );

  a_ingress_takes_reads :
  assert property (@(posedge clk) disable iff (!rst_n) EGRESS || !tbuf_dst_rd_refused)
  else $error("ingress read refused");

endmodule
