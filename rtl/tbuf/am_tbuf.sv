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
    output logic                                     tbuf_dst_rd_ready,
    output logic                                     tbuf_dst_rd_valid,
    output am_ctx_word_t                             tbuf_dst_rd_word,
    output logic         [CTX_COUNT-1:0][FILL_W-1:0] tbuf_dst_fill,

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
  localparam int unsigned POOL_BASE = TBUF_PAGES_PER_SLOT * SLOT_COUNT;
  localparam int unsigned PAGES = POOL_BASE + POOL_PAGES;
  localparam int unsigned BANK_DEPTH = PAGES * TBUF_PAGE_WORDS / TBUF_BANKS;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // The bank flip is taken from the bank level, so the switch pulse is not needed here
  logic unused_switch;
  assign unused_switch = gmx_tbuf_switch;

  // BANK AND ADDRESS OF A CELL
  // Word w of page p sits in bank (p + w) mod 8, so consecutive words and neighbouring slots at
  // the same offset fall in different banks.
  function automatic logic [2:0] cell_bank(input logic [TBUF_PAGE_W-1:0] page,
                                           input logic [1:0] word);
    return page[2:0] + 3'(word);
  endfunction

  function automatic logic [7:0] cell_addr(input logic [TBUF_PAGE_W-1:0] page,
                                           input logic [1:0] word);
    return 8'({page[TBUF_PAGE_W-1:3], word});
  endfunction

  function automatic logic [TBUF_PAGE_W-1:0] pool_page(input logic [POOL_W-1:0] index);
    return TBUF_PAGE_W'(POOL_BASE) + TBUF_PAGE_W'(index);
  endfunction

  // TABLES
  logic [SLOT_COUNT-1:0][SLOT_W-1:0] slot_link;
  am_tbuf_ring_t [CTX_COUNT-1:0] ctx_ring;
  logic [CTX_COUNT-1:0] ctx_ready;
  logic [CTX_COUNT-1:0] table_flush;
  logic tables_bank;
  logic bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
    end else begin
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
      .tables_bank     (tables_bank)
  );

  // CONTEXT STATE
  am_tbuf_ctx_t [CTX_COUNT-1:0] ctx_q;
  logic [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen;
  logic [CTX_COUNT-1:0][2:0] head_bank;

  always_comb begin
    for (int c = 0; c < CTX_COUNT; c++) begin
      ctx_gen[c] = ctx_q[c].gen;
      if (ctx_q[c].head_pool) begin
        head_bank[c] = cell_bank(pool_page(ctx_q[c].head_page), ctx_q[c].head_word);
      end else begin
        head_bank[c] = cell_bank(
          TBUF_PAGE_W'({ctx_q[c].head_pos.slot, 2'b00}) +
                                 TBUF_PAGE_W'(ctx_q[c].head_pos.slot) +
                                 TBUF_PAGE_W'(ctx_q[c].head_pos.part),
          ctx_q[c].head_pos.word
        );
      end
    end
  end

  // POOL
  logic [POOL_PAGES-1:0] pool_used_q;
  logic [POOL_PAGES-1:0][CTX_W-1:0] pool_owner_q;
  am_tbuf_chain_t [POOL_PAGES-1:0] chain_q;
  logic [1:0] free_valid;
  logic [1:0][POOL_W-1:0] free_page;

  always_comb begin
    free_valid = '0;
    free_page  = '0;
    for (int p = POOL_PAGES - 1; p >= 0; p--) begin
      if (!pool_used_q[p]) begin
        free_valid[0] = 1'b1;
        free_page[0]  = POOL_W'(p);
      end
    end
    for (int p = POOL_PAGES - 1; p >= 0; p--) begin
      if (!pool_used_q[p] && POOL_W'(p) != free_page[0]) begin
        free_valid[1] = 1'b1;
        free_page[1]  = POOL_W'(p);
      end
    end
  end

  // BANK QUEUE OCCUPANCY
  logic [TBUF_BANKS-1:0][COUNT_W-1:0] queue_count;
  logic [TBUF_BANKS-1:0] bank_busy;
  logic queue_room;

  always_comb begin
    queue_room = 1'b1;
    for (int b = 0; b < TBUF_BANKS; b++) begin
      bank_busy[b] = queue_count[b] != '0;
      if (32'(queue_count[b]) + 2 > QUEUE_DEPTH) begin
        queue_room = 1'b0;
      end
    end
  end

  // WRITE INPUT STAGE
  logic [WRITERS-1:0] w0_valid_q;
  logic [WRITERS-1:0][CTX_W-1:0] w0_ctx_q;
  logic [WRITERS-1:0] w0_sof_q;
  logic [WRITERS-1:0][DATA_BITS-1:0] w0_data_q;
  logic [WRITERS-1:0] write_take;

  always_comb begin
    for (int w = 0; w < PORTS; w++) begin
      tbuf_src_wr_ready[w] = EGRESS ? 1'b1 : (w == 0 && queue_room);
    end
    for (int w = 0; w < WRITERS; w++) begin
      write_take[w] = src_tbuf_wr_valid[w] && tbuf_src_wr_ready[w] &&
          32'(src_tbuf_wr_word[w].ctx) < CTX_COUNT;
      if (EGRESS && write_take[w]) begin
        write_take[w] = sel_tbuf_port[src_tbuf_wr_word[w].ctx] == w[0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w0_valid_q <= '0;
    end else begin
      w0_valid_q <= write_take;
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < WRITERS; w++) begin
      if (write_take[w]) begin
        w0_ctx_q[w]  <= src_tbuf_wr_word[w].ctx;
        w0_sof_q[w]  <= src_tbuf_wr_word[w].sof;
        w0_data_q[w] <= src_tbuf_wr_word[w].data[DATA_BITS-1:0];
      end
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
        flush_q[flush_tbuf_ctx] <= 1'b1;
      end
    end
  end

  assign flush_mask = flush_q | table_flush;

  // READ STEP
  logic read_take;
  logic read_in_range;
  logic [CTX_W-1:0] read_ctx;
  am_tbuf_ctx_t read_state;
  logic read_underflow;
  logic read_pool;
  logic [TBUF_PAGE_W-1:0] read_page;
  logic [1:0] read_word;
  logic release_valid;
  logic [POOL_W-1:0] release_page;

  always_comb begin
    read_in_range = 32'(dst_tbuf_rd_ctx) < CTX_COUNT;
    read_ctx = read_in_range ? dst_tbuf_rd_ctx : '0;
    tbuf_dst_rd_ready = EGRESS ? !(read_in_range && bank_busy[head_bank[read_ctx]]) : 1'b1;
    read_take = dst_tbuf_rd_valid && tbuf_dst_rd_ready;
  end

  am_tbuf_step #(
      .SLOT_COUNT(SLOT_COUNT),
      .CAP_PAGES (CAP_PAGES)
  ) u_read_step (
      .ctx_state        (ctx_q[read_ctx]),
      .ctx_ring         (ctx_ring[read_ctx]),
      .ctx_ready        (ctx_ready[read_ctx] && read_in_range),
      .slot_link        (slot_link),
      .head_chain       (chain_q[ctx_q[read_ctx].head_page]),
      .do_read          (read_take),
      .do_write         (1'b0),
      .write_sof        (1'b0),
      .pool_free_valid  (1'b0),
      .pool_free_page   ('0),
      .step_state       (read_state),
      .read_underflow   (read_underflow),
      .read_pool        (read_pool),
      .read_page        (read_page),
      .read_word        (read_word),
      .release_valid    (release_valid),
      .release_page     (release_page),
      .write_valid      (),
      .write_pool       (),
      .write_page       (),
      .write_word       (),
      .write_gen        (),
      .write_overflow   (),
      .write_recenter   (),
      .alloc_valid      (),
      .chain_write_valid(),
      .chain_write_page (),
      .chain_write_link (),
      .chain_write_split()
  );

  // WRITE STEPS
  // A write step also applies a read of the same context in the same cycle, read first.
  am_tbuf_ctx_t [WRITERS-1:0] write_state;
  logic [WRITERS-1:0] write_valid;
  logic [WRITERS-1:0] write_pool;
  logic [WRITERS-1:0][TBUF_PAGE_W-1:0] write_page;
  logic [WRITERS-1:0][1:0] write_word;
  logic [WRITERS-1:0][GEN_W-1:0] write_gen;
  logic [WRITERS-1:0] write_overflow;
  logic [WRITERS-1:0] write_recenter;
  logic [WRITERS-1:0] alloc_valid;
  logic [WRITERS-1:0] chain_write_valid;
  logic [WRITERS-1:0][POOL_W-1:0] chain_write_page;
  logic [WRITERS-1:0] chain_write_link;
  am_tbuf_split_t [WRITERS-1:0] chain_write_split;
  logic [WRITERS-1:0] write_with_read;

  for (genvar w = 0; w < WRITERS; w++) begin : g_write_step
    assign write_with_read[w] = read_take && read_in_range && dst_tbuf_rd_ctx == w0_ctx_q[w];

    am_tbuf_step #(
        .SLOT_COUNT(SLOT_COUNT),
        .CAP_PAGES (CAP_PAGES)
    ) u_write_step (
        .ctx_state        (ctx_q[w0_ctx_q[w]]),
        .ctx_ring         (ctx_ring[w0_ctx_q[w]]),
        .ctx_ready        (ctx_ready[w0_ctx_q[w]]),
        .slot_link        (slot_link),
        .head_chain       (chain_q[ctx_q[w0_ctx_q[w]].head_page]),
        .do_read          (write_with_read[w]),
        .do_write         (w0_valid_q[w]),
        .write_sof        (w0_sof_q[w]),
        .pool_free_valid  (free_valid[w]),
        .pool_free_page   (free_page[w]),
        .step_state       (write_state[w]),
        .read_underflow   (),
        .read_pool        (),
        .read_page        (),
        .read_word        (),
        .release_valid    (),
        .release_page     (),
        .write_valid      (write_valid[w]),
        .write_pool       (write_pool[w]),
        .write_page       (write_page[w]),
        .write_word       (write_word[w]),
        .write_gen        (write_gen[w]),
        .write_overflow   (write_overflow[w]),
        .write_recenter   (write_recenter[w]),
        .alloc_valid      (alloc_valid[w]),
        .chain_write_valid(chain_write_valid[w]),
        .chain_write_page (chain_write_page[w]),
        .chain_write_link (chain_write_link[w]),
        .chain_write_split(chain_write_split[w])
    );
  end

  // STATE UPDATE
  logic [CTX_COUNT-1:0] release_mask;

  always_comb begin
    release_mask = flush_mask;
    for (int w = 0; w < WRITERS; w++) begin
      if (w0_valid_q[w] && write_recenter[w]) begin
        release_mask[w0_ctx_q[w]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q <= '0;
    end else begin
      for (int c = 0; c < CTX_COUNT; c++) begin
        if (flush_mask[c]) begin
          ctx_q[c] <= '0;
          ctx_q[c].gen <= ctx_q[c].gen + 1'b1;
          ctx_q[c].head_pos <= ctx_ring[c].start;
          ctx_q[c].tail_pos <= ctx_ring[c].start;
        end else begin
          if (read_take && read_in_range && dst_tbuf_rd_ctx == CTX_W'(c)) begin
            ctx_q[c] <= read_state;
          end
          for (int w = 0; w < WRITERS; w++) begin
            if (w0_valid_q[w] && w0_ctx_q[w] == CTX_W'(c)) begin
              ctx_q[c] <= write_state[w];
            end
          end
        end
      end
    end
  end

  // POOL UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_used_q  <= '0;
      pool_owner_q <= '0;
      chain_q      <= '0;
    end else begin
      for (int p = 0; p < POOL_PAGES; p++) begin
        if (pool_used_q[p] && release_mask[pool_owner_q[p]]) begin
          pool_used_q[p] <= 1'b0;
          chain_q[p] <= '0;
        end
      end
      if (release_valid) begin
        pool_used_q[release_page] <= 1'b0;
        chain_q[release_page] <= '0;
      end
      for (int w = 0; w < WRITERS; w++) begin
        if (w0_valid_q[w] && !release_mask[w0_ctx_q[w]]) begin
          if (chain_write_valid[w]) begin
            if (chain_write_link[w]) begin
              chain_q[chain_write_page[w]].link_valid <= 1'b1;
              chain_q[chain_write_page[w]].link <= free_page[w];
            end else begin
              chain_q[chain_write_page[w]].split_valid <= 1'b1;
              chain_q[chain_write_page[w]].split_pos   <= chain_write_split[w].pos;
              chain_q[chain_write_page[w]].split_first <= chain_write_split[w].first;
            end
          end
          if (alloc_valid[w]) begin
            pool_used_q[free_page[w]]  <= 1'b1;
            pool_owner_q[free_page[w]] <= w0_ctx_q[w];
          end
        end
      end
    end
  end

  // BANKS
  logic [TBUF_BANKS-1:0][WRITERS-1:0] enq_valid;
  am_tbuf_tag_t [WRITERS-1:0] enq_tag;
  logic [WRITERS-1:0][TBUF_PAGE_W-1:0] enq_page;

  always_comb begin
    enq_valid = '0;
    for (int w = 0; w < WRITERS; w++) begin
      enq_page[w] = write_pool[w] ? pool_page(POOL_W'(write_page[w])) : write_page[w];
      enq_tag[w] = '{
          addr: cell_addr(enq_page[w], write_word[w]),
          ctx: w0_ctx_q[w],
          gen: write_gen[w],
          sof: w0_sof_q[w]
      };
      if (w0_valid_q[w] && write_valid[w] && !flush_mask[w0_ctx_q[w]]) begin
        enq_valid[cell_bank(enq_page[w], write_word[w])][w] = 1'b1;
      end
    end
  end

  // READ PIPELINE
  // Stage 1 holds the cell, stage 2 reads the bank and looks up staged writes, stage 3 selects
  // between the RAM and the forwarded word, and the output register follows.
  logic s1_valid_q;
  logic s1_hit_q;
  logic [2:0] s1_bank_q;
  am_tbuf_tag_t s1_tag_q;
  logic s2_valid_q;
  logic s2_hit_q;
  logic [2:0] s2_bank_q;
  am_tbuf_tag_t s2_tag_q;
  logic s3_valid_q;
  logic s3_hit_q;
  logic [2:0] s3_bank_q;
  logic [CTX_W-1:0] s3_ctx_q;
  logic s3_fwd_q;
  logic [DATA_BITS-1:0] s3_fwd_data_q;
  logic s3_fwd_sof_q;

  logic [TBUF_PAGE_W-1:0] read_cell_page;
  logic [TBUF_BANKS-1:0] bank_fwd_hit;
  logic [TBUF_BANKS-1:0][DATA_BITS-1:0] bank_fwd_data;
  logic [TBUF_BANKS-1:0] bank_fwd_sof;
  logic [TBUF_BANKS-1:0][DATA_BITS-1:0] bank_ram_data;
  logic [TBUF_BANKS-1:0] bank_ram_sof;

  assign read_cell_page = read_pool ? pool_page(POOL_W'(read_page)) : read_page;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s1_hit_q   <= 1'b0;
      s2_hit_q   <= 1'b0;
      s3_hit_q   <= 1'b0;
    end else begin
      s1_valid_q <= read_take;
      s1_hit_q   <= read_take && !read_underflow;
      s2_valid_q <= s1_valid_q;
      s2_hit_q   <= s1_hit_q;
      s3_valid_q <= s2_valid_q;
      s3_hit_q   <= s2_hit_q;
    end
  end

  always_ff @(posedge clk) begin
    s1_bank_q <= cell_bank(read_cell_page, read_word);
    s1_tag_q <= '{
        addr: cell_addr(read_cell_page, read_word),
        ctx: dst_tbuf_rd_ctx,
        gen: ctx_q[read_ctx].gen,
        sof: 1'b0
    };
    s2_bank_q <= s1_bank_q;
    s2_tag_q <= s1_tag_q;
    s3_bank_q <= s2_bank_q;
    s3_ctx_q <= s2_tag_q.ctx;
    s3_fwd_q <= bank_fwd_hit[s2_bank_q];
    s3_fwd_data_q <= bank_fwd_data[s2_bank_q];
    s3_fwd_sof_q <= bank_fwd_sof[s2_bank_q];
  end

  logic [1:0] keep_valid;
  am_tbuf_tag_t [1:0] keep_tag;

  assign keep_valid = {s2_hit_q, s1_hit_q};
  assign keep_tag   = {s2_tag_q, s1_tag_q};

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
        .enq_data   (w0_data_q),
        .read_valid (s2_hit_q && s2_bank_q == 3'(b)),
        .read_tag   (s2_tag_q),
        .ctx_gen    (ctx_gen),
        .keep_valid (keep_valid),
        .keep_tag   (keep_tag),
        .fwd_hit    (bank_fwd_hit[b]),
        .fwd_data   (bank_fwd_data[b]),
        .fwd_sof    (bank_fwd_sof[b]),
        .ram_data   (bank_ram_data[b]),
        .ram_sof    (bank_ram_sof[b]),
        .queue_count(queue_count[b])
    );
  end

  // READ OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbuf_dst_rd_valid <= 1'b0;
    end else begin
      tbuf_dst_rd_valid <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    tbuf_dst_rd_word <= '0;
    tbuf_dst_rd_word.ctx <= s3_ctx_q;
    if (s3_hit_q) begin
      tbuf_dst_rd_word.sof <= s3_fwd_q ? s3_fwd_sof_q : bank_ram_sof[s3_bank_q];
      tbuf_dst_rd_word.data[DATA_BITS-1:0] <= s3_fwd_q ? s3_fwd_data_q : bank_ram_data[s3_bank_q];
    end
  end

  // FILL
  always_comb begin
    for (int c = 0; c < CTX_COUNT; c++) begin
      tbuf_dst_fill[c] = ctx_q[c].count;
    end
  end

  // EVENTS
  logic [CTX_COUNT-1:0] overflow_q;
  logic [CTX_COUNT-1:0] underflow_q;
  logic event_valid;
  logic [CTX_W-1:0] event_ctx;

  always_comb begin
    event_valid = 1'b0;
    event_ctx   = '0;
    for (int c = CTX_COUNT - 1; c >= 0; c--) begin
      if (overflow_q[c] || underflow_q[c]) begin
        event_valid = 1'b1;
        event_ctx   = CTX_W'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overflow_q <= '0;
      underflow_q <= '0;
      tbuf_csr_evt_valid <= 1'b0;
      tbuf_csr_evt <= '0;
    end else begin
      tbuf_csr_evt_valid <= event_valid;
      tbuf_csr_evt <= '{
          overflow: overflow_q[event_ctx],
          underflow: underflow_q[event_ctx],
          ctx: event_ctx
      };
      if (event_valid) begin
        overflow_q[event_ctx]  <= 1'b0;
        underflow_q[event_ctx] <= 1'b0;
      end
      for (int w = 0; w < WRITERS; w++) begin
        if (w0_valid_q[w] && write_overflow[w] && !flush_mask[w0_ctx_q[w]]) begin
          overflow_q[w0_ctx_q[w]] <= 1'b1;
        end
      end
      if (read_take && read_underflow && read_in_range) begin
        underflow_q[read_ctx] <= 1'b1;
      end
    end
  end

  // Out-of-range reads are answered but cannot be named in an event
  logic unused_tables_bank;
  assign unused_tables_bank = tables_bank;

endmodule
