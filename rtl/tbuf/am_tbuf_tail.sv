// Write side of a pointer step: one write applied to the tail of a single context.
module am_tbuf_tail
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter  int unsigned SLOT_COUNT = SLOTS,
    parameter  int unsigned CAP_PAGES  = TBUF_CAP_PAGES,
    localparam int unsigned BANK_W     = $clog2(TBUF_BANKS)
) (
    input am_tbuf_ctx_t                               ctx_state,
    input am_tbuf_ring_t                              ctx_ring,
    input logic                                       ctx_ready,
    input logic          [SLOT_COUNT-1:0][SLOT_W-1:0] slot_link,
    input logic                                       do_write,
    input logic                                       write_sof,
    input logic                                       pool_free_valid,
    input logic          [    POOL_W-1:0]             pool_free_page,
    input logic          [TBUF_BANKS-1:0]             bank_room,

    output am_tbuf_ctx_t   tail_state,
    output am_tbuf_write_t tail_write
);

  localparam logic [TBUF_PAGE_W-1:0] POOL_BASE = tbuf_pool_base(SLOT_COUNT);

  am_tbuf_ctx_t state;
  am_tbuf_ctx_t before_write;
  logic [RING_W-1:0] ring_words;
  logic ring_full;
  logic tail_room;
  logic [BANK_W-1:0] write_bank;

  always_comb begin
    state = ctx_state;
    ring_words = {ctx_ring.last + 1'b1, 2'b00};
    tail_write = '0;

    // RECENTER ON FRAME START
    if (do_write && ctx_ready && state.recenter && write_sof) begin
      tail_write.recenter = 1'b1;
      state = '0;
      state.gen = ctx_state.gen + 1'b1;
      state.head_pos = ctx_ring.start;
      state.tail_pos = ctx_ring.start;
    end
    tail_write.gen = state.gen;
    before_write = state;

    // WRITE
    ring_full = state.ring_count == ring_words;
    tail_room = state.tail_pool && state.tail_word != 2'd0;
    tail_write.chain_page = state.tail_page;
    tail_write.chain_gap = state.tail_gap;

    if (do_write && ctx_ready && !state.recenter) begin
      if (tail_room) begin
        tail_write.valid = 1'b1;
        tail_write.pool = 1'b1;
        tail_write.page = TBUF_PAGE_W'(state.tail_page);
        tail_write.word = state.tail_word;
        state.count = state.count + 1'b1;
        state.pooled = state.pooled + 1'b1;
        state.tail_word = state.tail_word + 2'd1;

      end else if (!ring_full) begin
        tail_write.valid = 1'b1;
        tail_write.page = ring_page(state.tail_pos.slot, state.tail_pos.part);
        tail_write.word = state.tail_pos.word;
        state.count = state.count + 1'b1;
        state.ring_count = state.ring_count + 1'b1;
        state.tail_pos = ring_next(state.tail_pos, ctx_ring, slot_link[state.tail_pos.slot]);
        state.tail_pool = 1'b0;
        if (state.chains != '0) begin
          state.tail_gap = state.tail_gap + 1'b1;
        end

        // Cap unread pool words rather than pages. A partly read oldest page would otherwise
        // cost up to three of the 64 words.
      end else if (32'(state.pooled) < CAP_PAGES * TBUF_PAGE_WORDS && pool_free_valid) begin
        tail_write.valid = 1'b1;
        tail_write.pool = 1'b1;
        tail_write.page = TBUF_PAGE_W'(pool_free_page);
        tail_write.alloc = 1'b1;
        state.count = state.count + 1'b1;
        state.pooled = state.pooled + 1'b1;
        state.held = state.held + 1'b1;

        // Extend the open chain, start the first chain, or queue a chain behind the newest
        if (state.tail_pool) begin
          tail_write.chain_valid = 1'b1;
          tail_write.chain_link  = 1'b1;
        end else if (state.chains == '0) begin
          state.chains = CHAINS_W'(1);
          state.head_gap = state.ring_count;
          state.head_page = pool_free_page;
          state.head_word = '0;
        end else begin
          tail_write.chain_valid = 1'b1;
          state.chains = state.chains + 1'b1;
        end
        state.tail_gap  = '0;
        state.tail_pool = 1'b1;
        state.tail_page = pool_free_page;
        state.tail_word = 2'd1;

      end else begin
        tail_write.overflow = 1'b1;
        state.recenter = 1'b1;
      end
    end

    // STAGING QUEUE FULL
    // A write whose bank queue has no free entry is dropped like an overflow, so the context's
    // count and pages never move without a staged word.
    write_bank = cell_of(tail_write.pool, tail_write.page, tail_write.word, POOL_BASE).bank;
    if (tail_write.valid && !bank_room[write_bank]) begin
      state = before_write;
      state.recenter = 1'b1;
      tail_write.valid = 1'b0;
      tail_write.alloc = 1'b0;
      tail_write.chain_valid = 1'b0;
      tail_write.overflow = 1'b1;
    end

    tail_state = state;
  end

endmodule
