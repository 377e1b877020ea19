// Testbench of the tributary buffer against the reference model.
module tb_tbuf;
  import am_pkg::*;

  parameter bit EGRESS = 1'b0;
  localparam int unsigned WRITERS = EGRESS ? 2 : 1;
  localparam int unsigned CTX = CONTEXTS;
  localparam int unsigned FRAME_WORDS = 24;

  `include "tbuf_model.sv"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  // DUT
  logic [PORTS-1:0] wr_valid;
  am_ctx_word_t [PORTS-1:0] wr_word;
  logic [PORTS-1:0] wr_ready;
  logic rd_valid;
  logic [CTX_W-1:0] rd_ctx;
  logic rd_refused;
  logic out_valid;
  am_ctx_word_t out_word;
  logic [CTX-1:0][FILL_W-1:0] fill;
  logic tbl_valid;
  am_tbl_wr_t tbl;
  logic bank;
  logic bank_switch;
  logic [CTX-1:0] sel;
  logic flush_valid;
  logic [CTX_W-1:0] flush_ctx;
  logic evt_valid;
  am_tbuf_evt_t evt;

  am_tbuf #(
      .EGRESS(EGRESS)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .src_tbuf_wr_valid  (wr_valid),
      .src_tbuf_wr_word   (wr_word),
      .tbuf_src_wr_ready  (wr_ready),
      .dst_tbuf_rd_valid  (rd_valid),
      .dst_tbuf_rd_ctx    (rd_ctx),
      .tbuf_dst_rd_refused(rd_refused),
      .tbuf_dst_rd_valid  (out_valid),
      .tbuf_dst_rd_word   (out_word),
      .tbuf_dst_fill      (fill),
      .csr_tbl_wr_valid   (tbl_valid),
      .csr_tbl_wr         (tbl),
      .gmx_tbuf_bank      (bank),
      .gmx_tbuf_switch    (bank_switch),
      .sel_tbuf_port      (sel),
      .flush_tbuf_valid   (flush_valid),
      .flush_tbuf_ctx     (flush_ctx),
      .tbuf_csr_evt_valid (evt_valid),
      .tbuf_csr_evt       (evt)
  );

  bind am_tbuf am_tbuf_chk #(
      .EGRESS     (EGRESS),
      .CTX_COUNT  (CTX_COUNT),
      .SLOT_COUNT (SLOT_COUNT),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CAP_PAGES  (CAP_PAGES),
      .BANK_DEPTH (BANK_DEPTH)
  ) u_chk (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctx_q              (ctx_q),
      .ctx_ring           (ctx_ring),
      .ctx_ready          (ctx_ready),
      .ra_valid_q         (ra_valid_q),
      .ra_in_range_q      (ra_in_range_q),
      .ra_ctx_q           (ra_ctx_q),
      .wa_valid_q         (2'(wa_valid_q)),
      .wa_ctx_q           (14'(wa_ctx_q)),
      .flush_mask         (flush_mask),
      .queue_count        (queue_count),
      .bank_fwd_hit       (bank_fwd_hit),
      .write_commit       (2'(write_commit)),
      .enq_tag            ((2 * $bits(am_tbuf_tag_t))'(enq_tag)),
      .s1_hit_q           (s1_hit_q),
      .s1_tag_q           (s1_tag_q),
      .tbuf_src_wr_ready  (tbuf_src_wr_ready[0]),
      .src_tbuf_wr_valid  (src_tbuf_wr_valid),
      .dst_tbuf_rd_valid  (dst_tbuf_rd_valid),
      .dst_tbuf_rd_ctx    (dst_tbuf_rd_ctx),
      .tbuf_dst_rd_refused(tbuf_dst_rd_refused)
  );

  // STAGING QUEUE MODEL
  // Used only while every written and read word of the scenario lies in a one-slot ring, where
  // the cell and so the bank follow from the ring word index. The queue of a bank holds at most
  // QUEUE_DEPTH words, port 0 is placed first, and a word that finds the queue full is dropped as
  // an overflow of its context.
  localparam int unsigned QUEUE_DEPTH = 4;
  bit queue_model;
  int queue_fill[TBUF_BANKS];
  int read_bank;
  int slots_of[CTX];
  int first_slot_of[CTX];

  // Bank of a ring word of a one-slot context, -1 for any other context
  function automatic int ring_bank(int c, int ring_word);
    int page;
    if (slots_of[c] != 1) return -1;
    page = TBUF_PAGES_PER_SLOT * first_slot_of[c] + ring_word / TBUF_PAGE_WORDS;
    return (page + ring_word % TBUF_PAGE_WORDS) % TBUF_BANKS;
  endfunction

  // MODEL AND SCOREBOARD
  int overflow_events[CTX];
  int underflow_events[CTX];
  int model_overflows[CTX];
  int model_underflows[CTX];
  int foreign_taken;  // ingress words for contexts CTX to 127
  int foreign_events;
  tbuf_model model;
  int cycle;
  int errors;
  int reads_checked;
  int misses_checked;
  bit fill_unchecked[CTX];  // context whose move is still pending in the design
  int writes_done;
  int longest_stall;
  int stall;
  int yields;

  typedef struct {
    bit hit;
    logic [255:0] data;
    logic sof;
    int ctx;
    int due;
  } expect_t;
  expect_t expected[$];

  logic [WRITERS-1:0] pend_valid;
  am_ctx_word_t [WRITERS-1:0] pend_word;
  logic flush_pend;
  int flush_pend_ctx;
  logic read_pend;
  int read_pend_ctx;
  logic [CTX-1:0] sel_prev;
  logic [CTX-1:0] sel_prev2;

  task automatic fail(string msg);
    errors++;
    $display("%%Error cycle %0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int free_start;
      expect_t e;
      model.begin_cycle();
      free_start = model.pool_free;

      // Staging queues: one entry retires unless the bank is read in this cycle
      for (int b = 0; b < TBUF_BANKS; b++) begin
        if (queue_fill[b] > 0 && b != read_bank) queue_fill[b]--;
      end
      read_bank = -1;

      // requests of the last cycle: reads, then writes, then flushes
      // A read is answered in the cycle after it, and a refused one leaves no trace.
      if (read_pend && rd_refused) begin
        yields++;
        if (!EGRESS) fail("ingress read refused");
      end else if (read_pend) begin
        e.hit = model.read(read_pend_ctx, e.data, e.sof);
        e.ctx = read_pend_ctx;
        e.due = cycle + TBUF_RD_LATENCY - 1;
        expected.push_back(e);
        if (queue_model && e.hit) begin
          if (model.last_read_ring < 0) fail("queue model: read of a pool word");
          read_bank = ring_bank(read_pend_ctx, model.last_read_ring);
          if (read_bank < 0) fail($sformatf("queue model: read of ctx %0d", read_pend_ctx));
        end
      end
      for (int w = 0; w < WRITERS; w++) begin
        if (pend_valid[w]) begin
          int c;
          int ring_word;
          bit refused;
          c = int'(pend_word[w].ctx);
          refused = 0;
          if (queue_model) begin
            ring_word = model.next_ring_word(c, pend_word[w].sof);
            if (ring_word == -1) fail($sformatf("queue model: ctx %0d left its ring", c));
            if (ring_word >= 0) begin
              int b;
              b = ring_bank(c, ring_word);
              if (b < 0) begin
                fail($sformatf("queue model: write of ctx %0d", c));
              end else if (queue_fill[b] >= QUEUE_DEPTH) begin
                refused = 1;
              end else begin
                queue_fill[b]++;
              end
            end
          end
          model.write(c, pend_word[w].data, pend_word[w].sof, w, free_start, refused);
          writes_done++;
        end
      end
      if (flush_pend) model.flush(flush_pend_ctx);
      if (EGRESS) begin
        for (int c = 0; c < CTX; c++) begin
          if (sel_prev[c] != sel_prev2[c]) model.flush(c);
        end
      end
      for (int c = 0; c < CTX; c++) begin
        if (model.overflow_pending[c]) model_overflows[c]++;
        if (model.underflow_pending[c]) model_underflows[c]++;
        model.overflow_pending[c]  = 0;
        model.underflow_pending[c] = 0;
      end
      model.end_cycle();

      for (int w = 0; w < WRITERS; w++) begin
        pend_valid[w] = wr_valid[w] && wr_ready[w] && 32'(wr_word[w].ctx) < CTX &&
            (!EGRESS || sel[wr_word[w].ctx] == w[0]);
        pend_word[w]  = wr_word[w];
      end
      flush_pend = flush_valid;
      flush_pend_ctx = int'(flush_ctx);
      read_pend = rd_valid;
      read_pend_ctx = int'(rd_ctx);
      if (!EGRESS && wr_valid[0] && wr_ready[0] && 32'(wr_word[0].ctx) >= CTX) foreign_taken++;
      if (!EGRESS && wr_valid[0] && !wr_ready[0]) begin
        stall++;
        if (stall > longest_stall) longest_stall = stall;
      end else begin
        stall = 0;
      end
    end else begin
      pend_valid = '0;
      flush_pend = 1'b0;
      read_pend  = 1'b0;
      expected.delete();
      queue_fill = '{default: 0};
      read_bank  = -1;
    end
    sel_prev2 <= sel_prev;
    sel_prev  <= sel;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // Misses return nothing
      bit miss_now;
      miss_now = 0;
      while (expected.size() != 0 && !expected[0].hit && expected[0].due <= cycle) begin
        if (expected[0].due == cycle) miss_now = 1;
        misses_checked++;
        void'(expected.pop_front());
      end
      if (expected.size() != 0 && expected[0].due < cycle) begin
        fail($sformatf("no word for a read of ctx %0d due at %0d", expected[0].ctx, expected[0].due
             ));
        void'(expected.pop_front());
      end
      if (out_valid) begin
        expect_t e;
        if (miss_now) begin
          fail($sformatf("valid word %h on a read that missed", out_word.data[255:192]));
        end else if (expected.size() == 0 || expected[0].due != cycle) begin
          fail("read data without a request");
        end else begin
          e = expected.pop_front();
          if (out_word.ctx != CTX_W'(e.ctx)) fail("read ctx mismatch");
          if (out_word.data != e.data || out_word.sof != e.sof) begin
            fail($sformatf(
                 "ctx %0d data %h sof %0d, expected %h sof %0d",
                 e.ctx,
                 out_word.data[255:192],
                 out_word.sof,
                 e.data[255:192],
                 e.sof
                 ));
          end
          reads_checked++;
        end
      end
      for (int c = 0; c < CTX; c++) begin
        if (!fill_unchecked[c] && 32'(fill[c]) != model.count(c)) begin
          fail($sformatf("fill of ctx %0d is %0d, model %0d", c, fill[c], model.count(c)));
        end
      end
      // events coalesce, so each context may report at most as many as the model saw
      // a word for a context above the table is one overflow event under its own number
      if (evt_valid && 32'(evt.ctx) >= CTX) begin
        foreign_events++;
        if (!evt.overflow || evt.underflow || foreign_events > foreign_taken)
          fail($sformatf("unexpected event of ctx %0d", evt.ctx));
      end else if (evt_valid) begin
        if (evt.overflow) begin
          overflow_events[evt.ctx]++;
          if (overflow_events[evt.ctx] > model_overflows[evt.ctx])
            fail($sformatf("unexpected overflow event ctx %0d", evt.ctx));
        end
        if (evt.underflow) begin
          underflow_events[evt.ctx]++;
          if (underflow_events[evt.ctx] > model_underflows[evt.ctx])
            fail($sformatf("unexpected underflow event ctx %0d", evt.ctx));
        end
      end
    end
  end

  // STALE STAGED WRITES
  int stale_drops[TBUF_BANKS];

  int queue_peak [TBUF_BANKS];

  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_probe
    always @(posedge clk) begin
      if (rst_n && dut.g_bank[b].u_bank.count_q != '0 && dut.g_bank[b].u_bank.head_stale)
        stale_drops[b]++;
      if (rst_n && int'(dut.g_bank[b].u_bank.count_q) > queue_peak[b])
        queue_peak[b] = int'(dut.g_bank[b].u_bank.count_q);
    end
  end

  // BANK QUEUES AND FORWARDING
  // The queue counts are compared with the state that a directed case sets up or with the
  // staging queue model. A case may also set up whether the bank held a staged write two cycles
  // before the read arrives, when a reader would have chosen it.
  logic [TBUF_BANKS-1:0][2:0] queue_now;
  logic bank0_staged_q;
  logic bank0_staged_before;  // bank 0 held a staged write in the cycle before the read's choice
  int forwards;
  int case_peak;

  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_queue_now
    assign queue_now[b] = dut.g_bank[b].u_bank.count_q;
  end

  always @(posedge clk) begin
    bank0_staged_q <= queue_now[0] != 0;
    bank0_staged_before <= bank0_staged_q;
    if (rst_n && dut.s2_hit_q && dut.s2_fwd_q) forwards++;
    for (int b = 0; b < TBUF_BANKS; b++) begin
      if (rst_n && int'(queue_now[b]) > case_peak) case_peak = int'(queue_now[b]);
    end
  end

  function automatic int stale_total();
    int total;
    total = 0;
    foreach (stale_drops[b]) total += stale_drops[b];
    return total;
  endfunction

  // WATCHDOG
  int limit;
  initial begin
    if (!$value$plusargs("limit=%d", limit)) limit = 400000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

  // DRIVER STATE
  int serial[CTX];

  function automatic am_ctx_word_t make_word(int c);
    am_ctx_word_t word;
    word.ctx  = CTX_W'(c);
    word.sof  = serial[c] % FRAME_WORDS == 0;
    word.data = {32'(c), 32'(serial[c]), 192'($urandom) ^ {6{$urandom}}};
    serial[c]++;
    return word;
  endfunction

  task automatic idle();
    wr_valid = '0;
    rd_valid = 1'b0;
    flush_valid = 1'b0;
    tbl_valid = 1'b0;
  endtask

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // One cycle of traffic: write on writer w to c (if c >= 0), read r (if r >= 0)
  task automatic drive(int w, int c, int r);
    wr_valid = '0;
    if (c >= 0) begin
      wr_valid[w] = 1'b1;
      wr_word[w] <= make_word(c);
    end
    rd_valid = r >= 0;
    rd_ctx <= CTX_W'(r < 0 ? 0 : r);
    step();
    // hold an ingress word until it is taken
    while (!EGRESS && c >= 0 && !wr_ready[0]) begin
      rd_valid = 1'b0;
      step();
    end
    wr_valid = '0;
    rd_valid = 1'b0;
  endtask

  // One cycle with a write on port 0 to c0 and on port 1 to c1, and read r (each if 0 or more)
  task automatic drive_pair(int c0, int c1, int r);
    wr_valid = {c1 >= 0, c0 >= 0};
    if (c0 >= 0) wr_word[0] = make_word(c0);
    if (c1 >= 0) wr_word[1] = make_word(c1);
    rd_valid = r >= 0;
    rd_ctx   = CTX_W'(r < 0 ? 0 : r);
    step();
    wr_valid = '0;
    rd_valid = 1'b0;
  endtask

  // Tables: context c gets slots_of[c] slots, taken in turn from the contexts when interleaved
  task automatic configure(bit interleave);
    int next_slot;
    bit new_bank;
    int owner[SLOTS];
    int left[CTX];
    new_bank = !bank;
    for (int s = 0; s < SLOTS; s++) owner[s] = -1;
    next_slot = 0;
    for (int c = 0; c < CTX; c++) left[c] = slots_of[c];
    if (interleave) begin
      bit any;
      do begin
        any = 0;
        for (int c = 0; c < CTX; c++) begin
          if (left[c] > 0 && next_slot < SLOTS) begin
            owner[next_slot] = c;
            next_slot++;
            left[c]--;
            any = 1;
          end
        end
      end while (any);
    end else begin
      for (int c = 0; c < CTX; c++) begin
        for (int k = 0; k < slots_of[c]; k++) begin
          owner[next_slot] = c;
          next_slot++;
        end
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      tbl = '0;
      tbl.bank = new_bank;
      tbl.is_ctx = 1'b0;
      tbl.index = SLOT_W'(s);
      tbl.slot.valid = owner[s] >= 0;
      tbl.slot.ctx = CTX_W'(owner[s] < 0 ? 0 : owner[s]);
      tbl_valid = 1'b1;
      step();
    end
    for (int c = 0; c < CTX; c++) begin
      int first;
      first = 0;
      for (int s = SLOTS - 1; s >= 0; s--) if (owner[s] == c) first = s;
      first_slot_of[c] = first;
      tbl = '0;
      tbl.bank = new_bank;
      tbl.is_ctx = 1'b1;
      tbl.index = CTX_W'(c);
      tbl.cfg.enable = slots_of[c] > 0;
      tbl.cfg.kind = ODUFLEX;
      tbl.cfg.slot_count = SLOT_W'(slots_of[c]);
      tbl.cfg.first_slot = SLOT_W'(first);
      tbl_valid = 1'b1;
      step();
    end
    tbl_valid = 1'b0;
    step(600);
    bank = new_bank;
    bank_switch = 1'b1;
    step();
    bank_switch = 1'b0;
    // every context is rebuilt here, so the model flushes all of them
    for (int c = 0; c < CTX; c++) begin
      model.flush(c);
      model.ready[c] = slots_of[c] > 0;
      model.ring_cap[c] = 20 * slots_of[c];
      serial[c] = 0;
    end
    model.pool_free += model.released;
    model.released = 0;
    step(8);
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    idle();
    step(4);
    model.reset();
    for (int c = 0; c < CTX; c++) begin
      serial[c] = 0;
      overflow_events[c] = 0;
      model_overflows[c] = 0;
    end
    rst_n = 1'b1;
  endtask

  // Single table entries and the bank flip
  task automatic set_slot(bit table_bank, int s, int c);
    tbl = '0;
    tbl.bank = table_bank;
    tbl.index = SLOT_W'(s);
    tbl.slot.valid = c >= 0;
    tbl.slot.ctx = CTX_W'(c < 0 ? 0 : c);
    tbl_valid = 1'b1;
    step();
    tbl_valid = 1'b0;
  endtask

  task automatic set_ctx(bit table_bank, int c, am_odu_kind_e kind, bit sub, int parent, int count,
                         int first);
    tbl = '0;
    tbl.bank = table_bank;
    tbl.is_ctx = 1'b1;
    tbl.index = CTX_W'(c);
    tbl.cfg.enable = count > 0;
    tbl.cfg.kind = kind;
    tbl.cfg.sub = sub;
    tbl.cfg.parent = CTX_W'(parent);
    tbl.cfg.slot_count = SLOT_W'(count);
    tbl.cfg.first_slot = SLOT_W'(first);
    tbl_valid = 1'b1;
    step();
    tbl_valid = 1'b0;
  endtask

  task automatic flip();
    bank = !bank;
    bank_switch = 1'b1;
    step();
    bank_switch = 1'b0;
  endtask

  // Move a context to new pages in the model: it starts empty with a new ring
  function automatic void model_rebuild(int c, int ring_words);
    model.flush(c);
    model.ready[c] = ring_words > 0;
    model.ring_cap[c] = ring_words;
    serial[c] = 0;
  endfunction

  // Apply the shadow bank once its walk is done, with the ring of every context in the model
  task automatic apply_rings(int ring_of[CTX]);
    step(600);
    flip();
    for (int c = 0; c < CTX; c++) model_rebuild(c, ring_of[c]);
    model.pool_free += model.released;
    model.released = 0;
    step(2000);
  endtask

  // Words for every listed context, then the victims read back in full. A faulty context has no
  // ring, so its words must leave no fill and no trace in any victim.
  task automatic isolation_check(int victims[$], int faulty[$], int words);
    int reads_before;
    reads_before = reads_checked;
    foreach (victims[i]) fill_to(victims[i], words);
    foreach (faulty[i]) fill_to(faulty[i], words);
    step(20);
    foreach (victims[i]) for (int k = 0; k < words; k++) read_taken(victims[i]);
    drain(CTX);
    if (reads_checked - reads_before != words * victims.size())
      fail($sformatf("%0d victim reads checked", reads_checked - reads_before));
    foreach (faulty[i]) begin
      if (fill[faulty[i]] != '0) fail($sformatf("faulty ctx %0d holds %0d words", faulty[i],
                                                fill[faulty[i]]));
    end
  endtask

  // Write exactly n words to context c
  // A read of a directed case goes again until the buffer takes it. Its answer comes in the
  // cycle after it, which is where drive() returns.
  task automatic read_taken(int c);
    do drive(0, -1, c); while (EGRESS && rd_refused);
  endtask

  task automatic fill_to(int c, int n);
    for (int k = 0; k < n; k++) drive(EGRESS ? int'(sel[c]) : 0, c, -1);
  endtask

  // One ingress word for context c, which may lie above the table
  task automatic drive_foreign(int c);
    wr_valid[0] = 1'b1;
    wr_word[0] <= '{ctx: CTX_W'(c), sof: 1'b1, data: {8{$urandom}}};
    step();
    while (!wr_ready[0]) step();
    wr_valid = '0;
  endtask

  // Random traffic: writes to the write set, reads from the read set
  task automatic random_traffic(int cycles, int write_pct, int read_pct, int contexts,
                                int flush_pct);
    for (int k = 0; k < cycles; k++) begin
      int c;
      int r;
      int w;
      c = ($urandom % 100 < write_pct) ? int'($urandom % contexts) : -1;
      r = ($urandom % 100 < read_pct) ? int'($urandom % contexts) : -1;
      w = EGRESS ? int'($urandom % 2) : 0;
      if (EGRESS && c >= 0 && $urandom % 4 != 0) w = int'(sel[c]);
      if ($urandom % 1000 < flush_pct) begin
        flush_valid = 1'b1;
        flush_ctx   = CTX_W'($urandom % contexts);
      end
      drive(w, c, r);
      flush_valid = 1'b0;
    end
  endtask

  task automatic drain(int contexts);
    for (int k = 0; k < 3000; k++) begin
      bit any;
      any = 0;
      for (int c = 0; c < contexts; c++) begin
        if (model.count(c) > 0) begin
          drive(0, -1, c);
          any = 1;
        end
      end
      if (!any) break;
    end
    step(20);
  endtask

  // READS AGAINST BUSY FLAGS
  // Contexts have one slot each. A context is placed empty or with a few words and its head at
  // the first ring word that falls in bank 0, so the next write of an empty one and the next read
  // of a filled one both meet the queue of bank 0.
  int busy_reads_taken;
  int busy_reads_refused;
  int clear_reads_refused;

  function automatic int first_word_in_bank0(int c);
    for (int k = 0; k < 20; k++) if (ring_bank(c, k) == 0) return k;
    return -1;
  endfunction

  function automatic bit listed(int c, int list[$]);
    foreach (list[i]) if (list[i] == c) return 1;
    return 0;
  endfunction

  task automatic place(int c, int words);
    int head;
    head = first_word_in_bank0(c);
    flush_valid = 1'b1;
    flush_ctx = CTX_W'(c);
    step();
    flush_valid = 1'b0;
    step(4);
    fill_to(c, head + words);
    for (int k = 0; k < head; k++) read_taken(c);
    step(10);
  endtask

  // One write to c on its own port
  task automatic write_one(int c);
    drive_pair(sel[c] ? -1 : c, sel[c] ? c : -1, -1);
  endtask

  // Read t, whose head lies in bank 0, in this cycle together with the writes of the cycle, after
  // checking that bank 0 held a staged write or not in the cycle before a reader would have
  // chosen this read, and holds the staged writes that the case has set up now. A read is
  // refused exactly when that queue holds two staged writes.
  task automatic read_against(int t, int c0, int c1, bit busy_before, int staged);
    if (bank0_staged_before != busy_before)
      fail($sformatf("setup: bank 0 staged a write before the choice: %0d", bank0_staged_before));
    if (int'(queue_now[0]) != staged)
      fail($sformatf("setup: bank 0 holds %0d staged writes, not %0d", queue_now[0], staged));
    drive_pair(c0, c1, t);
    if (rd_refused != (staged >= 2))
      fail($sformatf("read of ctx %0d with %0d staged writes refused %0d", t, staged, rd_refused));
    if (rd_refused && busy_before) busy_reads_refused++;
    if (rd_refused && !busy_before) clear_reads_refused++;
    if (!rd_refused && busy_before) busy_reads_taken++;
  endtask

  // SCENARIOS
  string scenario;

  initial begin
    model = new(CTX, TBUF_POOL_PAGES, TBUF_CAP_PAGES);
    idle();
    wr_word = '0;
    rd_ctx = '0;
    tbl = '0;
    bank = 1'b0;
    bank_switch = 1'b0;
    sel = '0;
    flush_ctx = '0;
    pend_valid = '0;
    flush_pend = 1'b0;
    read_pend = 1'b0;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "random";
    step(3);
    rst_n = 1'b1;

    // access in the first cycle after reset: nothing is configured yet
    drive(0, 3, 3);
    step(10);

    case (scenario)
      "random": begin
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        slots_of[0] = 1;
        slots_of[1] = 2;
        slots_of[2] = 4;
        slots_of[3] = 1;
        slots_of[4] = 8;
        slots_of[5] = 1;
        slots_of[6] = 3;
        slots_of[7] = 1;
        configure(1'b1);
        if (EGRESS) sel = CTX'($urandom) ^ CTX'({$urandom, $urandom, $urandom});
        random_traffic(20000, 70, 60, 8, 2);
        random_traffic(20000, 50, 55, 8, 0);
        random_traffic(8000, 90, 20, 8, 0);
        drain(8);
        random_traffic(10000, 60, 60, 8, 3);
        // reset in mid-traffic, then an access in the first cycle after it
        fork
          random_traffic(400, 80, 70, 8, 0);
          begin
            step(200);
            do_reset();
          end
        join
        drive(0, 0, 0);
        bank = 1'b0;
        step(5);
        configure(1'b0);
        random_traffic(20000, 60, 60, 8, 2);
        drain(8);
      end
      "offsets": begin
        // contexts 1 to 7 take the whole pool; contexts 0 and 8 are checked at every head offset
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        for (int c = 0; c < 8; c++) slots_of[c] = 1;
        slots_of[8] = 3;
        configure(1'b0);
        for (int target = 0; target <= 8; target += 8) begin
          int words;
          words = 20 * slots_of[target];
          for (int h = 0; h < 4; h++) begin
            int overflows_before;
            int shift;
            shift = 4 * (target == 0 ? 2 : 7) + h;
            // move the head to word h of a page inside the ring
            for (int k = 0; k < shift; k++) drive(0, target, -1);
            for (int k = 0; k < shift; k++) drive(0, -1, target);
            // exhaust the pool from other contexts
            for (int k = 0; k < 7 * 84; k++) drive(0, 1 + k % 7, -1);
            if (model.pool_free != 0) fail("pool not exhausted");
            overflows_before = model.overflows;
            fill_to(target, words);
            step(2);
            if (model.overflows != overflows_before) fail("overflow inside the reservation");
            if (32'(fill[target]) != words)
              fail($sformatf("ring of ctx %0d holds %0d words", target, fill[target]));
            drive(0, target, -1);
            step(2);
            if (model.overflows != overflows_before + 1) fail("no overflow past the reservation");
            drain(9);
            for (int c = 0; c < 9; c++) begin
              flush_valid = 1'b1;
              flush_ctx   = CTX_W'(c);
              step();
            end
            flush_valid = 1'b0;
            step(4);
            // pool insertion at head offset h: a full ring, then 9 words in three pool pages
            for (int k = 0; k < shift; k++) drive(0, target, -1);
            for (int k = 0; k < shift; k++) drive(0, -1, target);
            fill_to(target, words + 9);
            if (model.pool_inserts == 0) fail("no pool page inserted");
            // the tail rejoins the ring behind the first chain, then starts a second chain
            for (int k = 0; k < 6; k++) drive(0, target, target);
            for (int k = 0; k < 7; k++) drive(0, -1, target);
            for (int k = 0; k < 12; k++) drive(0, target, -1);
            for (int k = 0; k < 5; k++) drive(0, -1, target);
            for (int k = 0; k < 9; k++) drive(0, target, -1);
            drain(9);
            flush_valid = 1'b1;
            flush_ctx   = CTX_W'(target);
            step();
            flush_valid = 1'b0;
            step(4);
          end
        end
        // 20 + 64 words fit with the head at word h of the oldest pool page
        for (int h = 0; h < 4; h++) begin
          int overflows_before;
          overflows_before = model.overflows;
          fill_to(0, 20 + 4 * TBUF_CAP_PAGES);
          for (int k = 0; k < 20 + h; k++) drive(0, -1, 0);
          fill_to(0, 20 + h);
          step(2);
          if (model.overflows != overflows_before)
            fail($sformatf("cap reached at head word %0d", h));
          if (32'(fill[0]) != 20 + 4 * TBUF_CAP_PAGES)
            fail($sformatf("ctx 0 holds %0d words at head word %0d", fill[0], h));
          drain(1);
        end
        random_traffic(30000, 75, 60, 2, 0);
        drain(9);
      end
      "aligned": begin
        // every context one slot at the same page offset, then one 80-slot ODUflex
        for (int c = 0; c < CTX; c++) slots_of[c] = 1;
        configure(1'b0);
        if (EGRESS) for (int c = 0; c < CTX; c++) sel[c] = c[0];
        for (int round = 0; round < 60; round++) begin
          for (int c = 0; c < CTX; c++)
          drive(EGRESS ? c % 2 : 0, c, (round > 2) ? (c + 40) % CTX : -1);
        end
        drain(CTX);
        // Context 0 writes the bank that a read of context 8 holds, then is flushed while that
        // write is still staged and is written again at once. Slots 0 and 8 share their banks.
        for (int k = 0; k < 4; k++) begin
          for (int c = 0; c <= 8; c += 8) begin
            flush_valid = 1'b1;
            flush_ctx   = CTX_W'(c);
            step();
          end
          flush_valid = 1'b0;
          step(4);
          fill_to(0, k);
          fill_to(8, k + 1);
          for (int i = 0; i < k; i++) read_taken(0);
          for (int i = 0; i < k; i++) read_taken(8);
          step(4);
          drive(0, 0, 8);
          flush_valid = 1'b1;
          flush_ctx   = '0;
          step();
          flush_valid = 1'b0;
          drive(0, 0, -1);
          step(4);
          drain(9);
        end
        if (stale_total() < 4) fail($sformatf("only %0d stale writes dropped", stale_total()));
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        slots_of[5] = 80;
        configure(1'b0);
        if (EGRESS) sel = '0;
        for (int k = 0; k < 20000; k++) drive(0, 5, (k > 30 && $urandom % 100 < 95) ? 5 : -1);
        drain(CTX);
      end
      "egress": begin
        // both writers at full rate on their own contexts, reader yielding
        for (int c = 0; c < CTX; c++) slots_of[c] = (c < 16) ? 1 + c % 3 : 0;
        configure(1'b1);
        for (int c = 0; c < CTX; c++) sel[c] = c[0];
        for (int k = 0; k < 30000; k++) begin
          int c0;
          int c1;
          c0 = 2 * int'($urandom % 8);
          c1 = 2 * int'($urandom % 8) + 1;
          wr_valid = 2'b11;
          wr_word[0] = make_word(c0);
          wr_word[1] = make_word(c1);
          rd_valid = $urandom % 100 < 97;
          rd_ctx = CTX_W'($urandom % 16);
          if ($urandom % 500 == 0) begin
            // flush with writes staged, the freed page is taken again at once
            flush_valid = 1'b1;
            flush_ctx   = CTX_W'(c0);
          end
          if ($urandom % 700 == 0) sel[$urandom%16] = !sel[$urandom%16];
          step();
          flush_valid = 1'b0;
        end
        idle();
        drain(16);
      end
      "queue-full": begin
        // Contexts 8k start their rings in bank 0, those with bit 3 clear on port 0 and the others
        // on port 1. Two words a cycle for bank 0 fill its queue, first with the queue retiring
        // one word a cycle and then behind two reads of bank 0.
        int burst[10];
        if (!EGRESS) $fatal(1, "scenario queue-full needs the egress build");
        for (int c = 0; c < CTX; c++) slots_of[c] = 1;
        configure(1'b0);
        for (int c = 0; c < CTX; c++) sel[c] = c[3];
        for (int k = 0; k < 10; k++) burst[k] = 8 * k;
        step(4);
        queue_model = 1;
        for (int round = 0; round < 2; round++) begin
          if (round == 1) begin
            foreach (burst[k]) begin
              flush_valid = 1'b1;
              flush_ctx   = CTX_W'(burst[k]);
              step();
            end
            flush_valid = 1'b0;
            step(4);
            drive(0, 0, -1);
            drive(1, 8, -1);
            step(4);
          end
          for (int k = 2 * round; k < 10; k += 2) begin
            drive_pair(burst[k], burst[k+1], (round == 1 && k < 6) ? burst[k/2-1] : -1);
          end
          idle();
          step(4);
          drain(CTX);
          // a refused context drops its words up to its next frame start and resumes there
          for (int k = 0; k < FRAME_WORDS + 2; k++) begin
            foreach (burst[i]) drive(int'(sel[burst[i]]), burst[i], -1);
            if (k % 4 == 3) drain(CTX);
          end
          drain(CTX);
        end
        queue_model = 0;
        if (model.refusals == 0) fail("no write met a full staging queue");
      end
      "read-busy": begin
        // Port 0 writes the contexts with bit 3 of their number clear and port 1 the others.
        // Each case places its contexts, lets the queues empty and then runs cycle by cycle,
        // with cycle r the arrival of the read under test.
        int port_ctx[2][$];
        int refusals_before;
        int forwards_before;
        int fill_before;
        if (!EGRESS) $fatal(1, "scenario read-busy needs the egress build");
        for (int c = 0; c < CTX; c++) slots_of[c] = 1;
        configure(1'b0);
        for (int c = 0; c < CTX; c++) sel[c] = c[3];
        // Contexts of each port that reach bank 0 within their first four ring words
        for (int c = 0; c < CTX; c++) if (first_word_in_bank0(c) <= 3) port_ctx[c/8%2].push_back(c);
        step(4);
        queue_model = 1;

        // One staged write, after others, head word in the RAM: the read is taken. Single
        // writes to bank 0 in r-4 to r-2 keep the bank busy from r-3 to r-1.
        for (int w = 0; w < 2; w++) begin
          refusals_before = model.refusals;
          place(port_ctx[0][0], 2);
          for (int k = 1; k < 4; k++) place(port_ctx[(w+k)%2][k], 0);
          for (int k = 1; k < 4; k++) write_one(port_ctx[(w+k)%2][k]);  // r-4 to r-2
          step();  // r-1
          read_against(port_ctx[0][0], -1, -1, 1'b1, 1);
          step(10);
          if (model.refusals != refusals_before) fail("write refused beside one staged write");
        end

        // One staged write that is the head word itself, held in the queue by three reads of
        // bank 0 until the read under test forwards it. A write of another context in r-4 keeps
        // the bank busy in r-3.
        for (int w = 0; w < 2; w++) begin
          int target;
          target = port_ctx[w][3];
          refusals_before = model.refusals;
          place(target, 0);
          place(port_ctx[w][7], 0);
          for (int k = 4; k < 7; k++) place(port_ctx[1-w][k], 1);
          forwards_before = forwards;
          write_one(port_ctx[w][7]);  // r-4
          drive_pair(w == 0 ? target : -1, w == 1 ? target : -1, port_ctx[1-w][4]);  // r-3
          drive_pair(-1, -1, port_ctx[1-w][5]);  // r-2
          drive_pair(-1, -1, port_ctx[1-w][6]);  // r-1
          read_against(target, -1, -1, 1'b1, 1);
          step(10);
          if (forwards != forwards_before + 1)
            fail($sformatf("%0d words forwarded, not 1", forwards - forwards_before));
          if (model.refusals != refusals_before) fail("write refused beside one staged write");
        end

        // Two staged writes, from both ports in cycle r-2, with single writes in r-4 and r-3 before
        // them or without: the read is refused and moves nothing. In cycle r+1 one write is left
        // and the same read is taken.
        for (int busy_before = 1; busy_before >= 0; busy_before--) begin
          int target;
          target = port_ctx[0][7];
          place(target, 2);
          for (int k = 8; k < 10; k++) place(port_ctx[0][k], 0);
          for (int k = 8; k < 10; k++) place(port_ctx[1][k], 0);
          fill_before = int'(fill[target]);
          if (busy_before == 1) begin
            write_one(port_ctx[0][9]);  // r-4
            write_one(port_ctx[1][9]);  // r-3
          end
          drive_pair(port_ctx[0][8], port_ctx[1][8], -1);  // r-2
          step();  // r-1
          read_against(target, -1, -1, busy_before[0], 2);
          read_against(target, -1, -1, busy_before[0], 1);
          step(10);
          if (int'(fill[target]) != fill_before - 1)
            fail($sformatf("ctx %0d holds %0d words after one taken read", target, fill[target]));
        end

        // Both ports write bank 0 in r-1 to r+1 behind single writes in r-4 to r-2. The read in
        // r meets one staged write and is taken, so the queue does not retire in r+2, reaches 4
        // entries and refuses the port 1 write of r+1. The same writes without the read also
        // reach 4 entries and refuse nothing.
        for (int with_read = 1; with_read >= 0; with_read--) begin
          int target;
          target = port_ctx[1][9];
          refusals_before = model.refusals;
          place(target, 2);
          for (int k = 10; k < 16; k++) place(port_ctx[0][k], 0);
          for (int k = 10; k < 13; k++) place(port_ctx[1][k], 0);
          case_peak = 0;
          for (int k = 10; k < 13; k++) write_one(port_ctx[0][k]);  // r-4 to r-2
          drive_pair(port_ctx[0][13], port_ctx[1][10], -1);  // r-1
          if (with_read == 1) read_against(target, port_ctx[0][14], port_ctx[1][11], 1'b1, 1);
          else drive_pair(port_ctx[0][14], port_ctx[1][11], -1);
          drive_pair(port_ctx[0][15], port_ctx[1][12], -1);  // r+1
          step(10);
          if (case_peak != QUEUE_DEPTH) fail($sformatf("bank 0 queue peaked at %0d", case_peak));
          if (model.refusals != refusals_before + with_read)
            fail($sformatf(
                 "%0d writes refused, not %0d", model.refusals - refusals_before, with_read));
        end
        idle();
        step(4);
        drain(CTX);

        // Random traffic on both ports, with a write to bank 0 and a read of a head word in
        // bank 0 preferred whenever a context offers one. The staging queue model gives the count
        // on arrival and the count two cycles before. The model takes the requests of a cycle one
        // cycle late and knows the head of two cycles before, so a context touched in the last
        // three cycles is not read and one written in the last cycle is not written.
        begin
          int last[$];
          int before_last[$];
          int third_last[$];
          int fill0;
          int fill0_last;
          int fill0_before_last;
          case_peak = 0;
          fill0_last = queue_fill[0];
          fill0_before_last = queue_fill[0];
          for (int k = 0; k < 20000; k++) begin
            int pick[2];
            int r;
            for (int w = 0; w < 2; w++) begin
              int offers[$];
              int others[$];
              offers.delete();
              others.delete();
              pick[w] = -1;
              for (int c = 0; c < CTX; c++) begin
                int word;
                if (sel[c] != w[0] || listed(c, last) || model.count(c) >= 16) continue;
                word = model.next_ring_word(c, serial[c] % FRAME_WORDS == 0);
                if (word >= 0 && ring_bank(c, word) == 0) offers.push_back(c);
                else others.push_back(c);
              end
              if ($urandom % 100 < 50) begin
                if (offers.size() != 0 && $urandom % 100 < 98)
                  pick[w] = offers[$urandom%offers.size()];
                else if (others.size() != 0) pick[w] = others[$urandom%others.size()];
              end
            end
            // Heads in bank 0 are kept for the cycles in which its queue holds two writes, less
            // often read when it holds fewer, and the other contexts are read meanwhile
            begin
              int heads[$];
              int rest [$];
              heads.delete();
              rest.delete();
              r = -1;
              for (int c = 0; c < CTX; c++) begin
                if (listed(c, last) || listed(c, before_last) || listed(c, third_last)) continue;
                if (c == pick[0] || c == pick[1]) continue;
                if (model.count(c) == 0) continue;
                if (ring_bank(c, model.ring_head[c]) == 0) heads.push_back(c);
                else rest.push_back(c);
              end
              if (heads.size() != 0 && (queue_fill[0] >= 2 || $urandom % 100 < 10)) begin
                r = heads[$urandom%heads.size()];
              end else if (rest.size() != 0) begin
                r = rest[$urandom%rest.size()];
              end
            end
            third_last = before_last;
            before_last = last;
            last = '{pick[0], pick[1], r};
            fill0 = queue_fill[0];
            if (r >= 0 && ring_bank(r, model.ring_head[r]) == 0) begin
              read_against(r, pick[0], pick[1], fill0_before_last > 0, fill0);
            end else begin
              drive_pair(pick[0], pick[1], r);
            end
            fill0_before_last = fill0_last;
            fill0_last = fill0;
          end
        end
        idle();
        step(4);
        drain(CTX);
        queue_model = 0;
        if (case_peak > QUEUE_DEPTH) fail($sformatf("a queue peaked at %0d", case_peak));
        $display("RESULT stream_queue_peak %0d", case_peak);
        $display("RESULT reads_taken_in_busy_bank %0d", busy_reads_taken);
        $display("RESULT reads_refused_in_busy_bank %0d", busy_reads_refused);
        $display("RESULT reads_refused_in_bank_idle_before %0d", clear_reads_refused);
        if (busy_reads_taken < 100 || busy_reads_refused < 10)
          fail("too few reads of bank 0 while it was busy");
      end
      "switch": begin
        // contexts 0 to 5 keep their traffic while context 7 moves and context 8 is added
        int moved_owner[SLOTS];
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        slots_of[0] = 1;
        slots_of[1] = 2;
        slots_of[2] = 1;
        slots_of[3] = 3;
        slots_of[4] = 1;
        slots_of[5] = 2;
        slots_of[6] = 1;
        slots_of[7] = 2;
        configure(1'b1);
        if (EGRESS) sel = '0;
        random_traffic(4000, 70, 55, 8, 0);
        for (int c = 6; c < 8; c++) while (model.count(c) > 0) drive(0, -1, c);
        fork
          random_traffic(3000, 75, 55, 6, 0);
          begin
            bit shadow;
            shadow = !bank;
            for (int s = 0; s < SLOTS; s++) begin
              moved_owner[s] = -1;
            end
            // the interleaved map of configure, with context 7 moved to slots 60 and 61
            begin
              int next_slot;
              int left[8];
              bit any;
              next_slot = 0;
              for (int c = 0; c < 8; c++) left[c] = slots_of[c];
              do begin
                any = 0;
                for (int c = 0; c < 8; c++) begin
                  if (left[c] > 0) begin
                    moved_owner[next_slot] = (c == 7) ? -1 : c;
                    next_slot++;
                    left[c]--;
                    any = 1;
                  end
                end
              end while (any);
            end
            moved_owner[60] = 7;
            moved_owner[61] = 7;
            moved_owner[62] = 8;
            for (int s = 0; s < SLOTS; s++) set_slot(shadow, s, moved_owner[s]);
            for (int c = 0; c < CTX; c++) begin
              int first;
              int count;
              first = 0;
              count = 0;
              for (int s = SLOTS - 1; s >= 0; s--) begin
                if (moved_owner[s] == c) begin
                  first = s;
                  count++;
                end
              end
              set_ctx(shadow, c, ODUFLEX, 1'b0, 0, count, first);
            end
            step(600);
            flip();
            model_rebuild(7, 40);
            model_rebuild(8, 20);
            slots_of[8] = 1;
          end
        join
        step(8);
        random_traffic(6000, 65, 55, 9, 0);
        drain(9);

        // Context 8 moves to slot 63 with a flip that comes before the walk of the new bank
        // ends. The old bank is then written to match at once and must not hide the move.
        begin
          bit shadow;
          shadow = !bank;
          for (int s = 0; s < SLOTS; s++) set_slot(shadow, s, moved_owner[s]);
          for (int c = 0; c < CTX; c++) begin
            int first;
            int count;
            first = 0;
            count = 0;
            for (int s = SLOTS - 1; s >= 0; s--) begin
              if (moved_owner[s] == c) begin
                first = s;
                count++;
              end
            end
            set_ctx(shadow, c, ODUFLEX, 1'b0, 0, count, first);
          end
          step(600);
          fill_to(8, 10);
          moved_owner[62] = -1;
          moved_owner[63] = 8;
          set_slot(shadow, 62, -1);
          set_slot(shadow, 63, 8);
          set_ctx(shadow, 8, ODUFLEX, 1'b0, 0, 1, 63);
          // The move takes effect when the walk ends, so the fill of context 8 is left
          // unchecked until then and it gets no traffic.
          flip();
          fill_unchecked[8] = 1'b1;
          model_rebuild(8, 20);
          set_slot(!shadow, 62, -1);
          set_slot(!shadow, 63, 8);
          set_ctx(!shadow, 8, ODUFLEX, 1'b0, 0, 1, 63);
          random_traffic(1000, 70, 55, 6, 0);
          fill_unchecked[8] = 1'b0;
          if (fill[8] != '0) fail($sformatf("context 8 kept %0d words across its move", fill[8]));
          random_traffic(4000, 65, 55, 9, 0);
          drain(9);
        end
      end
      "sub": begin
        // AMP sub-tributaries fill their own pages exactly, with no pool page
        int subs[$];
        int ring_of[CTX];
        int inserts_before;
        bit shadow;
        shadow = !bank;
        for (int s = 0; s < SLOTS; s++) begin
          set_slot(shadow, s, s < 31 ? 10 : s < 39 ? 40 : s < 70 ? 50 : -1);
        end
        for (int c = 0; c < CTX; c++) ring_of[c] = 0;
        for (int c = 0; c < CTX; c++) begin
          if (c == 10) set_ctx(shadow, c, ODU3, 1'b0, 0, 31, 0);
          else if (c >= 20 && c < 36) begin
            set_ctx(shadow, c, ODU1, 1'b1, 10, 1, c - 20);
            ring_of[c] = 36;
          end else if (c == 40) set_ctx(shadow, c, ODU2, 1'b0, 0, 8, 31);
          else if (c >= 41 && c < 45) begin
            set_ctx(shadow, c, ODU1, 1'b1, 40, 1, c - 41);
            ring_of[c] = 40;
          end else if (c == 50) set_ctx(shadow, c, ODU3, 1'b0, 0, 31, 39);
          else if (c == 51) begin
            set_ctx(shadow, c, ODU2, 1'b1, 50, 4, 4);
            ring_of[c] = 152;
          end else if (c == 52) begin
            set_ctx(shadow, c, ODU1, 1'b1, 50, 1, 0);
            ring_of[c] = 36;
          end else if (c >= 53 && c < 61) begin
            set_ctx(shadow, c, ODU1, 1'b1, 50, 1, c - 45);
            ring_of[c] = 36;
          end else set_ctx(shadow, c, ODU0, 1'b0, 0, 0, 0);
        end
        step(600);
        flip();
        for (int c = 0; c < CTX; c++) begin
          model_rebuild(c, ring_of[c]);
          if (ring_of[c] > 0) subs.push_back(c);
        end
        model.pool_free += model.released;
        model.released = 0;
        step(2000);
        if (EGRESS) for (int c = 0; c < CTX; c++) sel[c] = c[0];
        // carriers hold no pages
        drive(EGRESS ? 0 : 0, 10, 10);
        drive(0, 40, 50);
        inserts_before = model.pool_inserts;
        for (int k = 0; k < 152; k++) begin
          foreach (subs[i])
          if (k < ring_of[subs[i]]) drive(EGRESS ? int'(sel[subs[i]]) : 0, subs[i], -1);
        end
        step(4);
        if (model.pool_inserts != inserts_before) fail("sub-tributary ring took a pool page");
        foreach (subs[i]) begin
          if (32'(fill[subs[i]]) != ring_of[subs[i]])
            fail($sformatf("sub %0d holds %0d words", subs[i], fill[subs[i]]));
        end
        drain(CTX);
        for (int k = 0; k < 20000; k++) begin
          int c;
          int r;
          c = subs[$urandom%subs.size()];
          r = ($urandom % 100 < 55) ? subs[$urandom%subs.size()] : -1;
          drive(EGRESS ? int'(sel[c]) : 0, c, r);
        end
        drain(CTX);
      end
      // A sub-tributary whose PARENT lies above the table has no carrier, so its words must not
      // reach the pages of context 0 on slot 0
      "orphan-sub": begin
        bit shadow;
        if (EGRESS) $fatal(1, "scenario orphan-sub needs the ingress build");
        shadow = !bank;
        set_slot(shadow, 0, 0);
        set_ctx(shadow, 0, ODU0, 1'b0, 0, 1, 0);
        set_ctx(shadow, 1, ODU1, 1'b1, 100, 1, 0);
        step(600);
        flip();
        for (int c = 0; c < CTX; c++) model_rebuild(c, c == 0 ? 20 : 0);
        fill_unchecked[1] = 1'b1;
        model.pool_free += model.released;
        model.released = 0;
        step(100);
        fill_to(0, 4);
        fill_to(1, 4);
        step(20);
        for (int k = 0; k < 4; k++) read_taken(0);
        drain(1);
        if (reads_checked != 4) fail($sformatf("%0d reads of context 0 checked", reads_checked));
      end
      // A carrier that is disabled in the bank in force carries nothing, first with the entry as
      // written and then after a flip that removes the carrier and gives its slots to context 0
      "parent-disabled": begin
        int ring_of[CTX];
        bit shadow;
        if (EGRESS) $fatal(1, "scenario parent-disabled needs the ingress build");
        shadow = !bank;
        set_slot(shadow, 0, 0);
        set_ctx(shadow, 0, ODU0, 1'b0, 0, 1, 0);
        set_ctx(shadow, 1, ODU1, 1'b1, 2, 1, 0);
        set_ctx(shadow, 2, ODU3, 1'b0, 0, 0, 0);
        ring_of = '{default: 0};
        ring_of[0] = 20;
        apply_rings(ring_of);
        isolation_check('{0}, '{1, 2}, 4);

        shadow = !bank;
        set_slot(shadow, 0, 0);
        for (int s = 1; s < 32; s++) set_slot(shadow, s, 2);
        set_ctx(shadow, 0, ODU0, 1'b0, 0, 1, 0);
        set_ctx(shadow, 1, ODU1, 1'b1, 2, 1, 0);
        set_ctx(shadow, 2, ODU3, 1'b0, 0, 31, 1);
        ring_of[1] = 36;
        apply_rings(ring_of);
        isolation_check('{0, 1}, '{}, 4);

        shadow = !bank;
        for (int s = 0; s < 32; s++) set_slot(shadow, s, 0);
        set_ctx(shadow, 0, ODUFLEX, 1'b0, 0, 32, 0);
        set_ctx(shadow, 1, ODU1, 1'b1, 2, 1, 0);
        set_ctx(shadow, 2, ODU3, 1'b0, 0, 0, 1);
        ring_of = '{default: 0};
        ring_of[0] = 640;
        apply_rings(ring_of);
        isolation_check('{0}, '{1, 2}, 24);
      end
      // PARENT names a context that is not a direct ODU2 or ODU3: an ODU0, an ODU2e and a
      // sub-tributary. Each named context keeps its own ring and no sub-tributary gets one.
      "parent-kind": begin
        int ring_of[CTX];
        bit shadow;
        if (EGRESS) $fatal(1, "scenario parent-kind needs the ingress build");
        shadow = !bank;
        set_slot(shadow, 0, 0);
        for (int s = 1; s < 9; s++) set_slot(shadow, s, 2);
        set_slot(shadow, 9, 6);
        set_ctx(shadow, 0, ODU0, 1'b0, 0, 1, 0);
        set_ctx(shadow, 1, ODU1, 1'b1, 0, 1, 0);
        set_ctx(shadow, 2, ODU2E, 1'b0, 0, 8, 1);
        set_ctx(shadow, 3, ODU1, 1'b1, 2, 1, 0);
        set_ctx(shadow, 4, ODU3, 1'b1, 100, 1, 9);
        set_ctx(shadow, 5, ODU1, 1'b1, 4, 1, 0);
        set_ctx(shadow, 6, ODU0, 1'b0, 0, 1, 9);
        ring_of = '{default: 0};
        ring_of[0] = 20;
        ring_of[2] = 160;
        ring_of[6] = 20;
        apply_rings(ring_of);
        isolation_check('{0, 2, 6}, '{1, 3, 4, 5}, 24);
      end
      // Sub-tributaries whose carrier slots do not fit their carrier: FIRST_SLOT 16 in an ODU3,
      // an ODU2 off its group of four, FIRST_SLOT 4 in an ODU2, an ODU2 in an ODU2 and an ODU0
      // kind. Contexts 2 to 5 are correct sub-tributaries on the pages the others would take.
      "sub-slots": begin
        int ring_of[CTX];
        bit shadow;
        if (EGRESS) $fatal(1, "scenario sub-slots needs the ingress build");
        shadow = !bank;
        for (int s = 0; s < 39; s++) set_slot(shadow, s, s < 31 ? 0 : 1);
        set_ctx(shadow, 0, ODU3, 1'b0, 0, 31, 0);
        set_ctx(shadow, 1, ODU2, 1'b0, 0, 8, 31);
        set_ctx(shadow, 2, ODU1, 1'b1, 0, 1, 0);
        set_ctx(shadow, 3, ODU1, 1'b1, 0, 1, 3);
        set_ctx(shadow, 4, ODU1, 1'b1, 1, 1, 0);
        set_ctx(shadow, 5, ODU2, 1'b1, 0, 4, 4);
        set_ctx(shadow, 6, ODU1, 1'b1, 0, 1, 16);
        set_ctx(shadow, 7, ODU2, 1'b1, 0, 4, 2);
        set_ctx(shadow, 8, ODU1, 1'b1, 1, 1, 4);
        set_ctx(shadow, 9, ODU2, 1'b1, 1, 4, 0);
        set_ctx(shadow, 11, ODU0, 1'b1, 0, 1, 8);
        ring_of = '{default: 0};
        ring_of[2] = 36;
        ring_of[3] = 36;
        ring_of[4] = 40;
        ring_of[5] = 152;
        apply_rings(ring_of);
        isolation_check('{2, 3, 4, 5}, '{6, 7, 8, 9, 11}, 24);
      end
      // Words for contexts CTX to 127 among the traffic of eight contexts: each is taken and
      // dropped, reported as an overflow event under its own number, and touches no context
      "foreign": begin
        if (EGRESS) $fatal(1, "scenario foreign needs the ingress build");
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        for (int c = 0; c < 8; c++) slots_of[c] = 1 + c % 3;
        configure(1'b0);
        for (int k = 0; k < 4000; k++) begin
          if (k % 5 == 0) drive_foreign(CTX + int'($urandom % (2 ** CTX_W - CTX)));
          else random_traffic(1, 70, 60, 8, 0);
        end
        drive_foreign(2 ** CTX_W - 1);
        drain(8);
        step(100);
        $display("RESULT foreign_words %0d", foreign_taken);
        $display("RESULT foreign_events %0d", foreign_events);
        if (foreign_taken != 801 || foreign_events == 0) fail("foreign words not reported");
      end
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    idle();
    step(200);
    for (int c = 0; c < CTX; c++) begin
      if (overflow_events[c] != model_overflows[c])
        fail($sformatf(
             "ctx %0d reported %0d overflow events, model %0d",
             c,
             overflow_events[c],
             model_overflows[c]
             ));
    end
    if (model.underflows != 0 && misses_checked == 0) fail("no read miss was checked");
    if (expected.size() != 0) fail($sformatf("%0d reads never returned", expected.size()));
    $display("RESULT reads_checked %0d", reads_checked);
    $display("RESULT misses_checked %0d", misses_checked);
    $display("RESULT writes %0d", writes_done);
    $display("RESULT overflows %0d", model.overflows);
    $display("RESULT underflows %0d", model.underflows);
    $display("RESULT pool_pages_inserted %0d", model.pool_inserts);
    if (!EGRESS) $display("RESULT longest_writer_stall_cycles %0d", longest_stall);
    if (EGRESS) $display("RESULT reader_yields %0d", yields);
    $display("RESULT stale_writes_dropped %0d", stale_total());
    if (EGRESS) $display("RESULT staging_writes_refused %0d", model.refusals);
    begin
      int peak;
      peak = 0;
      foreach (queue_peak[b]) if (queue_peak[b] > peak) peak = queue_peak[b];
      $display("RESULT staging_queue_peak %0d", peak);
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
