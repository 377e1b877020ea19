module am_tbuf_formal
  import am_pkg::*;
#(
    parameter bit EGRESS    = 1'b0,
    parameter bit MID_RESET = 1'b0   // reset may be asserted after setup
) (
    input logic clk,

    input logic                           free_rst_n,
    input logic         [PORTS-1:0]       free_wr_valid,
    input logic         [PORTS-1:0][ 1:0] free_wr_ctx,
    input logic         [PORTS-1:0]       free_wr_sof,
    input logic         [PORTS-1:0][15:0] free_wr_bits,
    input logic                           free_rd_valid,
    input logic         [      1:0]       free_rd_ctx,
    input logic                           free_flush_valid,
    input logic         [      2:0]       free_flush_ctx,
    input logic         [      3:0]       free_sel,
    input logic                           free_switch,
    input logic                           free_tbl_valid,
    input logic                           free_tbl_is_ctx,
    input logic         [      1:0]       free_tbl_index,
    input logic                           free_slot_valid,
    input logic         [      1:0]       free_slot_ctx,
    input logic                           free_ctx_enable,
    input am_odu_kind_e                   free_ctx_kind,
    input logic         [ CM_W-1:0]       free_ctx_cm
);

  localparam int unsigned CTX_COUNT = 4;
  localparam int unsigned DATA_BITS = 64;
  localparam int unsigned SLOT_COUNT = 4;
  localparam int unsigned CAP_PAGES = 2;
  // The cap counts unread pool words, so a context can hold one page more than the cap while
  // its oldest page is partly read. The pool has room for that on every context.
  localparam int unsigned POOL_PAGES = CTX_COUNT * (CAP_PAGES + 1);
  localparam int unsigned CAPACITY = TBUF_PAGES_PER_SLOT * TBUF_PAGE_WORDS +
      TBUF_PAGE_WORDS * CAP_PAGES;
  localparam int unsigned LATENCY = TBUF_RD_LATENCY;
  localparam int unsigned QUIET = 24;  // table walk of this size, with margin
  localparam logic [15:0] FILLER = 16'hA5C3;

  // Every context owns slot c in both banks. Writes and reads in setup leave a chain behind
  // ring words (0), a full ring with an open pool page (1), a wrapped tail (2) and a ring one
  // word short of full (3).
  localparam int unsigned SETUP_ROUNDS = 24;
  localparam logic [CTX_COUNT-1:0][4:0] SETUP_WRITES = {5'd21, 5'd20, 5'd23, 5'd24};
  localparam logic [CTX_COUNT-1:0][4:0] SETUP_READS = {5'd1, 5'd15, 5'd0, 5'd18};

  // TRACKED CONTEXT AND RELEASE
  // Neither register has a reset. The tracked context starts at any value, and the release is
  // cleared in the proof script once simulation has run the setup.
  logic [1:0] tracked;
  logic hold_q = 1'b1;

  always_ff @(posedge clk) begin
    tracked <= tracked;
    hold_q  <= hold_q;
  end

  // SETUP SEQUENCE
  typedef enum logic [2:0] {
    SETUP_RESET,
    SETUP_TABLE,
    SETUP_FILL,
    SETUP_DRAIN,
    SETUP_READ,
    SETUP_PARK,
    SETUP_DONE
  } setup_e;

  setup_e setup_q = SETUP_RESET;
  logic [7:0] step_q = '0;
  logic setup_wr_valid;
  logic setup_rd_valid;
  logic [1:0] setup_ctx;
  logic [4:0] setup_round;
  logic setup_tbl_valid;
  am_tbl_wr_t setup_tbl;
  logic setup_switch;
  logic done;

  assign done = setup_q == SETUP_DONE;
  assign setup_ctx = step_q[1:0];
  assign setup_round = step_q[6:2];

  always_comb begin
    setup_tbl = '0;
    setup_tbl_valid = 1'b0;
    setup_switch = 1'b0;
    if (setup_q == SETUP_TABLE) begin
      setup_tbl_valid = step_q < 8'd8 || (step_q >= 8'd40 && step_q < 8'd48);
      setup_tbl.bank = step_q < 8'd40;
      setup_tbl.is_ctx = !step_q[2];
      setup_tbl.index = CTX_W'(step_q[1:0]);
      setup_tbl.slot.valid = 1'b1;
      setup_tbl.slot.ctx = CTX_W'(step_q[1:0]);
      setup_tbl.cfg.enable = 1'b1;
      setup_tbl.cfg.kind = ODU0;
      setup_tbl.cfg.slot_count = SLOT_W'(1);
      setup_tbl.cfg.first_slot = SLOT_W'(step_q[1:0]);
      setup_switch = step_q == 8'd8;
    end
    setup_wr_valid = setup_q == SETUP_FILL && setup_round < SETUP_WRITES[setup_ctx];
    setup_rd_valid = setup_q == SETUP_READ && setup_round < SETUP_READS[setup_ctx];
  end

  // DUT INPUTS
  logic rst_n;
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
  logic bank_q = 1'b0;
  logic switch_valid;
  logic [CTX_COUNT-1:0] sel;
  logic flush_valid;
  logic [CTX_W-1:0] flush_ctx;
  logic evt_valid;
  am_tbuf_evt_t evt;
  logic [CTX_COUNT-1:0][31:0] seq_q = '0;

  always_comb begin
    rst_n = setup_q != SETUP_RESET && (!done || free_rst_n);
    for (int unsigned w = 0; w < PORTS; w++) begin
      wr_valid[w] = done ? free_wr_valid[w] : (w == 0 && setup_wr_valid);
      wr_word[w] = '0;
      wr_word[w].ctx = CTX_W'(done ? free_wr_ctx[w] : setup_ctx);
      wr_word[w].sof = done && free_wr_sof[w];
      wr_word[w].data[DATA_BITS-1:0] = {
        16'(wr_word[w].ctx), done ? free_wr_bits[w] : FILLER, seq_q[wr_word[w].ctx[1:0]]
      };
    end
    rd_valid = done ? free_rd_valid : setup_rd_valid;
    rd_ctx = CTX_W'(done ? free_rd_ctx : setup_ctx);
    tbl_valid = done ? free_tbl_valid : setup_tbl_valid;
    tbl = setup_tbl;
    if (done) begin
      tbl = '0;
      tbl.bank = !bank_q;
      tbl.is_ctx = free_tbl_is_ctx;
      tbl.index = CTX_W'(free_tbl_index);
      tbl.slot.valid = free_slot_valid;
      tbl.slot.ctx = CTX_W'(free_slot_ctx);
      tbl.cfg.enable = free_ctx_enable;
      tbl.cfg.kind = free_ctx_kind;
      tbl.cfg.slot_count = SLOT_W'(1);
      tbl.cfg.first_slot = SLOT_W'(free_tbl_index);
      tbl.cfg.cm_nominal = {free_ctx_cm, 16'h0000};
    end
    switch_valid = done ? free_switch : setup_switch;
    sel = done ? free_sel : '0;
    flush_valid = done && free_flush_valid;
    flush_ctx = CTX_W'(free_flush_ctx);
  end

  am_tbuf #(
      .EGRESS     (EGRESS),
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
      .gmx_tbuf_bank     (!bank_q),
      .gmx_tbuf_switch   (switch_valid),
      .sel_tbuf_port     (sel),
      .flush_tbuf_valid  (flush_valid),
      .flush_tbuf_ctx    (flush_ctx),
      .tbuf_csr_evt_valid(evt_valid),
      .tbuf_csr_evt      (evt)
  );

  // The proofs run the ingress build, which takes every read
  assign rd_ready = 1'b1;

  // ACCEPTED TRAFFIC
  logic [PORTS-1:0] wr_take;
  logic rd_take;
  logic [CTX_COUNT-1:0] wr_hit;
  logic [CTX_COUNT-1:0] rd_hit;

  always_comb begin
    wr_hit = '0;
    for (int unsigned w = 0; w < PORTS; w++) begin
      wr_take[w] = wr_valid[w] && wr_ready[w] && (!EGRESS || sel[wr_word[w].ctx[1:0]] == w[0]);
      if (wr_take[w] && (EGRESS || w == 0)) begin
        wr_hit[wr_word[w].ctx[1:0]] = 1'b1;
      end
    end
    rd_take = rd_valid && rd_ready;
    rd_hit = '0;
    rd_hit[rd_ctx[1:0]] = rd_take;
  end

  // SEQUENCE AND HISTORY
  logic [CTX_COUNT-1:0] wr_hit_q = '0;
  logic [CTX_COUNT-1:0] wr_hit_qq = '0;
  logic [CTX_COUNT-1:0] rd_hit_q = '0;
  logic [CTX_COUNT-1:0] rd_hit_qq = '0;
  logic [CTX_COUNT-1:0][FILL_W-1:0] fill_q = '0;
  logic [LATENCY-1:0] pipe_valid_q = '0;
  logic [LATENCY-1:0][1:0] pipe_ctx_q = '0;
  logic [CTX_COUNT-1:0][31:0] expect_q = '0;
  logic [CTX_COUNT-1:0] sel_q = '0;
  logic past_done_q = 1'b0;
  logic [5:0] quiet_write_q = '0;
  logic [2:0] quiet_switch_q = '0;
  logic [4:0] stall_q = '0;

  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < CTX_COUNT; c++) begin
      if (wr_hit[c]) begin
        seq_q[c] <= seq_q[c] + 1'b1;
      end
      if (out_valid && out_word.ctx == CTX_W'(c) && pipe_valid_q[LATENCY-1]) begin
        expect_q[c] <= expect_q[c] + 1'b1;
      end
    end
    wr_hit_q <= wr_hit;
    wr_hit_qq <= wr_hit_q;
    rd_hit_q <= rd_hit;
    rd_hit_qq <= rd_hit_q;
    fill_q <= fill;
    pipe_valid_q <= {pipe_valid_q[LATENCY-2:0], rd_take};
    pipe_ctx_q <= {pipe_ctx_q[LATENCY-2:0], rd_ctx[1:0]};
    sel_q <= sel;
    past_done_q <= done;
    quiet_write_q <= tbl_valid ? '0 : (quiet_write_q == 6'h3f ? quiet_write_q : quiet_write_q + 1'b1);
    quiet_switch_q <= switch_valid ? '0 : (quiet_switch_q == 3'h7 ? quiet_switch_q : quiet_switch_q + 1'b1);
    stall_q <= (wr_valid[0] && !wr_ready[0] && !EGRESS) ? stall_q + 1'b1 : '0;
    if (switch_valid) begin
      bank_q <= !bank_q;
    end
  end

  // SETUP STEPS
  always_ff @(posedge clk) begin
    unique case (setup_q)
      SETUP_RESET: setup_q <= SETUP_TABLE;
      SETUP_TABLE: begin
        step_q <= step_q + 1'b1;
        if (step_q == 8'd90) begin
          setup_q <= SETUP_FILL;
          step_q  <= '0;
        end
      end
      SETUP_FILL: begin
        if (!setup_wr_valid || wr_ready[0]) begin
          step_q <= step_q + 1'b1;
        end
        if (step_q == 8'(4 * SETUP_ROUNDS - 1) && (!setup_wr_valid || wr_ready[0])) begin
          setup_q <= SETUP_DRAIN;
          step_q  <= '0;
        end
      end
      SETUP_DRAIN: begin
        step_q <= step_q + 1'b1;
        if (step_q == 8'd8) begin
          setup_q <= SETUP_READ;
          step_q  <= '0;
        end
      end
      SETUP_READ: begin
        if (!setup_rd_valid || rd_ready) begin
          step_q <= step_q + 1'b1;
        end
        if (step_q == 8'(4 * SETUP_ROUNDS - 1) && (!setup_rd_valid || rd_ready)) begin
          setup_q <= SETUP_PARK;
          step_q  <= '0;
        end
      end
      SETUP_PARK: begin
        if (!hold_q) begin
          setup_q <= SETUP_DONE;
        end
      end
      default: ;
    endcase
  end

  // INTERFACE RULES
  // The tracked context keeps its table entries, its slot and its writer, is never flushed and
  // never overflows, and is read only while it holds words. Other contexts may be reconfigured
  // onto their own slot, flushed, overfilled or read when empty.
  always_comb begin
    if (done) begin
      if (!MID_RESET) begin
        assume (free_rst_n);
      end
`ifdef AM_FORMAL_ORDER
      assume (!free_tbl_valid && !free_switch);
`endif
      if (free_tbl_valid) begin
        assume (free_tbl_index != tracked);
        assume (!free_slot_valid || free_slot_ctx != tracked);
        assume (quiet_switch_q >= 3'd4 && !free_switch);
      end
      if (free_switch) begin
        assume (quiet_write_q >= 6'(QUIET));
      end
      if (free_flush_valid) begin
        assume (free_flush_ctx != {1'b0, tracked});
      end
      assume (free_sel[tracked] == sel_q[tracked]);
      if (wr_hit[tracked]) begin
        assume (32'(fill[tracked]) + 32'(wr_hit_q[tracked]) < CAPACITY);
      end
      if (rd_hit[tracked]) begin
        assume (fill[tracked] > FILL_W'(rd_hit_q[tracked]));
      end
    end
  end

  // PROPERTIES
  logic [1:0] out_ctx;
  assign out_ctx = out_word.ctx[1:0];

`ifdef AM_FORMAL_ORDER
  always_comb begin
    if (past_done_q && rst_n) begin
      // Read data returns exactly TBUF_RD_LATENCY cycles after the request, for its context
      // A read that misses returns nothing, and the tracked context never misses
      assert (!out_valid || pipe_valid_q[LATENCY-1]);
      if (pipe_valid_q[LATENCY-1] && pipe_ctx_q[LATENCY-1] == tracked) begin
        assert (out_valid);
      end
      if (out_valid) begin
        assert (out_ctx == pipe_ctx_q[LATENCY-1]);
      end

      // Tracked words leave in order, once each, unchanged
      if (out_valid && out_ctx == tracked) begin
        assert (out_word.data[63:48] == 16'(tracked));
        assert (out_word.data[31:0] == expect_q[tracked]);
      end
      assert (!(evt_valid && evt.ctx == CTX_W'(tracked) && (evt.underflow || evt.overflow)));

      // Fill of the tracked context moves only on its own traffic
      if (fill[tracked] != fill_q[tracked]) begin
        assert (wr_hit_qq[tracked] || rd_hit_qq[tracked]);
      end

      // Ingress writer stall bound
      assert (stall_q < 5'd16);
    end
  end
`endif

endmodule
