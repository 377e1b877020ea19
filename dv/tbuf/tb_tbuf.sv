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
  logic rd_ready;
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
      .clk               (clk),
      .rst_n             (rst_n),
      .src_tbuf_wr_valid (wr_valid),
      .src_tbuf_wr_word  (wr_word),
      .tbuf_src_wr_ready (wr_ready),
      .dst_tbuf_rd_valid (rd_valid),
      .dst_tbuf_rd_ctx   (rd_ctx),
      .tbuf_dst_rd_ready (rd_ready),
      .tbuf_dst_rd_valid (out_valid),
      .tbuf_dst_rd_word  (out_word),
      .tbuf_dst_fill     (fill),
      .csr_tbl_wr_valid  (tbl_valid),
      .csr_tbl_wr        (tbl),
      .gmx_tbuf_bank     (bank),
      .gmx_tbuf_switch   (bank_switch),
      .sel_tbuf_port     (sel),
      .flush_tbuf_valid  (flush_valid),
      .flush_tbuf_ctx    (flush_ctx),
      .tbuf_csr_evt_valid(evt_valid),
      .tbuf_csr_evt      (evt)
  );

  bind am_tbuf am_tbuf_chk #(
      .EGRESS     (EGRESS),
      .CTX_COUNT  (CTX_COUNT),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .CAP_PAGES  (CAP_PAGES)
  ) u_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_q            (ctx_q),
      .read_take        (read_take),
      .read_in_range    (read_in_range),
      .dst_tbuf_rd_ctx  (dst_tbuf_rd_ctx),
      .w0_valid_q       (2'(w0_valid_q)),
      .w0_ctx_q         (14'(w0_ctx_q)),
      .flush_mask       (flush_mask),
      .queue_count      (queue_count),
      .bank_fwd_hit     (bank_fwd_hit),
      .s2_hit_q         (s2_hit_q),
      .s2_bank_q        (s2_bank_q),
      .tbuf_src_wr_ready(tbuf_src_wr_ready[0]),
      .src_tbuf_wr_valid(src_tbuf_wr_valid)
  );

  // MODEL AND SCOREBOARD
  int overflow_events[CTX];
  int underflow_events[CTX];
  int model_overflows[CTX];
  int model_underflows[CTX];
  tbuf_model model;
  int cycle;
  int errors;
  int reads_checked;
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

      // reads, then writes of the last cycle, then flushes
      if (rd_valid && rd_ready) begin
        e.hit = model.read(int'(rd_ctx), e.data, e.sof);
        e.ctx = int'(rd_ctx);
        e.due = cycle + TBUF_RD_LATENCY;
        expected.push_back(e);
      end else if (rd_valid && !rd_ready) begin
        yields++;
      end
      for (int w = 0; w < WRITERS; w++) begin
        if (pend_valid[w]) begin
          model.write(int'(pend_word[w].ctx), pend_word[w].data, pend_word[w].sof, w, free_start);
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
        pend_valid[w] = wr_valid[w] && wr_ready[w] && (!EGRESS || sel[wr_word[w].ctx] == w[0]);
        pend_word[w]  = wr_word[w];
      end
      flush_pend = flush_valid;
      flush_pend_ctx = int'(flush_ctx);
      if (!EGRESS && wr_valid[0] && !wr_ready[0]) begin
        stall++;
        if (stall > longest_stall) longest_stall = stall;
      end else begin
        stall = 0;
      end
    end else begin
      pend_valid = '0;
      flush_pend = 1'b0;
      expected.delete();
    end
    sel_prev2 <= sel_prev;
    sel_prev  <= sel;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        expect_t e;
        if (expected.size() == 0) begin
          fail("read data without a request");
        end else begin
          e = expected.pop_front();
          if (e.due != cycle) fail($sformatf("read latency off, due %0d", e.due));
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
        if (32'(fill[c]) != model.count(c)) begin
          fail($sformatf("fill of ctx %0d is %0d, model %0d", c, fill[c], model.count(c)));
        end
      end
      // events coalesce, so each context may report at most as many as the model saw
      if (evt_valid) begin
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

  // WATCHDOG
  int limit;
  initial begin
    if (!$value$plusargs("limit=%d", limit)) limit = 400000;
    wait (cycle > limit);
    $fatal(1, "watchdog: %0d cycles", limit);
  end

  // DRIVER STATE
  int serial  [CTX];
  int slots_of[CTX];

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
    for (int c = 0; c < CTX; c++) serial[c] = 0;
    rst_n = 1'b1;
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
        // ctx 0 has one slot; ctx 1..7 take the whole pool
        for (int c = 0; c < CTX; c++) slots_of[c] = 0;
        for (int c = 0; c < 8; c++) slots_of[c] = 1;
        configure(1'b0);
        for (int h = 0; h < 4; h++) begin
          int overflows_before;
          // move the head of ctx 0 to word h
          for (int k = 0; k < h; k++) drive(0, 0, -1);
          for (int k = 0; k < h; k++) drive(0, -1, 0);
          // exhaust the pool from other contexts
          for (int k = 0; k < 7 * 84; k++) drive(0, 1 + k % 7, -1);
          if (model.pool_free != 0) fail("pool not exhausted");
          overflows_before = model.overflows;
          for (int k = 0; k < 20; k++) drive(0, 0, -1);
          step(2);
          if (model.overflows != overflows_before) fail("overflow inside the reservation");
          if (fill[0] != 20) fail("ring does not hold 20 words");
          drive(0, 0, -1);
          step(2);
          if (model.overflows != overflows_before + 1) fail("no overflow past the reservation");
          drain(8);
          for (int c = 0; c < 8; c++) begin
            flush_valid = 1'b1;
            flush_ctx   = CTX_W'(c);
            step();
          end
          flush_valid = 1'b0;
          step(4);
          // pool insertion at head offset h: 20 words in the ring, then 9 in the pool
          for (int k = 0; k < h; k++) drive(0, 0, -1);
          for (int k = 0; k < h; k++) drive(0, -1, 0);
          for (int k = 0; k < 29; k++) drive(0, 0, -1);
          if (model.pool_inserts == 0) fail("no pool page inserted");
          // interleave: read some, write more so the tail rejoins the ring behind the chain
          for (int k = 0; k < 6; k++) drive(0, 0, 0);
          for (int k = 0; k < 7; k++) drive(0, -1, 0);
          for (int k = 0; k < 12; k++) drive(0, 0, -1);
          drain(8);
          flush_valid = 1'b1;
          flush_ctx   = '0;
          step();
          flush_valid = 1'b0;
          step(4);
        end
        random_traffic(30000, 75, 60, 2, 0);
        drain(8);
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
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    idle();
    step(200);
    for (int c = 0; c < CTX; c++) begin
      if (model_overflows[c] > 0 && overflow_events[c] == 0)
        fail($sformatf("overflow event missing for ctx %0d", c));
    end
    $display("RESULT reads_checked %0d", reads_checked);
    $display("RESULT writes %0d", writes_done);
    $display("RESULT overflows %0d", model.overflows);
    $display("RESULT underflows %0d", model.underflows);
    $display("RESULT pool_pages_inserted %0d", model.pool_inserts);
    if (!EGRESS) $display("RESULT longest_writer_stall_cycles %0d", longest_stall);
    if (EGRESS) $display("RESULT reader_yields %0d", yields);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
