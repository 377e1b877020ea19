module tb_formal_sva;
  import am_pkg::*;

  localparam int unsigned CTX_COUNT = 4;
  localparam int unsigned DATA_BITS = 64;
  localparam int unsigned SLOT_COUNT = 4;
  localparam int unsigned CAP_PAGES = 2;
  // The cap counts unread pool words, so a context can hold one page more than the cap while
  // its oldest page is partly read. The pool has room for that on every context.
  localparam int unsigned POOL_PAGES = CTX_COUNT * (CAP_PAGES + 1);
  localparam int unsigned CAPACITY = TBUF_PAGES_PER_SLOT * TBUF_PAGE_WORDS +
      TBUF_PAGE_WORDS * CAP_PAGES;
  localparam int unsigned TRACKED = 0;
  localparam int unsigned RUN_CYCLES = 240000;
  localparam int unsigned RESET_CYCLE = 120000;
  localparam int unsigned WATCHDOG = RUN_CYCLES + 1000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // TRIBUTARY BUFFER
  logic [PORTS-1:0] wr_valid;
  am_ctx_word_t [PORTS-1:0] wr_word;
  logic [PORTS-1:0] wr_ready;
  logic rd_valid;
  logic [CTX_W-1:0] rd_ctx;
  logic rd_ready;
  logic rd_refused;
  logic out_valid;
  am_ctx_word_t out_word;
  logic [CTX_COUNT-1:0][FILL_W-1:0] fill;
  logic tbl_valid;
  am_tbl_wr_t tbl;
  logic tbl_bank;
  logic tbl_switch;
  logic flush_valid;
  logic [CTX_W-1:0] flush_ctx;
  logic evt_valid;
  am_tbuf_evt_t evt;

  am_tbuf #(
      .EGRESS     (1'b0),
      .CTX_COUNT  (CTX_COUNT),
      .DATA_BITS  (DATA_BITS),
      .SLOT_COUNT (SLOT_COUNT),
      .POOL_PAGES (POOL_PAGES),
      .CAP_PAGES  (CAP_PAGES),
      .QUEUE_DEPTH(4)
  ) u_tbuf (
      .clk               (clk),
      .rst_n             (rst_n),
      .src_tbuf_wr_valid (wr_valid),
      .src_tbuf_wr_word  (wr_word),
      .tbuf_src_wr_ready (wr_ready),
      .dst_tbuf_rd_valid (rd_valid),
      .dst_tbuf_rd_ctx   (rd_ctx),
      .tbuf_dst_rd_refused(rd_refused),
      .tbuf_dst_rd_valid (out_valid),
      .tbuf_dst_rd_word  (out_word),
      .tbuf_dst_fill     (fill),
      .csr_tbl_wr_valid  (tbl_valid),
      .csr_tbl_wr        (tbl),
      .gmx_tbuf_bank     (tbl_bank),
      .gmx_tbuf_switch   (tbl_switch),
      .sel_tbuf_port     ('0),
      .flush_tbuf_valid  (flush_valid),
      .flush_tbuf_ctx    (flush_ctx),
      .tbuf_csr_evt_valid(evt_valid),
      .tbuf_csr_evt      (evt)
  );

  // MAPPER
  logic gmx_tbl_valid;
  am_tbl_wr_t gmx_tbl;
  logic gmx_switch_req;
  am_gmx_status_t gmx_status;
  logic gmx_bank;
  logic gmx_switch;
  logic gmx_rd_valid;
  logic [CTX_W-1:0] gmx_rd_ctx;
  logic [GMX_RD_LATENCY-1:0] gmx_rd_pipe;
  logic [CONTEXTS-1:0][FILL_W-1:0] gmx_fill;
  logic [PORTS-1:0] gmx_pull;
  logic gmx_out_valid;
  am_odu_word_t gmx_out_word;
  am_ctx_word_t gmx_rd_word;

  assign gmx_rd_word = '{ctx: '0, sof: 1'b0, data: {8{32'h5a5a_0f0f}}};

  am_gmx u_gmx (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_tbl_wr_valid  (gmx_tbl_valid),
      .csr_tbl_wr        (gmx_tbl),
      .csr_gmx_switch_req(gmx_switch_req),
      .csr_gmx_cfg       ('{ais_idle_cycles: 32'd4096, default: '0}),
      .gmx_csr_status    (gmx_status),
      .gmx_tx_bank       (gmx_bank),
      .gmx_tx_switch     (gmx_switch),
      .gmx_tbuf_rd_valid (gmx_rd_valid),
      .gmx_tbuf_rd_ctx   (gmx_rd_ctx),
      .gmx_amp_rd_carrier(),
      .tbuf_gmx_rd_valid (gmx_rd_pipe[GMX_RD_LATENCY-1]),
      .tbuf_gmx_rd_word  (gmx_rd_word),
      .tbuf_gmx_fill     (gmx_fill),
      .amp_gmx_carrier   ('0),
      .gmx_amp_idle      (),
      .ltx_gmx_pull      (gmx_pull),
      .ltx_gmx_sync      ('1),
      .gmx_ltx_valid     (gmx_out_valid),
      .gmx_ltx_word      (gmx_out_word)
  );

  // TRACKED CONTEXT SCOREBOARD
  logic [CTX_COUNT-1:0][31:0] seq_q;
  logic [31:0] expect_q;
  logic wr_hit;
  logic rd_hit;
  logic wr_hit_q;
  logic rd_hit_q;
  int unsigned checked = 0;
  int unsigned flips = 0;
  int unsigned stall;

  assign wr_hit = wr_valid[0] && wr_ready[0] && wr_word[0].ctx == CTX_W'(TRACKED);
  // The ingress build takes every read
  assign rd_ready = 1'b1;
  assign rd_hit = rd_valid && rd_ready && rd_ctx == CTX_W'(TRACKED);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= '0;
      expect_q <= '0;
      wr_hit_q <= 1'b0;
      rd_hit_q <= 1'b0;
      stall <= 0;
    end else begin
      for (int unsigned c = 0; c < CTX_COUNT; c++) begin
        if (tables_done && wr_valid[0] && wr_ready[0] && wr_word[0].ctx == CTX_W'(c)) begin
          seq_q[c] <= seq_q[c] + 1;
        end
      end
      if (out_valid && out_word.ctx == CTX_W'(TRACKED)) begin
        expect_q <= expect_q + 1;
        checked  <= checked + 1;
      end
      wr_hit_q <= wr_hit;
      rd_hit_q <= rd_hit;
      stall <= (wr_valid[0] && !wr_ready[0]) ? stall + 1 : 0;
    end
  end

  // Other contexts are read while empty, and those misses return nothing
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_hit |-> ##TBUF_RD_LATENCY out_valid && out_word.ctx == CTX_W'(TRACKED))
  else $error("read data missed its latency");

  a_read_request :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $past(
      rd_valid && rd_ready, TBUF_RD_LATENCY
  ) && out_word.ctx == $past(
      rd_ctx, TBUF_RD_LATENCY
  ))
  else $error("read data without a request");

  a_tracked_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_word.ctx == CTX_W'(TRACKED) |->
      out_word.data[63:48] == 16'(TRACKED) && out_word.data[31:0] == expect_q)
  else
    $error(
        "tracked word %0d lost, repeated, reordered or changed (got %h)",
        expect_q,
        out_word.data[63:0]
    );

  a_tracked_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(evt_valid && evt.ctx == CTX_W'(TRACKED) && (evt.overflow || evt.underflow)))
  else $error("tracked context reported an overflow or underflow");

  a_tracked_fill :
  assert property (@(posedge clk) disable iff (!rst_n) ##2 $changed(
      fill[TRACKED]
  ) |-> $past(
      wr_hit || rd_hit, 2
  ))
  else $error("tracked fill moved without its own traffic");

  a_stall_bound :
  assert property (@(posedge clk) disable iff (!rst_n) stall < 16)
  else $error("ingress writer held off for %0d cycles", stall);

  // STIMULUS
  // Inputs change on the falling edge, so the sequence numbers they carry are settled.
  logic tables_done = 1'b0;
  int unsigned quiet_write;
  int unsigned quiet_switch;
  logic bank_q;

  task automatic drive_idle();
    wr_valid <= '0;
    wr_word <= '0;
    rd_valid <= 1'b0;
    rd_ctx <= '0;
    tbl_valid <= 1'b0;
    tbl <= '0;
    tbl_switch <= 1'b0;
    flush_valid <= 1'b0;
    flush_ctx <= '0;
  endtask

  function automatic am_tbl_wr_t table_entry(input logic bank, input logic is_ctx,
                                             input int unsigned index, input logic enable);
    am_tbl_wr_t entry;
    entry = '0;
    entry.bank = bank;
    entry.is_ctx = is_ctx;
    entry.index = CTX_W'(index);
    entry.slot.valid = 1'b1;
    entry.slot.ctx = CTX_W'(index);
    entry.cfg.enable = enable;
    entry.cfg.kind = ODU0;
    entry.cfg.slot_count = SLOT_W'(1);
    entry.cfg.first_slot = SLOT_W'(index);
    return entry;
  endfunction

  // Both banks hold every context on its own slot, and bank 1 is put in force.
  task automatic setup_tables();
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned k = 0; k < 2 * CTX_COUNT; k++) begin
        tbl_valid <= 1'b1;
        tbl <= table_entry(1'(1 - b), k < CTX_COUNT, k % CTX_COUNT, 1'b1);
        wr_valid[0] <= b == 0 && k == 0;
        wr_word[0] <= '{ctx: CTX_W'(TRACKED), sof: 1'b0, data: '0};
        @(negedge clk);
        wr_valid[0] <= 1'b0;
      end
      tbl_valid <= 1'b0;
      if (b == 0) begin
        tbl_bank   <= 1'b1;
        tbl_switch <= 1'b1;
        @(negedge clk);
        tbl_switch <= 1'b0;
      end
      repeat (40) @(negedge clk);
    end
    bank_q = 1'b1;
    tables_done = 1'b1;
    quiet_write = 100;
    quiet_switch = 100;
  endtask

  task automatic random_cycle();
    int unsigned pick;
    int unsigned in_flight_wr;
    drive_idle();

    // Writer: any context, the tracked one only below its capacity
    pick = $urandom_range(CTX_COUNT - 1);
    in_flight_wr = wr_hit_q ? 1 : 0;
    if ($urandom_range(
            99
        ) < 60 && (pick != TRACKED || 32'(fill[TRACKED]) + in_flight_wr + 1 < CAPACITY)) begin
      wr_valid[0] <= 1'b1;
      wr_word[0].ctx <= CTX_W'(pick);
      wr_word[0].sof <= $urandom_range(15) == 0;
      wr_word[0].data[DATA_BITS-1:0] <= {16'(pick), 16'($urandom), seq_q[pick]};
    end

    // Reader: any context, the tracked one only while it holds words
    pick = $urandom_range(CTX_COUNT - 1);
    if ($urandom_range(99) < 55 && (pick != TRACKED || fill[TRACKED] > FILL_W'(rd_hit_q))) begin
      rd_valid <= 1'b1;
      rd_ctx   <= CTX_W'(pick);
    end

    // Flush and reconfiguration of the other contexts
    pick = 1 + $urandom_range(CTX_COUNT - 2);
    if ($urandom_range(999) < 3) begin
      flush_valid <= 1'b1;
      flush_ctx   <= CTX_W'(pick);
    end
    if ($urandom_range(999) < 5 && quiet_switch > 4) begin
      tbl_valid <= 1'b1;
      tbl <= table_entry(!bank_q, $urandom_range(1), pick, 1'($urandom_range(1)));
      quiet_write = 0;
    end else if ($urandom_range(999) < 5 && quiet_write > 30) begin
      tbl_bank   <= !bank_q;
      tbl_switch <= 1'b1;
      bank_q = !bank_q;
      quiet_switch = 0;
    end
    quiet_write++;
    quiet_switch++;
  endtask

  // Mapper stimulus obeys the register block rule on table writes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gmx_tbl_valid <= 1'b0;
      gmx_tbl <= '0;
      gmx_switch_req <= 1'b0;
      gmx_pull <= '0;
      gmx_fill <= '0;
      gmx_rd_pipe <= '0;
    end else begin
      gmx_pull <= PORTS'($urandom_range(9) != 0 ? 2'b11 : 2'($urandom));
      gmx_rd_pipe <= {gmx_rd_pipe[GMX_RD_LATENCY-2:0], gmx_rd_valid};
      gmx_fill[$urandom_range(CONTEXTS-1)] <= FILL_W'($urandom_range(40));
      gmx_tbl_valid <= 1'b0;
      gmx_switch_req <= $urandom_range(19999) == 0;
      if ($urandom_range(9) == 0 && !gmx_status.switch_pending && !gmx_switch_req) begin
        gmx_tbl_valid <= 1'b1;
        gmx_tbl <= '0;
        gmx_tbl.bank <= !gmx_status.bank;
        gmx_tbl.is_ctx <= 1'($urandom);
        gmx_tbl.index <= CTX_W'($urandom_range(CONTEXTS - 1));
        gmx_tbl.slot <= '{valid: 1'($urandom), ctx: CTX_W'($urandom_range(CONTEXTS - 1))};
        gmx_tbl.cfg.enable <= 1'($urandom);
        gmx_tbl.cfg.slot_count <= SLOT_W'($urandom_range(1, 8));
        gmx_tbl.cfg.first_slot <= SLOT_W'($urandom_range(SLOTS - 1));
        gmx_tbl.cfg.cm_nominal <= {16'($urandom_range(3000)), 16'($urandom)};
      end
      if (gmx_switch) begin
        flips <= flips + 1;
      end
    end
  end

  // SEQUENCE
  initial begin
    drive_idle();
    tbl_bank <= 1'b0;
    repeat (5) @(negedge clk);
    rst_n <= 1'b1;
    setup_tables();
    while (cycle < RESET_CYCLE) begin
      random_cycle();
      @(negedge clk);
    end

    // Reset in mid-traffic, then a write in the first cycle after it ends
    rst_n <= 1'b0;
    tables_done = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    rst_n <= 1'b1;
    setup_tables();
    if (fill != '0) begin
      $error("a write reached the buffer before its context was configured");
    end
    while (cycle < RUN_CYCLES) begin
      random_cycle();
      @(negedge clk);
    end
    drive_idle();
    repeat (10) @(negedge clk);

    $display("RESULT tracked_words_checked %0d", checked);
    $display("RESULT transmit_bank_flips %0d", flips);
    if (checked < 1000 || flips < 2) begin
      $fatal(1, "too little traffic: %0d tracked words, %0d flips", checked, flips);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
