module am_tbuf_formal_chk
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

  // OWN TRAFFIC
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

  // HISTORY
  logic past_valid_q = 1'b0;
  logic [CTX_COUNT-1:0] touched_q;
  am_tbuf_ctx_t [CTX_COUNT-1:0] ctx_past_q;
  logic [POOL_PAGES-1:0] used_past_q;
  logic [POOL_PAGES-1:0][CTX_W-1:0] owner_past_q;
  am_tbuf_chain_t [POOL_PAGES-1:0] chain_past_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    touched_q <= touched;
    ctx_past_q <= ctx_q;
    used_past_q <= pool_used_q;
    owner_past_q <= pool_owner_q;
    chain_past_q <= chain_q;
  end

  // ISOLATION
`ifdef AM_FORMAL_ISOLATION
  always_comb begin
    if (past_valid_q && rst_n) begin
      for (int unsigned c = 0; c < CTX_COUNT; c++) begin
        if (!touched_q[c]) begin
          assert (ctx_q[c] == ctx_past_q[c]);
        end
      end
`ifndef AM_FORMAL_CORE
      for (int unsigned p = 0; p < POOL_PAGES; p++) begin
        if (used_past_q[p] && !touched_q[owner_past_q[p][1:0]]) begin
          assert (pool_used_q[p] && pool_owner_q[p] == owner_past_q[p]);
          assert (chain_q[p] == chain_past_q[p]);
        end
        if (!used_past_q[p] && pool_used_q[p]) begin
          assert (touched_q[pool_owner_q[p][1:0]]);
        end
      end
`endif
    end
  end

  // A read releases only a page of its own context
`ifndef AM_FORMAL_CORE
  always_comb begin
    if (rst_n && read_commit && read_result.release_valid) begin
      assert (pool_used_q[read_result.release_page]);
      assert (pool_owner_q[read_result.release_page] == ra_ctx_q);
    end
  end

`endif
`endif

endmodule
