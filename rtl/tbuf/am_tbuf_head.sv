// Read side of a pointer step: one read applied to the head of a single context.
module am_tbuf_head
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = SLOTS
) (
    input am_tbuf_ctx_t                                ctx_state,
    input am_tbuf_ring_t                               ctx_ring,
    input logic                                        ctx_ready,
    input logic           [SLOT_COUNT-1:0][SLOT_W-1:0] slot_link,
    input am_tbuf_chain_t                              head_chain,
    input logic                                        do_read,

    output am_tbuf_ctx_t  head_state,
    output am_tbuf_read_t head_read
);

  am_tbuf_ctx_t state;

  always_comb begin
    state = ctx_state;
    head_read = '{release_page: ctx_state.head_page, default: '0};

    if (do_read) begin
      if (!ctx_ready || state.count == '0) begin
        head_read.underflow = 1'b1;

        // Pool page of the oldest chain
      end else if (state.chains != '0 && state.head_gap == '0) begin
        state.count = state.count - 1'b1;
        state.pooled = state.pooled - 1'b1;
        head_read.pool = 1'b1;
        head_read.page = TBUF_PAGE_W'(state.head_page);
        head_read.word = state.head_word;
        state.head_word = state.head_word + 2'd1;
        if (head_read.word == 2'd3) begin
          head_read.release_valid = 1'b1;
          state.held = state.held - 1'b1;
          if (state.head_page == state.tail_page) begin
            state.tail_pool = 1'b0;
          end
          if (head_chain.link_valid) begin
            state.head_page = head_chain.link;
          end else begin
            state.chains = state.chains - 1'b1;
            state.head_page = head_chain.chain_first;
            state.head_gap = head_chain.chain_valid ? head_chain.chain_gap : '0;
          end
        end

        // Ring cell
      end else begin
        state.count = state.count - 1'b1;
        state.ring_count = state.ring_count - 1'b1;
        head_read.page = ring_page(state.head_pos.slot, state.head_pos.part);
        head_read.word = state.head_pos.word;
        state.head_pos = ring_next(state.head_pos, ctx_ring, slot_link[state.head_pos.slot]);
        if (state.chains != '0) begin
          state.head_gap = state.head_gap - 1'b1;
        end
      end
    end

    head_state = state;
  end

endmodule
