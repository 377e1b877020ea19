// Shared tributary buffer with reserved rings, a capped pool and banked write staging.
module am_tbuf
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter bit          EGRESS      = 1'b0,
    parameter int unsigned CTX_COUNT   = CONTEXTS,
    parameter int unsigned DATA_BITS   = WORD_BITS,
    parameter int unsigned SLOT_COUNT  = SLOTS,
    parameter int unsigned POOL_PAGES  = TBUF_POOL_PAGES,
    parameter int unsigned CAP_PAGES   = TBUF_CAP_PAGES,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,

    input  logic         [PORTS-1:0] src_tbuf_wr_valid,
    input  am_ctx_word_t [PORTS-1:0] src_tbuf_wr_word,
    output logic         [PORTS-1:0] tbuf_src_wr_ready,

    input  logic                                     dst_tbuf_rd_valid,
    input  logic         [    CTX_W-1:0]             dst_tbuf_rd_ctx,
    output logic                                     tbuf_dst_rd_refused,
    output logic                                     tbuf_dst_rd_valid,
    output am_ctx_word_t                             tbuf_dst_rd_word,
    output logic         [CTX_COUNT-1:0][FILL_W-1:0] tbuf_dst_fill,
    output logic         [CTX_COUNT-1:0]             tbuf_dst_moved,
    output logic         [CTX_COUNT-1:0]             tbuf_dst_restart,  // words dropped
    output logic                                     tbuf_dst_bank,

    input logic                       csr_tbl_wr_valid,
    input am_tbl_wr_t                 csr_tbl_wr,
    input logic                       gmx_tbuf_bank,
    input logic                       gmx_tbuf_switch,
    input logic       [CTX_COUNT-1:0] sel_tbuf_port,
    input logic                       flush_tbuf_valid,
    input logic       [    CTX_W-1:0] flush_tbuf_ctx,

    output logic         tbuf_csr_evt_valid,
    output am_tbuf_evt_t tbuf_csr_evt
);

  localparam int unsigned WRITERS = EGRESS ? 2 : 1;
  localparam logic [TBUF_PAGE_W-1:0] POOL_BASE = tbuf_pool_base(SLOT_COUNT);
  localparam int unsigned PAGES = 32'(POOL_BASE) + POOL_PAGES;
  // A cell sits at bank address {page / 8, word}, so a last group of fewer than eight pages
  // still takes four rows in every bank.
  localparam int unsigned BANK_DEPTH = (PAGES + TBUF_BANKS - 1) / TBUF_BANKS * TBUF_PAGE_WORDS;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned BANK_W = $clog2(TBUF_BANKS);
  localparam int unsigned CTX_COUNT_W = $clog2(CTX_COUNT);

  function automatic am_tbuf_ctx_t flushed(input logic [GEN_W-1:0] gen, input am_tbuf_pos_t start);
    am_tbuf_ctx_t result;
    result = '0;
    result.gen = gen + 1'b1;
    result.head_pos = start;
    result.tail_pos = start;
    return result;
  endfunction

  // TABLES
  logic [SLOT_COUNT-1:0][SLOT_W-1:0] slot_link;
  am_tbuf_ring_t [CTX_COUNT-1:0] ctx_ring;
  logic [CTX_COUNT-1:0] ctx_ready;
  logic [CTX_COUNT-1:0] table_flush;
  logic bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else if (gmx_tbuf_switch) begin
      bank_q <= gmx_tbuf_bank;
    end
  end

  am_tbuf_tables #(
      .CTX_COUNT (CTX_COUNT),
      .SLOT_COUNT(SLOT_COUNT)
  ) u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr      (csr_tbl_wr),
      .bank_in         (bank_q),
      .slot_link       (slot_link),
      .ctx_ring        (ctx_ring),
      .ctx_ready       (ctx_ready),
      .ctx_flush       (table_flush),
      .ctx_moved       (tbuf_dst_moved),
      .applied_bank    (tbuf_dst_bank)
  );

  // CONTEXT STATE
  am_tbuf_ctx_t [CTX_COUNT-1:0] ctx_q;
  logic [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen;
  am_tbuf_cell_t [CTX_COUNT-1:0] head_cell;
  logic [CTX_COUNT-1:0][BANK_W-1:0] head_bank;

  always_comb begin
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      ctx_gen[c] = ctx_q[c].gen;
      if (ctx_q[c].chains != '0 && ctx_q[c].head_gap == '0) begin
        head_cell[c] = locate(pool_page(ctx_q[c].head_page, POOL_BASE), ctx_q[c].head_word);
      end else begin
        head_cell[c] = locate(ring_page(ctx_q[c].head_pos.slot, ctx_q[c].head_pos.part),
                              ctx_q[c].head_pos.word);
      end
      head_bank[c] = head_cell[c].bank;
    end
  end

  // POOL
  logic [WRITERS-1:0] free_valid;
  logic [WRITERS-1:0][POOL_W-1:0] free_page;
  am_tbuf_chain_t read_chain;

  // BANK QUEUE OCCUPANCY
  // A write accepted now reaches its queue two cycles later, so the ingress writer is held off
  // while any queue could not take two more words.
  logic [TBUF_BANKS-1:0][COUNT_W-1:0] queue_count;
  logic queue_room;

  always_comb begin
    queue_room = 1'b1;
    for (int unsigned b = 0; b < TBUF_BANKS; b++) begin
      if (32'(queue_count[b]) + 2 > QUEUE_DEPTH) begin
        queue_room = 1'b0;
      end
    end
  end

  // RESET RELEASE
  // The ingress port accepts nothing until the first edge after reset.
  logic live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Every context number that reaches a per-context array here has passed a range check
  function automatic logic [CTX_COUNT_W-1:0] index_of(input logic [CTX_W-1:0] checked_ctx);
    return checked_ctx[CTX_COUNT_W-1:0];
  endfunction

  // REQUEST STAGE
  // Requests are registered together with the state of their context, so the wide context
  // multiplexer and the pointer update sit in different cycles.
  logic [WRITERS-1:0] write_take;
  logic read_take;
  logic read_refuse;
  logic read_in_range;
  logic [CTX_W-1:0] read_ctx;

  always_comb begin
    for (int unsigned w = 0; w < PORTS; w++) begin
      tbuf_src_wr_ready[w] = EGRESS ? 1'b1 : (live_q && w == 0 && queue_room);
    end
    for (int unsigned w = 0; w < WRITERS; w++) begin
      write_take[w] = src_tbuf_wr_valid[w] && tbuf_src_wr_ready[w] &&
          32'(src_tbuf_wr_word[w].ctx) < CTX_COUNT;
      if (EGRESS && write_take[w]) begin
        write_take[w] = sel_tbuf_port[index_of(src_tbuf_wr_word[w].ctx)] == w[0];
      end
    end
    read_in_range = 32'(dst_tbuf_rd_ctx) < CTX_COUNT;
    read_ctx = read_in_range ? dst_tbuf_rd_ctx : '0;
    read_take = dst_tbuf_rd_valid && !read_refuse;
  end

  // READ REFUSAL
  // An egress read holds its bank's retirement for a cycle, so it is refused when the bank under
  // the head already holds REFUSE_COUNT staged writes on arrival. The read comes from a register
  // and the refusal goes back from one, so no path crosses the two units.
  localparam int unsigned REFUSE_COUNT = 2;

  always_comb begin
    read_refuse = EGRESS && read_in_range &&
        32'(queue_count[head_bank[index_of(read_ctx)]]) >= REFUSE_COUNT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_dst_rd_refused <= 1'b0;
    end else begin
      tbuf_dst_rd_refused <= dst_tbuf_rd_valid && read_refuse;
    end
  end

  logic [WRITERS-1:0] wa_valid_q;
  logic [WRITERS-1:0][CTX_W-1:0] wa_ctx_q;
  logic [WRITERS-1:0] wa_sof_q;
  logic [WRITERS-1:0][DATA_BITS-1:0] wa_data_q;
  am_tbuf_ctx_t [WRITERS-1:0] wa_state_q;
  am_tbuf_ring_t [WRITERS-1:0] wa_ring_q;
  logic [WRITERS-1:0] wa_ready_q;
  logic ra_valid_q;
  logic ra_in_range_q;
  logic [CTX_W-1:0] ra_ctx_q;
  am_tbuf_ctx_t ra_state_q;
  am_tbuf_ring_t ra_ring_q;
  logic ra_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wa_valid_q <= '0;
      ra_valid_q <= 1'b0;
    end else begin
      wa_valid_q <= write_take;
      ra_valid_q <= read_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned w = 0; w < WRITERS; w++) begin
      if (write_take[w]) begin
        wa_ctx_q[w]   <= src_tbuf_wr_word[w].ctx;
        wa_sof_q[w]   <= src_tbuf_wr_word[w].sof;
        wa_data_q[w]  <= src_tbuf_wr_word[w].data[DATA_BITS-1:0];
        wa_state_q[w] <= ctx_q[index_of(src_tbuf_wr_word[w].ctx)];
        wa_ring_q[w]  <= ctx_ring[index_of(src_tbuf_wr_word[w].ctx)];
        wa_ready_q[w] <= ctx_ready[index_of(src_tbuf_wr_word[w].ctx)];
      end
    end
    if (dst_tbuf_rd_valid) begin
      ra_in_range_q <= read_in_range;
      ra_ctx_q <= read_ctx;
      ra_state_q <= ctx_q[index_of(read_ctx)];
      ra_ring_q <= ctx_ring[index_of(read_ctx)];
      ra_ready_q <= ctx_ready[index_of(read_ctx)] && read_in_range;
    end
  end

  // FLUSH REQUESTS
  logic [CTX_COUNT-1:0] sel_q;
  logic [CTX_COUNT-1:0] flush_q;
  logic [CTX_COUNT-1:0] flush_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q   <= '0;
      flush_q <= '0;
    end else begin
      sel_q   <= sel_tbuf_port;
      flush_q <= '0;
      if (EGRESS) begin
        flush_q <= sel_tbuf_port ^ sel_q;
      end
      if (flush_tbuf_valid && 32'(flush_tbuf_ctx) < CTX_COUNT) begin
        flush_q[index_of(flush_tbuf_ctx)] <= 1'b1;
      end
    end
  end

  assign flush_mask = flush_q | table_flush;

  // BYPASS
  // The registered state is one cycle old. A context flushed or stepped in the last cycle takes
  // the value written then instead.
  logic [CTX_COUNT-1:0] flush_last_q;
  logic read_last_q;
  logic [CTX_W-1:0] read_last_ctx_q;
  am_tbuf_ctx_t read_last_state_q;
  logic [WRITERS-1:0] write_last_q;
  logic [WRITERS-1:0][CTX_W-1:0] write_last_ctx_q;
  am_tbuf_ctx_t [WRITERS-1:0] write_last_state_q;

  function automatic am_tbuf_ctx_t bypass(
      input logic [CTX_W-1:0] ctx, input am_tbuf_ctx_t state, input am_tbuf_pos_t start,
      input logic [CTX_COUNT-1:0] flush_last, input logic read_last,
      input logic [CTX_W-1:0] read_last_ctx, input am_tbuf_ctx_t read_last_state,
      input logic [WRITERS-1:0] write_last, input logic [WRITERS-1:0][CTX_W-1:0] write_last_ctx,
      input am_tbuf_ctx_t [WRITERS-1:0] write_last_state);
    am_tbuf_ctx_t result;
    result = state;
    if (read_last && read_last_ctx == ctx) begin
      result = read_last_state;
    end
    for (int unsigned w = 0; w < WRITERS; w++) begin
      if (write_last[w] && write_last_ctx[w] == ctx) begin
        result = write_last_state[w];
      end
    end
    if (flush_last[index_of(ctx)]) begin
      result = flushed(state.gen, start);
    end
    return result;
  endfunction

  am_tbuf_ctx_t read_base;
  am_tbuf_ctx_t [WRITERS-1:0] write_base;

  always_comb begin
    read_base = bypass(
      ra_ctx_q,
      ra_state_q,
      ra_ring_q.start,
      flush_last_q,
      read_last_q,
      read_last_ctx_q,
      read_last_state_q,
      write_last_q,
      write_last_ctx_q,
      write_last_state_q
    );
    for (int unsigned w = 0; w < WRITERS; w++) begin
      write_base[w] = bypass(
        wa_ctx_q[w],
        wa_state_q[w],
        wa_ring_q[w].start,
        flush_last_q,
        read_last_q,
        read_last_ctx_q,
        read_last_state_q,
        write_last_q,
        write_last_ctx_q,
        write_last_state_q
      );
    end
  end

  // READ STEP
  am_tbuf_ctx_t  read_state;
  am_tbuf_read_t read_result;

  am_tbuf_head #(
      .SLOT_COUNT(SLOT_COUNT)
  ) u_head (
      .ctx_state (read_base),
      .ctx_ring  (ra_ring_q),
      .ctx_ready (ra_ready_q),
      .slot_link (slot_link),
      .head_chain(read_chain),
      .do_read   (ra_valid_q),
      .head_state(read_state),
      .head_read (read_result)
  );

  // WRITE STEPS
  // A write to the context read in the same cycle starts from the state after the read.
  // Port 0 is placed first, so a bank that it writes in this cycle has one entry less for port 1.
  // The ingress writer is held off before its words are taken and always finds room.
  am_tbuf_ctx_t [WRITERS-1:0] write_start;
  am_tbuf_ctx_t [WRITERS-1:0] write_state;
  am_tbuf_write_t [WRITERS-1:0] write_result;
  logic [WRITERS-1:0] write_with_read;
  logic [TBUF_BANKS-1:0][COUNT_W-1:0] queue_space;
  logic [TBUF_BANKS-1:0] first_enq;

  for (genvar w = 0; w < WRITERS; w++) begin : g_tail
    am_tbuf_write_t result;
    logic [TBUF_BANKS-1:0] room;

    assign write_with_read[w] = ra_valid_q && ra_in_range_q && ra_ctx_q == wa_ctx_q[w];
    assign write_start[w] = write_with_read[w] ? read_state : write_base[w];

    for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_room
      assign room[b] = !EGRESS || queue_space[b] > COUNT_W'(w != 0 && first_enq[b]);
    end

    am_tbuf_tail #(
        .SLOT_COUNT(SLOT_COUNT),
        .CAP_PAGES (CAP_PAGES)
    ) u_tail (
        .ctx_state      (write_start[w]),
        .ctx_ring       (wa_ring_q[w]),
        .ctx_ready      (wa_ready_q[w]),
        .slot_link      (slot_link),
        .do_write       (wa_valid_q[w]),
        .write_sof      (wa_sof_q[w]),
        .pool_free_valid(free_valid[w]),
        .pool_free_page (free_page[w]),
        .bank_room      (room),
        .tail_state     (write_state[w]),
        .tail_write     (result)
    );

    assign write_result[w] = result;
  end

  // Port 0's write is taken from its own step, not from the shared result arrays, which also
  // carry port 1's write and would close a false loop through the room check.
  logic [BANK_W-1:0] first_bank;

  always_comb begin
    first_bank = cell_of(g_tail[0].result.pool, g_tail[0].result.page, g_tail[0].result.word,
                         POOL_BASE).bank;
    for (int unsigned b = 0; b < TBUF_BANKS; b++) begin
      first_enq[b] = wa_valid_q[0] && !flush_mask[index_of(wa_ctx_q[0])] &&
          g_tail[0].result.valid && first_bank == BANK_W'(b);
    end
  end

  // STATE UPDATE
  logic read_commit;
  logic [WRITERS-1:0] write_commit;
  logic [CTX_COUNT-1:0] release_mask;
  logic [CTX_COUNT-1:0] restart_q;

  always_comb begin
    read_commit  = ra_valid_q && ra_in_range_q && !flush_mask[index_of(ra_ctx_q)];
    release_mask = flush_mask;
    for (int unsigned w = 0; w < WRITERS; w++) begin
      write_commit[w] = wa_valid_q[w] && !flush_mask[index_of(wa_ctx_q[w])];
      if (wa_valid_q[w] && write_result[w].recenter) begin
        release_mask[index_of(wa_ctx_q[w])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < CTX_COUNT; c++) begin
        ctx_q[c] <= '0;
      end
      flush_last_q <= '0;
      restart_q <= '0;
      read_last_q <= 1'b0;
      read_last_ctx_q <= '0;
      read_last_state_q <= '0;
      write_last_q <= '0;
      write_last_ctx_q <= '0;
      write_last_state_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CTX_COUNT; c++) begin
        if (flush_mask[c]) begin
          ctx_q[c] <= flushed(ctx_q[c].gen, ctx_ring[c].start);
        end else begin
          if (read_commit && ra_ctx_q == CTX_W'(c)) begin
            ctx_q[c] <= read_state;
          end
          for (int unsigned w = 0; w < WRITERS; w++) begin
            if (write_commit[w] && wa_ctx_q[w] == CTX_W'(c)) begin
              ctx_q[c] <= write_state[w];
            end
          end
        end
      end
      flush_last_q <= flush_mask;
      restart_q <= release_mask;
      read_last_q <= read_commit;
      read_last_ctx_q <= ra_ctx_q;
      read_last_state_q <= read_state;
      write_last_q <= write_commit;
      write_last_ctx_q <= wa_ctx_q;
      write_last_state_q <= write_state;
    end
  end

  assign tbuf_dst_restart = restart_q;

  // POOL UPDATE
  am_tbuf_pool_write_t [WRITERS-1:0] pool_write;

  always_comb begin
    for (int unsigned w = 0; w < WRITERS; w++) begin
      pool_write[w] = '{
          valid: write_commit[w] && !write_result[w].recenter,
          ctx: wa_ctx_q[w],
          alloc: write_result[w].alloc,
          chain_valid: write_result[w].chain_valid,
          chain_page: write_result[w].chain_page,
          chain_link: write_result[w].chain_link,
          chain_gap: write_result[w].chain_gap
      };
    end
  end

  am_tbuf_pool #(
      .CTX_COUNT (CTX_COUNT),
      .POOL_PAGES(POOL_PAGES),
      .WRITERS   (WRITERS)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_page    (read_base.head_page),
      .head_chain   (read_chain),
      .free_valid   (free_valid),
      .free_page    (free_page),
      .release_mask (release_mask),
      .release_valid(read_commit && read_result.release_valid),
      .release_page (read_result.release_page),
      .pool_write   (pool_write)
  );

  // BANKS
  logic [TBUF_BANKS-1:0][WRITERS-1:0] enq_valid;
  am_tbuf_tag_t [WRITERS-1:0] enq_tag;
  am_tbuf_cell_t [WRITERS-1:0] enq_cell;

  always_comb begin
    enq_valid = '0;
    for (int unsigned w = 0; w < WRITERS; w++) begin
      enq_cell[w] = cell_of(write_result[w].pool, write_result[w].page, write_result[w].word,
                            POOL_BASE);
      enq_tag[w]  = '{addr: enq_cell[w].addr, ctx: wa_ctx_q[w], gen: write_result[w].gen};
      if (write_commit[w] && write_result[w].valid) begin
        enq_valid[enq_cell[w].bank][w] = 1'b1;
      end
    end
  end

  // READ PIPELINE
  // Stage 1 reads the bank and looks up its staging queue, stage 2 selects between the RAM and
  // the forwarded word, and the output register follows.
  logic s1_hit_q;
  logic [BANK_W-1:0] s1_bank_q;
  am_tbuf_tag_t s1_tag_q;
  logic s2_hit_q;
  logic [BANK_W-1:0] s2_bank_q;
  logic [CTX_W-1:0] s2_ctx_q;
  logic s2_fwd_q;
  logic [DATA_BITS-1:0] s2_fwd_data_q;
  logic s2_fwd_sof_q;

  logic [TBUF_BANKS-1:0] bank_fwd_hit;
  logic [TBUF_BANKS-1:0][DATA_BITS-1:0] bank_fwd_data;
  logic [TBUF_BANKS-1:0] bank_fwd_sof;
  logic [TBUF_BANKS-1:0][DATA_BITS-1:0] bank_ram_data;
  logic [TBUF_BANKS-1:0] bank_ram_sof;

  am_tbuf_cell_t read_cell;

  always_comb begin
    read_cell = cell_of(read_result.pool, read_result.page, read_result.word, POOL_BASE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_hit_q <= 1'b0;
      s2_hit_q <= 1'b0;
    end else begin
      s1_hit_q <= ra_valid_q && !read_result.underflow;
      s2_hit_q <= s1_hit_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_bank_q <= read_cell.bank;
    s1_tag_q <= '{addr: read_cell.addr, ctx: ra_ctx_q, gen: read_base.gen};
    s2_bank_q <= s1_bank_q;
    s2_ctx_q <= s1_tag_q.ctx;
    s2_fwd_q <= bank_fwd_hit[s1_bank_q];
    s2_fwd_data_q <= bank_fwd_data[s1_bank_q];
    s2_fwd_sof_q <= bank_fwd_sof[s1_bank_q];
  end

  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_bank
    am_tbuf_bank #(
        .CTX_COUNT  (CTX_COUNT),
        .DATA_BITS  (DATA_BITS),
        .DEPTH      (BANK_DEPTH),
        .QUEUE_DEPTH(QUEUE_DEPTH),
        .WRITERS    (WRITERS)
    ) u_bank (
        .clk        (clk),
        .rst_n      (rst_n),
        .enq_valid  (enq_valid[b]),
        .enq_tag    (enq_tag),
        .enq_sof    (wa_sof_q),
        .enq_data   (wa_data_q),
        .read_valid (s1_hit_q && 32'(s1_bank_q) == b),
        .read_tag   (s1_tag_q),
        .ctx_gen    (ctx_gen),
        .fwd_hit    (bank_fwd_hit[b]),
        .fwd_data   (bank_fwd_data[b]),
        .fwd_sof    (bank_fwd_sof[b]),
        .ram_data   (bank_ram_data[b]),
        .ram_sof    (bank_ram_sof[b]),
        .queue_count(queue_count[b]),
        .queue_space(queue_space[b])
    );
  end

  // READ OUTPUT
  // A read that finds no word (empty, not ready or just flushed) is not reported as valid, because
  // its data is zero and a reader would place it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_dst_rd_valid <= 1'b0;
    end else begin
      tbuf_dst_rd_valid <= s2_hit_q;
    end
  end

  always_ff @(posedge clk) begin
    tbuf_dst_rd_word <= '0;
    tbuf_dst_rd_word.ctx <= s2_ctx_q;
    if (s2_hit_q) begin
      tbuf_dst_rd_word.sof <= s2_fwd_q ? s2_fwd_sof_q : bank_ram_sof[s2_bank_q];
      tbuf_dst_rd_word.data[DATA_BITS-1:0] <= s2_fwd_q ? s2_fwd_data_q : bank_ram_data[s2_bank_q];
    end
  end

  // FILL
  always_comb begin
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      tbuf_dst_fill[c] = ctx_q[c].count;
    end
  end

  // EVENTS
  // Pending events are served round robin, one context a cycle, so each waits at most CTX_COUNT
  // cycles. A context overflows again only after it recenters at its next frame start and refills
  // its ring, which takes longer for any LO ODU frame, so overflow events are not merged.
  // Underflows of one context merge while pending.
  logic [CTX_COUNT-1:0] overflow_q;
  logic [CTX_COUNT-1:0] underflow_q;
  logic [CTX_W-1:0] event_next_q;
  logic [CTX_COUNT-1:0] event_pending;
  logic [CTX_COUNT-1:0] event_ahead;
  logic event_valid;
  logic event_found;
  logic [CTX_W-1:0] event_ctx;

  // An ingress word for a context above the table is dropped and reported as an overflow under
  // its own number, which no context counter takes. Such words merge into one pending event,
  // which takes turns with the context events so that neither kind holds the other off.
  logic foreign_word;
  logic foreign_q;
  logic [CTX_W-1:0] foreign_ctx_q;
  logic foreign_turn_q;
  logic foreign_serve;

  assign foreign_word = !EGRESS && src_tbuf_wr_valid[0] && tbuf_src_wr_ready[0] &&
      32'(src_tbuf_wr_word[0].ctx) >= CTX_COUNT;
  assign foreign_serve = foreign_q && (foreign_turn_q || !event_valid);

  always_comb begin
    event_pending = overflow_q | underflow_q;
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      event_ahead[c] = event_pending[c] && CTX_W'(c) >= event_next_q;
    end
    event_valid = event_pending != '0;
    event_found = 1'b0;
    event_ctx   = '0;
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      if (event_ahead[c] && !event_found) begin
        event_found = 1'b1;
        event_ctx   = CTX_W'(c);
      end
    end
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      if (event_pending[c] && !event_found) begin
        event_found = 1'b1;
        event_ctx   = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
      underflow_q <= '0;
      event_next_q <= '0;
      foreign_q <= 1'b0;
      foreign_ctx_q <= '0;
      foreign_turn_q <= 1'b0;
      tbuf_csr_evt_valid <= 1'b0;
      tbuf_csr_evt <= '0;
    end else begin
      tbuf_csr_evt_valid <= event_valid || foreign_q;
      tbuf_csr_evt <= '{
          overflow: overflow_q[index_of(event_ctx)],
          underflow: underflow_q[index_of(event_ctx)],
          ctx: event_ctx
      };
      if (foreign_serve) begin
        tbuf_csr_evt <= '{overflow: 1'b1, underflow: 1'b0, ctx: foreign_ctx_q};
        foreign_q <= 1'b0;
      end
      if (foreign_word) begin
        foreign_q <= 1'b1;
        foreign_ctx_q <= src_tbuf_wr_word[0].ctx;
      end
      if (event_valid || foreign_q) begin
        foreign_turn_q <= !foreign_serve;
      end
      if (event_valid && !foreign_serve) begin
        overflow_q[index_of(event_ctx)] <= 1'b0;
        underflow_q[index_of(event_ctx)] <= 1'b0;
        event_next_q <= event_ctx + 1'b1;
      end
      for (int unsigned w = 0; w < WRITERS; w++) begin
        if (write_commit[w] && write_result[w].overflow) begin
          overflow_q[index_of(wa_ctx_q[w])] <= 1'b1;
        end
      end
      if (ra_valid_q && ra_in_range_q && read_result.underflow) begin
        underflow_q[index_of(ra_ctx_q)] <= 1'b1;
      end
    end
  end

endmodule
