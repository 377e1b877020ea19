// One read and one write applied to the pointers of a single context.
module am_tbuf_step
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter int unsigned SLOT_COUNT = SLOTS,
    parameter int unsigned CAP_PAGES  = TBUF_CAP_PAGES
) (
    input am_tbuf_ctx_t                                ctx_state,
    input am_tbuf_ring_t                               ctx_ring,
    input logic                                        ctx_ready,
    input logic           [SLOT_COUNT-1:0][SLOT_W-1:0] slot_link,
    input am_tbuf_chain_t                              head_chain,
    input logic                                        do_read,
    input logic                                        do_write,
    input logic                                        write_sof,
    input logic                                        pool_free_valid,
    input logic           [    POOL_W-1:0]             pool_free_page,

    output am_tbuf_ctx_t                     step_state,
    output logic                             read_underflow,
    output logic                             read_pool,
    output logic           [TBUF_PAGE_W-1:0] read_page,
    output logic           [            1:0] read_word,
    output logic                             release_valid,
    output logic           [     POOL_W-1:0] release_page,
    output logic                             write_valid,
    output logic                             write_pool,
    output logic           [TBUF_PAGE_W-1:0] write_page,
    output logic           [            1:0] write_word,
    output logic           [      GEN_W-1:0] write_gen,
    output logic                             write_overflow,
    output logic                             write_recenter,
    output logic                             alloc_valid,
    output logic                             chain_write_valid,
    output logic           [     POOL_W-1:0] chain_write_page,
    output logic                             chain_write_link,
    output am_tbuf_split_t                   chain_write_split
);

  // RING HELPERS
  function automatic logic [TBUF_PAGE_W-1:0] ring_page(input am_tbuf_pos_t pos);
    return TBUF_PAGE_W'({pos.slot, 2'b00}) + TBUF_PAGE_W'(pos.slot) + TBUF_PAGE_W'(pos.part);
  endfunction

  function automatic logic same_cell(input am_tbuf_pos_t a, input am_tbuf_pos_t b);
    return a.slot == b.slot && a.part == b.part && a.word == b.word;
  endfunction

  function automatic am_tbuf_pos_t ring_next(input am_tbuf_pos_t pos, input am_tbuf_ring_t ring,
                                             input logic [SLOT_COUNT-1:0][SLOT_W-1:0] link);
    am_tbuf_pos_t next;
    next = pos;
    if (pos.word != 2'd3) begin
      next.word = pos.word + 2'd1;
    end else if (pos.index == ring.last) begin
      next = ring.start;
    end else if (pos.part == PART_W'(TBUF_PAGES_PER_SLOT - 1)) begin
      next.slot  = link[pos.slot];
      next.part  = '0;
      next.word  = '0;
      next.index = pos.index + 1'b1;
    end else begin
      next.part  = pos.part + 1'b1;
      next.word  = '0;
      next.index = pos.index + 1'b1;
    end
    return next;
  endfunction

  am_tbuf_ctx_t state;
  am_tbuf_pos_t head_next;
  am_tbuf_pos_t head_ring;
  logic blocked;

  always_comb begin
    state = ctx_state;
    head_next = ring_next(ctx_state.head_pos, ctx_ring, slot_link);
    head_ring = '0;
    blocked = 1'b0;
    read_underflow = 1'b0;
    read_pool = 1'b0;
    read_page = '0;
    read_word = '0;
    release_valid = 1'b0;
    release_page = ctx_state.head_page;
    write_valid = 1'b0;
    write_pool = 1'b0;
    write_page = '0;
    write_word = '0;
    write_overflow = 1'b0;
    write_recenter = 1'b0;
    alloc_valid = 1'b0;
    chain_write_valid = 1'b0;
    chain_write_page = '0;
    chain_write_link = 1'b0;
    chain_write_split = '0;

    // READ
    if (do_read) begin
      if (!ctx_ready || state.count == '0) begin
        read_underflow = 1'b1;
      end else begin
        state.count = state.count - 1'b1;
        if (state.head_pool) begin
          read_pool = 1'b1;
          read_page = TBUF_PAGE_W'(state.head_page);
          read_word = state.head_word;
          if (state.head_word != 2'd3) begin
            state.head_word = state.head_word + 2'd1;
          end else begin
            release_valid = 1'b1;
            state.held = state.held - 1'b1;
            if (head_chain.link_valid) begin
              state.head_page = head_chain.link;
              state.head_word = '0;
            end else begin
              state.head_pool = 1'b0;
              state.head_pos = state.split.pos;
              state.chains = state.chains - 1'b1;
              state.split.valid = head_chain.split_valid;
              state.split.armed = !same_cell(head_chain.split_pos, state.split.pos);
              state.split.pos = head_chain.split_pos;
              state.split.first = head_chain.split_first;
            end
          end
        end else begin
          read_page = ring_page(state.head_pos);
          read_word = state.head_pos.word;
          if (state.split.valid && same_cell(state.head_pos, state.split.pos)) begin
            state.split.armed = 1'b1;
          end
          if (state.split.valid && state.split.armed && same_cell(head_next, state.split.pos)) begin
            state.head_pool = 1'b1;
            state.head_page = state.split.first;
            state.head_word = '0;
          end else begin
            state.head_pos = head_next;
          end
        end
      end
    end

    // RECENTER ON FRAME START
    if (do_write && ctx_ready && state.recenter && write_sof) begin
      write_recenter = 1'b1;
      state = '0;
      state.gen = ctx_state.gen + 1'b1;
      state.head_pos = ctx_ring.start;
      state.tail_pos = ctx_ring.start;
    end
    write_gen = state.gen;

    // WRITE
    head_ring = state.head_pool ? state.split.pos : state.head_pos;
    unique case (state.tail_mode)
      TAIL_RING: blocked = state.count != '0 && same_cell(state.tail_pos, head_ring);
      TAIL_POOL_END:
      blocked = state.count != '0 && same_cell(state.back_pos, head_ring) &&
          !(state.head_pool && state.chains == CHAINS_W'(1));
      default: blocked = 1'b0;
    endcase

    if (do_write && ctx_ready && !state.recenter) begin
      if (!blocked) begin
        write_valid = 1'b1;
        state.count = state.count + 1'b1;
        unique case (state.tail_mode)
          TAIL_POOL: begin
            write_pool = 1'b1;
            write_page = TBUF_PAGE_W'(state.tail_page);
            write_word = state.tail_word;
            if (state.tail_word == 2'd3) begin
              state.tail_mode = TAIL_POOL_END;
            end else begin
              state.tail_word = state.tail_word + 2'd1;
            end
          end
          TAIL_POOL_END: begin
            write_page = ring_page(state.back_pos);
            write_word = state.back_pos.word;
            state.tail_mode = TAIL_RING;
            state.tail_pos = ring_next(state.back_pos, ctx_ring, slot_link);
          end
          default: begin
            write_page = ring_page(state.tail_pos);
            write_word = state.tail_pos.word;
            state.tail_pos = ring_next(state.tail_pos, ctx_ring, slot_link);
          end
        endcase
      end else if (state.held < HELD_W'(CAP_PAGES) && pool_free_valid) begin
        write_valid = 1'b1;
        write_pool  = 1'b1;
        write_page  = TBUF_PAGE_W'(pool_free_page);
        write_word  = '0;
        alloc_valid = 1'b1;
        state.count = state.count + 1'b1;
        state.held  = state.held + 1'b1;
        if (state.tail_mode == TAIL_RING) begin
          state.chains   = state.chains + 1'b1;
          state.back_pos = state.tail_pos;
          if (state.split.valid) begin
            chain_write_valid = 1'b1;
            chain_write_page = state.last_page;
            chain_write_split = '{
                valid: 1'b1,
                armed: 1'b0,
                pos: state.tail_pos,
                first: pool_free_page
            };
          end else begin
            state.split = '{
                valid: 1'b1,
                armed: 1'b0,
                pos: state.tail_pos,
                first: pool_free_page
            };
          end
        end else begin
          chain_write_valid = 1'b1;
          chain_write_page  = state.last_page;
          chain_write_link  = 1'b1;
        end
        state.last_page = pool_free_page;
        state.tail_mode = TAIL_POOL;
        state.tail_page = pool_free_page;
        state.tail_word = 2'd1;
      end else begin
        write_overflow = 1'b1;
        state.recenter = 1'b1;
      end
    end

    step_state = state;
  end

endmodule
