module am_tbuf_bank_formal_chk
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter  int unsigned CTX_COUNT   = CONTEXTS,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                                    rst_n,
    input logic         [  COUNT_W-1:0]            queue_count,
    input logic                                    retire_write,
    input am_tbuf_tag_t                            head_tag,
    input logic         [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen
);

  // GENERATION RULE
`ifdef AM_FORMAL_ISOLATION
  always_comb begin
    if (rst_n && retire_write) begin
      assert (32'(head_tag.ctx) < CTX_COUNT);
      assert (head_tag.gen == ctx_gen[head_tag.ctx[1:0]]);
    end
  end
`endif

  // QUEUE DEPTH
  // A count above the depth would stand for a word that no entry holds.
`ifdef AM_FORMAL_QUEUE
  always_comb begin
    if (rst_n) begin
      assert (32'(queue_count) <= QUEUE_DEPTH);
    end
  end
`endif

endmodule
