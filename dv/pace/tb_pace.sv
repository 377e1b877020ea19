// Self-checking testbench of the egress pacer against its model and an ideal clock.
`timescale 1ps / 1ps

module tb_pace;
  import am_pkg::*;

  localparam int unsigned MAX_CTX = 80;
  localparam real MODEL_TOLERANCE = 2.0;
  localparam real IDEAL_TOLERANCE = 2.0;
  localparam real TRACE_TOLERANCE = 2.0;  // fill and phase error against the model, in words
  localparam int UNDERFLOW_SLACK = 200;  // cycles between the model's underflow and the event
  localparam int unsigned RING_PER_SLOT = 20;
  localparam int unsigned POOL_CAP = 64;
  localparam real MF_CYCLES = 42038.0;
  localparam real FLOOR_TOLERANCE = 2.0;  // words behind the slowest rate that ODU-AIS may take
  localparam int unsigned AIS_SLACK = 64;  // cycles from the choice of an AIS word to egress

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1111 clk = !clk;
  initial #1 rst_n = 1'b0;

  // DUT SIGNALS
  logic csr_tbl_wr_valid;
  am_tbl_wr_t csr_tbl_wr;
  logic gmx_pace_bank;
  logic [PORTS-1:0] gdm_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] gdm_pace_cm;
  logic [CONTEXTS-1:0] sel_pace_port;
  logic [CONTEXTS-1:0] sf_pace_ctx;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_pace_fill;
  logic [CONTEXTS-1:0] tbuf_pace_moved;
  logic tbuf_pace_bank;
  logic pace_tbuf_rd_valid;
  logic [CTX_W-1:0] pace_tbuf_rd_ctx;
  logic tbuf_pace_rd_refused;
  logic tbuf_pace_rd_valid;
  am_ctx_word_t tbuf_pace_rd_word;
  logic [WORD_BITS-1:0] egr_tdata;
  logic egr_tvalid;
  logic [CTX_W-1:0] egr_tdest;
  logic egr_tuser;
  logic egr_tready;
  logic pace_csr_evt_valid;
  am_pace_evt_t pace_csr_evt;
  logic [1:0][CONTEXTS-1:0] amp_pace_carrier = '0;

  am_pace u_dut (.*);

  bind am_pace am_pace_chk u_chk (.*);
  bind am_pace_sched am_pace_sched_chk u_sched_chk (.*);

  // STIMULUS
  int stim_fd;
  int expect_fd;
  int unsigned total_cycles;
  int unsigned ctx_count;
  int unsigned frame_milli;
  int unsigned settle_frames;
  int unsigned ideal_from;  // frames of settling before the ideal clock check
  int unsigned measure;
  int unsigned traced;
  int trace_fd;
  real worst_trace_fill = 0.0;
  real worst_trace_lag = 0.0;
  int unsigned trace_samples = 0;
  int ctx_id[MAX_CTX];
  int ctx_slots[MAX_CTX];
  int ctx_cm[MAX_CTX];
  int ctx_port[MAX_CTX];
  real ctx_rate[MAX_CTX];
  int ctx_steady[MAX_CTX];
  int slot_of[CONTEXTS];
  int next_cycle;
  string next_text;

  // BUFFER MODEL
  // The egress buffer counts a read in its fill two cycles after the request, so the fill shows
  // a word taken here for one more cycle.
  int unsigned queue_seq[CONTEXTS][$];
  int unsigned queue_cycle[CONTEXTS][$];
  int unsigned push_seq[CONTEXTS];
  int unsigned fill_unseen[CONTEXTS];
  int due_cycle[$];
  am_ctx_word_t due_word[$];

  // The buffer applies a flip once its table walk is done, flushing the contexts it moved
  int unsigned walk_left = 2;
  bit jump_allowed[CONTEXTS];

  // Removed contexts, written with ENABLE clear into every bank that follows
  bit ctx_removed[CONTEXTS];
  int unsigned readds = 0;

  // EGRESS CHECKING
  int unsigned expect_seq[CONTEXTS];
  logic seq_known[CONTEXTS];
  int unsigned ais_index[CONTEXTS];
  logic ais_active[CONTEXTS];
  logic [7:0] ais_mfas[CONTEXTS];
  int unsigned egress_count[CONTEXTS];
  int unsigned ais_frames = 0;
  int unsigned ais_cut_frames = 0;
  int unsigned underflows = 0;
  int expect_underflow_cycle[$];
  int expect_underflow_ctx[$];
  int seen_underflow_cycle[$];
  int seen_underflow_ctx[$];
  logic refill_wait[CONTEXTS];
  logic copy_failed[CONTEXTS];
  int unsigned ais_starts[CONTEXTS];
  int unsigned errors = 0;
  int unsigned resyncs = 0;
  int unsigned reslots = 0;
  int unsigned stall_cycles = 0;
  int unsigned cycle = 0;
  logic ready_level = 1'b1;
  logic drop_now;
  int unsigned read_count[CONTEXTS];
  int unsigned peak_fill[CONTEXTS];
  int unsigned overflows = 0;

  // EGRESS FLOOR
  // From the first ODU-AIS word after a failure until its data is back, egress must keep the
  // nominal rate less one word per multiframe and 200 ppm, the spread of a last rate taken from
  // one Cm. The drain before it runs below the rate by the fill term.
  logic floor_armed[CONTEXTS];
  logic floor_active[CONTEXTS];
  int unsigned floor_start[CONTEXTS];
  int unsigned floor_end[CONTEXTS];
  int unsigned floor_base[CONTEXTS];
  real floor_rate[CONTEXTS];
  real floor_worst[CONTEXTS];
  logic floor_checked[CONTEXTS];

  // STAGED WRITES
  // Each bank holds a count of staged writes, and the bank under the head of a context is the
  // one after its last read. Every bank retires one entry a cycle, except in the cycle that a read
  // takes its RAM, two cycles after the read arrives.
  int unsigned staged[TBUF_BANKS];
  logic [TBUF_BANKS-1:0] ram_read_now;
  logic [TBUF_BANKS-1:0] ram_read_next;
  logic [TBUF_BANKS-1:0] ram_read_later;
  int unsigned run_bank;
  int unsigned run_left = 0;  // cycles left of a run of writes into one bank
  int unsigned busy_runs = 0;

  // BUFFER READ ANSWERS
  // A read arrives a cycle after the pacer chose it, and the refusal comes back a cycle after
  // its arrival. The buffer refuses a read only when the bank under the head holds two staged
  // writes on arrival.
  localparam int unsigned REFUSE_COUNT = 2;
  logic refuse_late;
  logic refuse_next;
  int unsigned reads_refused = 0;
  logic refuse_last[CONTEXTS];  // refuse the read of the last buffered word
  int unsigned last_refusals_asked = 0;
  int unsigned last_refusals_made = 0;

  // BUSY BANKS AND REFUSALS
  // Measured from the opening of the ideal clock window. A bank is busy in a cycle that it ends
  // with a staged write.
  int unsigned busy_cycles[TBUF_BANKS] = '{default: 0};
  int unsigned window_cycles = 0;
  int unsigned window_reads = 0;
  int unsigned window_refused = 0;
  int unsigned ready_low_cycles = 0;

  // MEASUREMENT
  // Count less rate times time falls between words and steps up by one at each word, so its
  // extremes over the window are the values just before and just after a word and at the two
  // ends of the window.
  real worst_model = 0.0;
  real dev_min[MAX_CTX];
  real dev_max[MAX_CTX];
  int ctx_index[CONTEXTS];
  logic window_open = 1'b0;
  int unsigned window_start;
  int unsigned samples = 0;

  // RESTART CASES REACHED
  // Counted from the pacer's own flags against the model's counts, to show that a case ran.
  // The outcome is judged by the counts and the ideal clock only.
  int unsigned restarts_with_cm_waiting = 0;
  int unsigned cm_before_nominal_job = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (u_dut.reconfig[c] && u_dut.cm_pending_q[c]) restarts_with_cm_waiting++;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (gdm_pace_cm_valid[p] && gdm_pace_cm[p].ctx < CTX_W'(CONTEXTS) &&
            sel_pace_port[gdm_pace_cm[p].ctx] == 1'(p) &&
            u_dut.nominal_pending_q[gdm_pace_cm[p].ctx]) begin
          cm_before_nominal_job++;
        end
      end
    end
  end

  task automatic fail(string text);
    errors++;
    if (errors < 20) $display("%%Error cycle %0d: %s", cycle, text);
  endtask

  function automatic logic [WORD_BITS-1:0] data_word(int ctx, int unsigned seq);
    return {8'(ctx), 32'(seq), 216'd0};
  endfunction

  task automatic read_next_event();
    string line;
    if ($fgets(line, stim_fd) == 0) begin
      next_cycle = -1;
      return;
    end
    void'($sscanf(line, "%d %s", next_cycle, next_text));
    next_text = line;
  endtask

  task automatic load_tables();
    for (int i = 0; i < ctx_count; i++) begin
      @(negedge clk);
      csr_tbl_wr_valid = 1'b1;
      csr_tbl_wr = '0;
      csr_tbl_wr.bank = 1'b1;
      csr_tbl_wr.is_ctx = 1'b1;
      csr_tbl_wr.index = 7'(ctx_id[i]);
      csr_tbl_wr.cfg.enable = !ctx_removed[ctx_id[i]];
      csr_tbl_wr.cfg.kind = ctx_slots[i] == 1 ? ODU0 : ODUFLEX;
      csr_tbl_wr.cfg.slot_count = 7'(ctx_slots[i]);
      csr_tbl_wr.cfg.cm_nominal = 32'(ctx_cm[i]);
    end
    @(negedge clk);
    csr_tbl_wr_valid = 1'b0;
    gmx_pace_bank = 1'b1;
  endtask

  function automatic int unsigned head_bank(int ctx);
    return (ctx + read_count[ctx]) % TBUF_BANKS;
  endfunction

  task automatic stage_writes(int unsigned mask, int unsigned writes);
    for (int b = 0; b < TBUF_BANKS; b++) begin
      if (mask[b]) staged[b] += writes;
    end
  endtask

  // Events of the current cycle, applied before the rising edge
  task automatic apply_events();
    gdm_pace_cm_valid = '0;
    drop_now = 1'b0;
    refuse_late = 1'b0;
    for (int b = 0; b < TBUF_BANKS; b++) begin
      if (staged[b] != 0 && !ram_read_now[b]) staged[b]--;
    end
    ram_read_now = ram_read_next;
    ram_read_next = ram_read_later;
    ram_read_later = '0;
    tbuf_pace_rd_refused = refuse_next;
    refuse_next = 1'b0;
    while (next_cycle >= 0 && next_cycle <= int'(cycle)) begin
      int at, a, b, c;
      string kind;
      void'($sscanf(next_text, "%d %s", at, kind));
      case (kind)
        "W": begin
          void'($sscanf(next_text, "%d %s %d", at, kind, a));
          queue_seq[a].push_back(push_seq[a]);
          queue_cycle[a].push_back(cycle);
          push_seq[a]++;
          note_fill(a);
        end
        "C": begin
          void'($sscanf(next_text, "%d %s %d %d %d", at, kind, a, b, c));
          gdm_pace_cm_valid[a] = 1'b1;
          gdm_pace_cm[a].ctx = 7'(b);
          gdm_pace_cm[a].cm = 16'(c);
        end
        "F": begin
          void'($sscanf(next_text, "%d %s %d %d", at, kind, a, b));
          sf_pace_ctx[a] = 1'(b);
          if (b != 0) copy_failed[a] = 1'b1;
        end
        "R": begin
          void'($sscanf(next_text, "%d %s %d", at, kind, a));
          ready_level = 1'(a);
        end
        "D": drop_now = 1'b1;
        "Q": begin
          void'($sscanf(next_text, "%d %s %d %d", at, kind, a, b));
          floor_armed[a] = 1'b1;
          floor_checked[a] = 1'b1;
          floor_end[a] = b;
          floor_worst[a] = 0.0;
          floor_rate[a] = 0.0;
          for (int i = 0; i < ctx_count; i++) begin
            if (ctx_id[i] == a) begin
              floor_rate[a] = (real'(ctx_cm[i]) / 65536.0 - 1.0) * (1.0 - 200e-6) / MF_CYCLES;
            end
          end
        end
        // Both ports write the bank under the head of the read arriving now, which is refused
        "L": refuse_late = 1'b1;
        // The read of the last buffered word of a context is refused once
        "K": begin
          void'($sscanf(next_text, "%d %s %d", at, kind, a));
          refuse_last[a] = 1'b1;
          last_refusals_asked++;
        end
        // One staged write in each bank given, or in every bank
        "N": begin
          if ($sscanf(next_text, "%d %s %d", at, kind, a) == 3) stage_writes(a, 1);
          else stage_writes('1, 1);
        end
        // One staged write a cycle into the bank now under the head of a context
        "B": begin
          void'($sscanf(next_text, "%d %s %d %d", at, kind, a, b));
          run_bank = head_bank(a);
          run_left = b;
          busy_runs++;
        end
        "Z": begin
          void'($sscanf(next_text, "%d %s %d", at, kind, a));
          mid_reset(a);
        end
        "M": begin
          void'($sscanf(next_text, "%d %s %d %d", at, kind, a, b));
          reslots++;
          fork
            reslot(a, b);
          join_none
        end
        // A context added again starts afresh, so ODU-AIS from it needs a new failure
        "O": begin
          void'($sscanf(next_text, "%d %s %d %d", at, kind, a, b));
          ctx_removed[a] = b == 0;
          ais_active[a] = 1'b0;
          if (b != 0) begin
            copy_failed[a] = 1'b0;
            readds++;
          end
          fork
            reslot(a, 2);
          join_none
        end
        default: ;
      endcase
      read_next_event();
    end
    if (tbuf_pace_bank != gmx_pace_bank) begin
      if (walk_left == 0) begin
        tbuf_pace_bank = gmx_pace_bank;
        for (int c = 0; c < CONTEXTS; c++) begin
          if (tbuf_pace_moved[c]) begin
            queue_seq[c].delete();
            queue_cycle[c].delete();
            fill_unseen[c] = 0;
            jump_allowed[c] = 1'b1;
          end
        end
        tbuf_pace_moved = '0;
        walk_left = 2;
      end else begin
        walk_left--;
      end
    end
    if (run_left != 0) begin
      staged[run_bank]++;
      run_left--;
    end
    egr_tready = ready_level && !drop_now;
    for (int c = 0; c < CONTEXTS; c++) begin
      tbuf_pace_fill[c] = FILL_W'(queue_seq[c].size() + fill_unseen[c]);
      fill_unseen[c] = 0;
    end
    tbuf_pace_rd_valid = 1'b0;
    tbuf_pace_rd_word  = '0;
    if (due_cycle.size() != 0 && due_cycle[0] == int'(cycle)) begin
      tbuf_pace_rd_valid = 1'b1;
      tbuf_pace_rd_word  = due_word.pop_front();
      void'(due_cycle.pop_front());
    end
  endtask

  // The buffer model has no limit, so a word beyond the ring and pool cap of its context is an
  // overflow that the egress buffer would have recentered
  function automatic int unsigned capacity(int ctx);
    for (int i = 0; i < ctx_count; i++) begin
      if (ctx_id[i] == ctx) return RING_PER_SLOT * ctx_slots[i] + POOL_CAP;
    end
    return RING_PER_SLOT + POOL_CAP;
  endfunction

  task automatic note_fill(int ctx);
    int unsigned held;
    held = queue_seq[ctx].size();
    if (held > peak_fill[ctx]) peak_fill[ctx] = held;
    if (held == capacity(ctx) + 1) begin
      overflows++;
      fail($sformatf("context %0d holds %0d words, above its ring and pool cap", ctx, held));
    end
  endtask

  // New slots for one context with its first slot and slot count kept, so only the buffer sees
  // the change, or a removal or return of one context. The shadow bank gets a copy of the bank
  // in force, and the flip comes the given number of cycles before the buffer's table walk ends.
  task automatic reslot(int ctx, int walk);
    for (int i = 0; i < ctx_count; i++) begin
      @(negedge clk);
      csr_tbl_wr_valid = 1'b1;
      csr_tbl_wr = '0;
      csr_tbl_wr.bank = !gmx_pace_bank;
      csr_tbl_wr.is_ctx = 1'b1;
      csr_tbl_wr.index = 7'(ctx_id[i]);
      csr_tbl_wr.cfg.enable = !ctx_removed[ctx_id[i]];
      csr_tbl_wr.cfg.kind = ctx_slots[i] == 1 ? ODU0 : ODUFLEX;
      csr_tbl_wr.cfg.slot_count = 7'(ctx_slots[i]);
      csr_tbl_wr.cfg.cm_nominal = 32'(ctx_cm[i]);
    end
    @(negedge clk);
    csr_tbl_wr_valid = 1'b0;
    tbuf_pace_moved[ctx] = 1'b1;
    walk_left = walk;
    gmx_pace_bank = !gmx_pace_bank;
  endtask

  // Reset of the whole egress side in mid-traffic: the buffer empties with it
  task automatic mid_reset(int unsigned cycles);
    #200 rst_n = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      queue_seq[c].delete();
      queue_cycle[c].delete();
      fill_unseen[c] = 0;
      seq_known[c]  = 1'b0;
      ais_active[c] = 1'b0;
    end
    due_cycle.delete();
    due_word.delete();
    refuse_next = 1'b0;
    clear_staged();
    gmx_pace_bank = 1'b0;
    tbuf_pace_bank = 1'b0;
    tbuf_pace_moved = '0;
    repeat (cycles) @(negedge clk);
    #200 rst_n = 1'b1;
    resyncs++;
    fork
      load_tables();
    join_none
  endtask

  task automatic clear_staged();
    for (int b = 0; b < TBUF_BANKS; b++) begin
      staged[b] = 0;
    end
    ram_read_now = '0;
    ram_read_next = '0;
    ram_read_later = '0;
    run_left = 0;
  endtask

  // Rising-edge bookkeeping: reads, egress words, events
  task automatic observe();
    int unsigned bank;
    if (!rst_n) return;

    // Read arrival. A forced refusal stages two writes in the bank under the head, which the
    // bank then retires over the next two cycles.
    bank = pace_tbuf_rd_valid ? head_bank(pace_tbuf_rd_ctx) : 0;
    if (pace_tbuf_rd_valid && refuse_last[pace_tbuf_rd_ctx] &&
        queue_seq[pace_tbuf_rd_ctx].size() == 1) begin
      refuse_last[pace_tbuf_rd_ctx] = 1'b0;
      last_refusals_made++;
      staged[bank] += REFUSE_COUNT;
    end else if (pace_tbuf_rd_valid && refuse_late) begin
      staged[bank] += REFUSE_COUNT;
    end
    if (window_open && pace_tbuf_rd_valid) window_reads++;
    if (pace_tbuf_rd_valid && staged[bank] >= REFUSE_COUNT) begin
      reads_refused++;
      if (window_open) window_refused++;
      refuse_next = 1'b1;
    end else if (pace_tbuf_rd_valid) begin
      int c;
      c = pace_tbuf_rd_ctx;
      ram_read_later[bank] = 1'b1;
      read_count[c]++;
      // The first read after an underflow comes only once the buffer holds the target again
      if (refill_wait[c]) begin
        int unsigned held;
        int unsigned target;
        held   = queue_seq[c].size();
        target = target_fill(c);
        if (held < target) fail($sformatf("context %0d restarted with %0d words", c, held));
        refill_wait[c] = 1'b0;
      end
      if (queue_seq[c].size() == 0) begin
        fail($sformatf("read of empty context %0d", c));
      end else begin
        int unsigned  seq;
        am_ctx_word_t w;
        seq = queue_seq[c].pop_front();
        void'(queue_cycle[c].pop_front());
        fill_unseen[c]++;
        w.ctx = 7'(c);
        w.sof = seq % ODU_WORDS == 0;
        w.data = data_word(c, seq);
        due_cycle.push_back(int'(cycle) + TBUF_RD_LATENCY);
        due_word.push_back(w);
      end
    end
    if (window_open) begin
      window_cycles++;
      if (!egr_tready) ready_low_cycles++;
      for (int b = 0; b < TBUF_BANKS; b++) begin
        if (staged[b] != 0) busy_cycles[b]++;
      end
    end
    if (egr_tvalid && !egr_tready) stall_cycles++;
    if (egr_tvalid && egr_tready) check_egress();
    if (pace_csr_evt_valid && pace_csr_evt.underflow) begin
      underflows++;
      $display("cycle %0d underflow of context %0d", cycle, pace_csr_evt.ctx);
      seen_underflow_cycle.push_back(int'(cycle));
      seen_underflow_ctx.push_back(int'(pace_csr_evt.ctx));
      refill_wait[pace_csr_evt.ctx] = 1'b1;
    end
  endtask

  task automatic check_egress();
    int c;
    logic [WORD_BITS-1:0] ais0;
    c = egr_tdest;
    ais0 = '1;
    ais0[WORD_BITS-1-:LANE_BITS] = {24'hF6F628, ais_mfas[c], 24'h0, 8'hFF};
    egress_count[c]++;
    judge_word(c);
    if (egr_tuser && egr_tdata[WORD_BITS-1-:24] == 24'hF6F628) begin
      if (ais_active[c] && ais_index[c] != 0) fail($sformatf("AIS frame of %0d cut short", c));
      if (ais_active[c] && egr_tdata != ais0) fail($sformatf("AIS word 0 of %0d", c));
      if (!copy_failed[c]) fail($sformatf("AIS from context %0d, whose copy never failed", c));
      // Data to ODU-AIS only once the buffer is empty. A word that came after the choice may wait.
      if (!ais_active[c] && queue_cycle[c].size() != 0 &&
          cycle > queue_cycle[c][0] + AIS_SLACK) begin
        fail($sformatf("ODU-AIS from context %0d with %0d words buffered since cycle %0d", c,
                       queue_cycle[c].size(), queue_cycle[c][0]));
      end
      ais_starts[c]++;
      if (floor_armed[c]) begin
        floor_armed[c] = 1'b0;
        floor_active[c] = 1'b1;
        floor_start[c] = cycle;
        floor_base[c] = egress_count[c] - 1;
      end
      ais_mfas[c]   = egr_tdata[WORD_BITS-25-:8] + 8'd1;
      ais_active[c] = 1'b1;
      ais_index[c]  = 1;
      return;
    end
    // Buffered data ends an AIS frame early
    if (ais_active[c] && ais_index[c] != 0 && egr_tdata == '1 && !egr_tuser) begin
      ais_index[c] = ais_index[c] + 1 == ODU_WORDS ? 0 : ais_index[c] + 1;
      if (ais_index[c] == 0) ais_frames++;
      return;
    end
    if (ais_active[c] && ais_index[c] != 0) ais_cut_frames++;
    ais_active[c] = 1'b0;
    if (egr_tdata[WORD_BITS-1-:8] != 8'(c) || egr_tdata[215:0] != '0) begin
      fail($sformatf("data of context %0d carries %h", c, egr_tdata[WORD_BITS-1-:40]));
      return;
    end
    begin
      int unsigned seq;
      seq = egr_tdata[WORD_BITS-9-:32];
      if (seq_known[c] && seq != expect_seq[c]) begin
        if (jump_allowed[c]) jump_allowed[c] = 1'b0;
        else fail($sformatf("context %0d word %0d, expected %0d", c, seq, expect_seq[c]));
      end
      if (egr_tuser != (seq % ODU_WORDS == 0)) fail($sformatf("frame start of %0d", c));
      expect_seq[c] = seq + 1;
      seq_known[c]  = 1'b1;
    end
  endtask

  function automatic int unsigned target_fill(int ctx);
    for (int i = 0; i < ctx_count; i++) begin
      if (ctx_id[i] == ctx) return ctx_slots[i] > 1 ? 8 * ctx_slots[i] : 8;
    end
    return 8;
  endfunction

  task automatic read_expected_underflows(string path);
    int fd;
    int at;
    int ctx;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      if ($fscanf(fd, "%d %d", at, ctx) != 2) break;
      expect_underflow_cycle.push_back(at);
      expect_underflow_ctx.push_back(ctx);
    end
    $fclose(fd);
  endtask

  // Underflow events against the model, in order for each context
  task automatic check_underflows();
    for (int c = 0; c < CONTEXTS; c++) begin
      int expected[$];
      int seen[$];
      foreach (expect_underflow_ctx[i]) begin
        if (expect_underflow_ctx[i] == c) expected.push_back(expect_underflow_cycle[i]);
      end
      foreach (seen_underflow_ctx[i]) begin
        if (seen_underflow_ctx[i] == c) seen.push_back(seen_underflow_cycle[i]);
      end
      if (expected.size() != 0 || seen.size() != 0) begin
        $display("RESULT context %0d underflow_events %0d model %0d", c, seen.size(),
                 expected.size());
      end
      if (expected.size() != seen.size()) begin
        fail($sformatf("context %0d underflow events differ from the model", c));
      end else begin
        foreach (seen[i]) begin
          int diff;
          diff = seen[i] - expected[i];
          if (diff < 0) diff = -diff;
          $display("RESULT underflow of context %0d at cycle %0d, model %0d", c, seen[i],
                   expected[i]);
          if (diff > UNDERFLOW_SLACK) fail($sformatf("context %0d underflow late or early", c));
        end
      end
    end
  endtask

  task automatic check_cases();
    string path;
    int fd;
    int restarts;
    int arrivals;
    if (!$value$plusargs("cases=%s", path)) return;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    if ($fscanf(fd, "%d %d", restarts, arrivals) == 2) begin
      $display("RESULT restarts_with_a_cm_waiting %0d model %0d", restarts_with_cm_waiting,
               restarts);
      $display("RESULT cm_arrivals_before_the_nominal_job %0d model %0d", cm_before_nominal_job,
               arrivals);
      if (restarts_with_cm_waiting != restarts || cm_before_nominal_job != arrivals) begin
        fail("restart cases differ from the model");
      end
    end
    $fclose(fd);
  endtask

  // Fill and phase error at each ODU4 frame against the model. The lag read here is the one of
  // the cycle that has just ended, which the model records before its update.
  task automatic sample_trace();
    int t;
    if ($fscanf(trace_fd, "%d", t) != 1) begin
      fail("model trace ends early");
      return;
    end
    trace_samples++;
    for (int i = 0; i < ctx_count; i++) begin
      int  model_fill;
      real model_lag;
      real lag;
      real diff;
      void'($fscanf(trace_fd, "%d %f", model_fill, model_lag));
      lag  = real'($signed(u_dut.lag_q[ctx_id[i]])) / 4294967296.0;
      diff = real'(queue_seq[ctx_id[i]].size()) - real'(model_fill);
      if (diff < 0) diff = -diff;
      if (diff > worst_trace_fill) worst_trace_fill = diff;
      diff = lag - model_lag;
      if (diff < 0) diff = -diff;
      if (diff > worst_trace_lag) worst_trace_lag = diff;
    end
  endtask

  task automatic check_floor();
    for (int c = 0; c < CONTEXTS; c++) begin
      real behind;
      if (!floor_active[c]) continue;
      behind = floor_rate[c] * real'(cycle - floor_start[c]) - real'(egress_count[c] - floor_base[c]);
      if (behind > floor_worst[c]) floor_worst[c] = behind;
      if (cycle >= floor_end[c]) floor_active[c] = 1'b0;
    end
  endtask

  task automatic report_shares();
    string text;
    real sum;
    text = "";
    sum  = 0.0;
    for (int b = 0; b < TBUF_BANKS; b++) begin
      real share;
      share = 100.0 * real'(busy_cycles[b]) / real'(window_cycles);
      sum += share;
      text = {text, $sformatf(" %0.2f", share)};
    end
    $display("RESULT bank_busy_percent mean %0.2f, banks 0 to %0d:%s (from frame %0d)",
             sum / real'(TBUF_BANKS), TBUF_BANKS - 1, text, ideal_from);
    $display("RESULT reads_refused_percent %0.2f (%0d of %0d reads from frame %0d)",
             window_reads == 0 ? 0.0 : 100.0 * real'(window_refused) / real'(window_reads),
             window_refused, window_reads, ideal_from);
    $display("RESULT tready_low_percent %0.2f (from frame %0d)",
             100.0 * real'(ready_low_cycles) / real'(window_cycles), ideal_from);
  endtask

  // IDEAL CLOCK
  task automatic note_deviation(int i, real dev);
    if (dev < dev_min[i]) dev_min[i] = dev;
    if (dev > dev_max[i]) dev_max[i] = dev;
  endtask

  task automatic open_window();
    window_open = 1'b1;
    for (int i = 0; i < ctx_count; i++) begin
      dev_min[i] = real'(egress_count[ctx_id[i]]) - ctx_rate[i] * real'(cycle);
      dev_max[i] = dev_min[i];
    end
  endtask

  task automatic close_window();
    for (int i = 0; i < ctx_count; i++) begin
      note_deviation(i, real'(egress_count[ctx_id[i]]) - ctx_rate[i] * real'(cycle));
    end
  endtask

  task automatic judge_word(int ctx);
    int  i;
    real after;
    i = ctx_index[ctx];
    if (!window_open || i < 0) return;
    after = real'(egress_count[ctx]) - ctx_rate[i] * real'(cycle);
    note_deviation(i, after - 1.0);
    note_deviation(i, after);
  endtask

  // Counts at each ODU4 frame against the model
  task automatic sample_counts();
    int t;
    int value;
    int frame;
    if ($fscanf(expect_fd, "%d", t) != 1) return;
    samples++;
    frame = samples;
    if (traced != 0) sample_trace();
    for (int i = 0; i < ctx_count; i++) begin
      void'($fscanf(expect_fd, "%d", value));
      if (frame > int'(settle_frames)) begin
        real diff;
        diff = real'(egress_count[ctx_id[i]]) - real'(value);
        if (diff < 0) diff = -diff;
        if (diff > worst_model) worst_model = diff;
      end
    end
  endtask

  initial begin
    string stim_path;
    string expect_path;
    string underflow_path;
    string line;
    int unsigned watchdog;
    real worst_ideal;
    int worst_ctx;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "no +stim");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "no +expect");
    if (!$value$plusargs("underflow=%s", underflow_path)) $fatal(1, "no +underflow");
    read_expected_underflows(underflow_path);
    stim_fd   = $fopen(stim_path, "r");
    expect_fd = $fopen(expect_path, "r");
    if (stim_fd == 0 || expect_fd == 0) $fatal(1, "cannot open stimulus");
    void'($fgets(line, stim_fd));
    if ($sscanf(
            line,
            "H %d %d %d %d %d %d %d",
            total_cycles,
            ctx_count,
            frame_milli,
            settle_frames,
            measure,
            traced,
            ideal_from
        ) != 7) begin
      $fatal(1, "bad stimulus header");
    end
    if (traced != 0) begin
      string trace_path;
      if (!$value$plusargs("trace=%s", trace_path)) $fatal(1, "no +trace");
      trace_fd = $fopen(trace_path, "r");
      if (trace_fd == 0) $fatal(1, "cannot open %s", trace_path);
    end
    for (int i = 0; i < ctx_count; i++) begin
      void'($fgets(line, stim_fd));
      void'($sscanf(
          line,
          "X %d %d %d %d %f %d",
          ctx_id[i],
          ctx_slots[i],
          ctx_cm[i],
          ctx_port[i],
          ctx_rate[i],
          ctx_steady[i]
      ));
    end
    read_next_event();

    csr_tbl_wr_valid = 1'b0;
    csr_tbl_wr = '0;
    gmx_pace_bank = 1'b0;
    gdm_pace_cm_valid = '0;
    gdm_pace_cm = '0;
    sel_pace_port = '0;
    sf_pace_ctx = '0;
    tbuf_pace_fill = '0;
    tbuf_pace_moved = '0;
    tbuf_pace_bank = 1'b0;
    tbuf_pace_rd_refused = 1'b0;
    refuse_late = 1'b0;
    refuse_next = 1'b0;
    clear_staged();
    tbuf_pace_rd_valid = 1'b0;
    tbuf_pace_rd_word = '0;
    egr_tready = 1'b1;
    for (int c = 0; c < CONTEXTS; c++) begin
      push_seq[c] = 0;
      fill_unseen[c] = 0;
      seq_known[c] = 1'b0;
      jump_allowed[c] = 1'b0;
      ctx_removed[c] = 1'b0;
      ais_active[c] = 1'b0;
      ais_index[c] = 0;
      ais_mfas[c] = '0;
      egress_count[c] = 0;
      read_count[c] = 0;
      peak_fill[c] = 0;
      refill_wait[c] = 1'b0;
      copy_failed[c] = 1'b0;
      ais_starts[c] = 0;
      floor_armed[c] = 1'b0;
      floor_active[c] = 1'b0;
      floor_checked[c] = 1'b0;
      refuse_last[c] = 1'b0;
    end
    for (int i = 0; i < ctx_count; i++) sel_pace_port[ctx_id[i]] = 1'(ctx_port[i]);
    for (int c = 0; c < CONTEXTS; c++) ctx_index[c] = -1;
    for (int i = 0; i < ctx_count; i++) begin
      if (ctx_steady[i] != 0) ctx_index[ctx_id[i]] = i;
    end
    window_start = int'(real'(ideal_from) * real'(frame_milli) / 1000.0);
    watchdog = total_cycles + 20000;

    repeat (3) @(negedge clk);
    #200 rst_n = 1'b1;
    fork
      load_tables();
    join_none

    while (cycle < total_cycles) begin
      @(negedge clk);
      apply_events();
      @(posedge clk);
      if (!window_open && cycle >= window_start) open_window();
      observe();
      cycle++;
      check_floor();
      if (cycle > watchdog) $fatal(1, "watchdog");
      if (real'(cycle) * 1000.0 >= real'(samples + 1) * real'(frame_milli)) sample_counts();
    end

    worst_ideal = 0.0;
    worst_ctx   = 0;
    if (measure != 0) begin
      close_window();
      for (int i = 0; i < ctx_count; i++) begin
        real half;
        if (ctx_steady[i] == 0) continue;
        half = (dev_max[i] - dev_min[i]) / 2.0;
        if (half > worst_ideal) begin
          worst_ideal = half;
          worst_ctx   = ctx_id[i];
        end
      end
      $display("RESULT worst_deviation_from_ideal_words %0.3f (context %0d, target 2)",
               worst_ideal, worst_ctx);
      for (int i = 0; i < ctx_count; i++) begin
        if (ctx_steady[i] == 0) continue;
        $display("RESULT context %0d deviation_from_ideal_words %0.3f from frame %0d, every word",
                 ctx_id[i], (dev_max[i] - dev_min[i]) / 2.0, ideal_from + 1);
      end
      $display("RESULT worst_difference_from_model_words %0.3f", worst_model);
      if (worst_ideal > IDEAL_TOLERANCE) fail("deviation from the ideal clock above 2 words");
      if (worst_model > MODEL_TOLERANCE) fail("difference from the model above 2 words");
    end
    if (traced != 0) begin
      $display("RESULT trace_frames %0d", trace_samples);
      $display("RESULT worst_fill_difference_from_model_words %0.3f (tolerance %0.1f)",
               worst_trace_fill, TRACE_TOLERANCE);
      $display("RESULT worst_phase_error_difference_from_model_words %0.3f (tolerance %0.1f)",
               worst_trace_lag, TRACE_TOLERANCE);
      if (trace_samples != samples) fail("frames without a model trace");
      if (worst_trace_fill > TRACE_TOLERANCE) fail("fill differs from the model");
      if (worst_trace_lag > TRACE_TOLERANCE) fail("phase error differs from the model");
    end
    $display("RESULT frames_sampled %0d", samples);
    $display("RESULT egress_words %0d", egress_count.sum());
    $display("RESULT ais_frames %0d", ais_frames);
    $display("RESULT ais_frames_cut_by_data %0d", ais_cut_frames);
    $display("RESULT stall_cycles %0d", stall_cycles);
    $display("RESULT reads_refused %0d", reads_refused);
    if (busy_runs != 0) $display("RESULT busy_runs %0d", busy_runs);
    report_shares();
    $display("RESULT underflow_events %0d", underflows);
    if (last_refusals_asked != 0) begin
      $display("RESULT last_word_reads_refused %0d of %0d", last_refusals_made,
               last_refusals_asked);
      if (last_refusals_made != last_refusals_asked) fail("a last-word refusal was not reached");
    end
    $display("RESULT reslots_with_a_late_walk %0d", reslots);
    $display("RESULT contexts_added_again %0d", readds);
    check_cases();
    $display("RESULT buffer_overflows %0d", overflows);
    for (int i = 0; i < ctx_count; i++) begin
      $display("RESULT context %0d peak_fill %0d capacity %0d", ctx_id[i], peak_fill[ctx_id[i]],
               capacity(ctx_id[i]));
    end
    check_underflows();
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!floor_checked[c]) continue;
      if (floor_armed[c]) fail($sformatf("context %0d sent no ODU-AIS after its failure", c));
      $display("RESULT context %0d egress_words_behind_floor %0.3f (tolerance %0.1f)", c,
               floor_worst[c], FLOOR_TOLERANCE);
      if (floor_worst[c] > FLOOR_TOLERANCE) begin
        fail($sformatf("egress of context %0d fell behind its nominal rate", c));
      end
    end
    for (int i = 0; i < ctx_count; i++) begin
      if (egress_count[ctx_id[i]] == 0) fail($sformatf("context %0d sent nothing", ctx_id[i]));
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("%%Error TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
