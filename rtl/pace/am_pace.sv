// Egress desynchronizer: per-context rate loop on Cm and buffer fill.
module am_pace
  import am_pkg::*;
#(
    parameter int unsigned MF_CYCLES_INIT = 42038,  // first guess of the multiframe period
    parameter int unsigned FILL_LAG = 3,  // cycles from a committed read to the fill
    parameter int unsigned TARGET_PER_SLOT = 8,  // fill target in words per slot
    parameter int unsigned KP_SHIFT = 12  // fill gain, 2^-KP_SHIFT words per cycle per word
) (
    input logic clk,
    input logic rst_n,

    // TABLES
    input logic       csr_tbl_wr_valid,
    input am_tbl_wr_t csr_tbl_wr,
    input logic       gmx_pace_bank,

    // RATE INPUTS
    input logic       [   PORTS-1:0]               gdm_pace_cm_valid,
    input am_cm_evt_t [   PORTS-1:0]               gdm_pace_cm,
    input logic       [CONTEXTS-1:0]               sel_pace_port,
    input logic       [CONTEXTS-1:0]               sf_pace_ctx,
    input logic       [         1:0][CONTEXTS-1:0] amp_pace_carrier,
    input logic       [CONTEXTS-1:0][  FILL_W-1:0] tbuf_pace_fill,
    input logic       [CONTEXTS-1:0]               tbuf_pace_moved,
    input logic                                    tbuf_pace_bank,

    // EGRESS BUFFER
    output logic                        pace_tbuf_rd_valid,
    output logic         [   CTX_W-1:0] pace_tbuf_rd_ctx,
    input  logic                        tbuf_pace_rd_refused,  // read of two cycles ago
    input  logic                        tbuf_pace_rd_valid,
    input  am_ctx_word_t                tbuf_pace_rd_word,

    // EGRESS STREAM
    output logic [WORD_BITS-1:0] egr_tdata,
    output logic                 egr_tvalid,
    output logic [    CTX_W-1:0] egr_tdest,
    output logic                 egr_tuser,
    input  logic                 egr_tready,

    // EVENTS
    output logic         pace_csr_evt_valid,
    output am_pace_evt_t pace_csr_evt
);

  // CONSTANTS
  localparam int unsigned TIME_W = 17;
  localparam int unsigned RATE_FRAC = 32;
  localparam int unsigned RATE_W = RATE_FRAC + 2;
  localparam int unsigned LAG_INT_W = 13;
  localparam int unsigned LAG_W = LAG_INT_W + RATE_FRAC;
  localparam int unsigned KEY_W = 8;
  localparam int unsigned CMQ_W = CM_W + CM_FRAC_W;
  localparam int unsigned ERROR_W = FILL_W + 2;
  localparam int unsigned UNDERFLOW_WORDS = 4;
  localparam int unsigned MIN_TARGET = 8;
  localparam logic [LAG_W-1:0] LAG_ONE = LAG_W'(64'd1 << RATE_FRAC);
  localparam logic [LAG_W-1:0] LAG_MAX = LAG_W'(64'd2047 << RATE_FRAC);
  localparam logic [LAG_W-1:0] LAG_MIN = ~LAG_MAX;
  localparam logic [RATE_W-1:0] RATE_MAX = RATE_W'(64'd1 << RATE_FRAC);
  localparam logic signed [LAG_INT_W-1:0] LAG_UNDERFLOW = LAG_INT_W'(UNDERFLOW_WORDS);
  localparam logic signed [LAG_INT_W-1:0] LAG_SATURATE = LAG_INT_W'(3);
  localparam logic signed [LAG_INT_W-1:0] LAG_RIPPLE = LAG_INT_W'(3);  // credit of normal operation
  localparam int unsigned HORIZON_SHIFT = 3;  // priority looks 8 cycles ahead
  localparam logic [KEY_W-1:0] KEY_WORD = KEY_W'(4);

  typedef enum logic [1:0] {
    CTX_OFF  = 2'd0,
    CTX_WAIT = 2'd1,  // recentering, fill below target
    CTX_RUN  = 2'd2,
    CTX_AIS  = 2'd3
  } ctx_state_e;

  typedef struct packed {
    logic enable;
    logic [SLOT_W-1:0] slot_count;
    logic [SLOT_W-1:0] first_slot;  // a re-slot flushes the egress buffer
    logic [CMQ_W-1:0] cm_nominal;
  } pace_cfg_t;

  // TABLE COPY
  pace_cfg_t [1:0][CONTEXTS-1:0] table_q;
  logic bank_q;
  logic [CONTEXTS-1:0] sel_q;
  logic [CONTEXTS-1:0] reconfig;
  logic [CONTEXTS-1:0] sel_change;
  pace_cfg_t [CONTEXTS-1:0] cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned c = 0; c < CONTEXTS; c++) begin
          table_q[b][c] <= '0;
        end
      end
      bank_q <= 1'b0;
      sel_q  <= '0;
    end else begin
      bank_q <= gmx_pace_bank;
      sel_q  <= sel_pace_port;
      if (csr_tbl_wr_valid && csr_tbl_wr.is_ctx && ctx_valid(csr_tbl_wr.index)) begin
        table_q[csr_tbl_wr.bank][ctx_index(csr_tbl_wr.index)] <= '{
            enable: csr_tbl_wr.cfg.enable,
            slot_count: csr_tbl_wr.cfg.slot_count,
            first_slot: csr_tbl_wr.cfg.first_slot,
            cm_nominal: csr_tbl_wr.cfg.cm_nominal
        };
      end
    end
  end

  // A context restarts at a bank flip when its own entry changed or when the egress buffer will
  // flush it, which covers a change of any of its slots.
  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      cfg[c] = table_q[bank_q][c];
      // A carrier has no egress stream of its own
      cfg[c].enable = table_q[bank_q][c].enable && !amp_pace_carrier[bank_q][c];
      reconfig[c] = bank_q != gmx_pace_bank &&
          (table_q[gmx_pace_bank][c] != table_q[bank_q][c] || tbuf_pace_moved[c]);
      sel_change[c] = sel_q[c] != sel_pace_port[c];
    end
  end

  // Restarted contexts stay in WAIT until the egress buffer flush shows in the fill. The buffer
  // applies a flip only once its table walk is done, and a port change a cycle after the pacer
  // sees it, so no context leaves WAIT before the buffer reports the bank in force as applied
  // and the flush has had time to reach the fill.
  localparam logic [2:0] SETTLE_CYCLES = 3'd6;
  logic [2:0] settle_q;
  logic buffer_bank_q;
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buffer_bank_q <= 1'b0;
    end else begin
      buffer_bank_q <= tbuf_pace_bank;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if ((bank_q != gmx_pace_bank) || (sel_q != sel_pace_port) ||
                 (buffer_bank_q != tbuf_pace_bank)) begin
      settle_q <= SETTLE_CYCLES;
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settled = (settle_q == '0) && (tbuf_pace_bank == bank_q);

  // CM CAPTURE
  // The demapper reports Cm as a burst of one per cycle at each multiframe end, far faster than
  // the rate engine takes jobs, so every context keeps its own last Cm and arrival time until the
  // engine takes it.
  logic [TIME_W-1:0] time_q;
  logic [CONTEXTS-1:0] cm_pending_q;
  logic [CONTEXTS-1:0][CM_W-1:0] cm_value_q;
  logic [CONTEXTS-1:0][TIME_W-1:0] cm_time_q;
  logic [CONTEXTS-1:0] cm_restart_q;
  logic [CONTEXTS-1:0] cm_old_q;  // waiting Cm arrived before a restart
  logic [CONTEXTS-1:0] nominal_pending_q;
  logic job_valid;
  logic job_ready;
  logic [CTX_W-1:0] job_ctx;
  logic [CMQ_W-1:0] job_cm;
  logic job_measure;
  logic job_restart;
  logic [TIME_W-1:0] job_time;
  logic cm_take;
  logic [CTX_W-1:0] cm_ctx;
  logic cm_found;
  logic nominal_take;
  logic [CTX_W-1:0] nominal_ctx;
  logic nominal_found;

  always_comb begin
    cm_found = 1'b0;
    cm_ctx = '0;
    nominal_found = 1'b0;
    nominal_ctx = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (cm_pending_q[c]) begin
        cm_found = 1'b1;
        cm_ctx   = c[CTX_W-1:0];
      end
      if (nominal_pending_q[c]) begin
        nominal_found = 1'b1;
        nominal_ctx   = c[CTX_W-1:0];
      end
    end
  end

  // Received Cm first, then nominal rates
  always_comb begin
    cm_take = 1'b0;
    nominal_take = 1'b0;
    job_valid = 1'b1;
    job_measure = 1'b1;
    job_restart = cm_restart_q[ctx_index(cm_ctx)];
    job_ctx = cm_ctx;
    job_cm = {cm_value_q[ctx_index(cm_ctx)], CM_FRAC_W'(0)};
    job_time = cm_time_q[ctx_index(cm_ctx)];
    if (cm_found) begin
      cm_take = job_ready;
    end else begin
      job_valid = nominal_found;
      job_measure = 1'b0;
      job_restart = 1'b0;
      nominal_take = nominal_found && job_ready;
      job_ctx = nominal_ctx;
      job_cm = cfg[ctx_index(nominal_ctx)].cm_nominal;
    end
  end

  logic [PORTS-1:0][CTX_INDEX_W-1:0] cm_in_at;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      cm_in_at[p] = ctx_index(gdm_pace_cm[p].ctx);
    end
  end

  // A Cm of the copy not selected is ignored
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_q <= '0;
      cm_pending_q <= '0;
      cm_value_q <= '0;
      cm_time_q <= '0;
      cm_restart_q <= '0;
      cm_old_q <= '0;
    end else begin
      time_q <= time_q + 1'b1;
      if (cm_take) begin
        cm_pending_q[ctx_index(cm_ctx)] <= 1'b0;
        cm_restart_q[ctx_index(cm_ctx)] <= 1'b0;
      end
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (reconfig[c]) begin
          cm_old_q[c] <= 1'b1;
        end
      end
      for (int unsigned p = 0; p < PORTS; p++) begin
        if (gdm_pace_cm_valid[p] && ctx_valid(gdm_pace_cm[p].ctx)
            && sel_pace_port[cm_in_at[p]] == 1'(p)) begin
          cm_pending_q[cm_in_at[p]] <= 1'b1;
          cm_value_q[cm_in_at[p]] <= gdm_pace_cm[p].cm;
          cm_time_q[cm_in_at[p]] <= time_q;
          cm_old_q[cm_in_at[p]] <= 1'b0;
        end
      end
      // The Cm spacing of a context across its own restart or a failure of its copy would upset
      // the shared period estimate, so its next Cm only restarts its arrival time.
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (reconfig[c] || sel_change[c] || sf_pace_ctx[c]) begin
          cm_restart_q[c] <= 1'b1;
        end
      end
    end
  end

  // RATE FLOOR
  // A far end that is back in frame before its tables are loaded sends a valid JC with Cm 0.
  // A Cm below half the nominal one therefore keeps the last rate and counts as a failed copy
  // until a larger one arrives, so that the context goes on as ODU-AIS instead of falling silent.
  logic floor_check_q;
  logic [CTX_W-1:0] floor_ctx_q;
  logic floor_old_q;
  logic [CM_W-1:0] floor_cm_q;
  logic [CMQ_W-1:0] floor_nominal_q;
  logic rate_keep_q;
  logic [CONTEXTS-1:0] no_rate_q;
  logic [CONTEXTS-1:0] ais_cause;
  logic floor_fits;

  assign floor_fits = {floor_cm_q, 1'b0, CM_FRAC_W'(0)} >= {1'b0, floor_nominal_q};

  assign ais_cause = sf_pace_ctx | no_rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_check_q <= 1'b0;
      floor_ctx_q <= '0;
      floor_old_q <= 1'b0;
      floor_cm_q <= '0;
      floor_nominal_q <= '0;
      rate_keep_q <= 1'b1;
      no_rate_q <= '0;
    end else begin
      floor_check_q <= cm_take;
      if (cm_take) begin
        floor_ctx_q <= cm_ctx;
        floor_old_q <= cm_old_q[ctx_index(cm_ctx)];
        floor_cm_q <= cm_value_q[ctx_index(cm_ctx)];
        floor_nominal_q <= cfg[ctx_index(cm_ctx)].cm_nominal;
      end
      if (cm_take || nominal_take) begin
        rate_keep_q <= 1'b1;
      end else if (floor_check_q) begin
        rate_keep_q <= floor_fits;
      end
      if (floor_check_q) begin
        no_rate_q[ctx_index(floor_ctx_q)] <= !floor_fits;
      end
      // A restarted context has no last Cm, so a Cm below the floor before it does not count
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (reconfig[c]) begin
          no_rate_q[c] <= 1'b0;
        end
      end
    end
  end

  // NOMINAL RATE JOBS
  // Cm jobs go ahead of nominal ones, so a Cm that is a rate drops the nominal job still waiting
  // for its context. Served after it, the nominal rate would replace the measured one. A Cm that
  // arrived before the restart leaves the job in place, because it belongs to the entry before.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nominal_pending_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        if (reconfig[c] && table_q[gmx_pace_bank][c].enable) begin
          nominal_pending_q[c] <= 1'b1;
        end else if ((nominal_take && nominal_ctx == CTX_W'(c)) ||
                     (floor_check_q && floor_fits && !floor_old_q &&
                      floor_ctx_q == CTX_W'(c))) begin
          nominal_pending_q[c] <= 1'b0;
        end
      end
    end
  end

  // RATE ENGINE
  logic rate_valid;
  logic [CTX_W-1:0] rate_ctx;
  logic [RATE_W-1:0] rate_value;

  am_pace_rate #(
      .MF_CYCLES_INIT(MF_CYCLES_INIT),
      .TIME_W        (TIME_W),
      .RATE_W        (RATE_W)
  ) u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job_valid),
      .job_ready  (job_ready),
      .job_ctx    (job_ctx),
      .job_cm     (job_cm),
      .job_measure(job_measure),
      .job_restart(job_restart),
      .job_time   (job_time),
      .rate_valid (rate_valid),
      .rate_ctx   (rate_ctx),
      .rate_value (rate_value)
  );

  // READS NOT YET IN THE FILL
  // The buffer answers a read two cycles after its commit. A refused read leaves the reads
  // pending here and gives its word of lag back to its context. The fill shows a read from the
  // FILL_LAG-th cycle after its commit, so only reads of the cycles before that are pending.
  localparam int unsigned REFUSE_LAG = 2;
  localparam int unsigned PENDING_CYCLES = FILL_LAG - 1;
  localparam int unsigned PENDING_W = $clog2(PENDING_CYCLES + 1);
  logic commit_valid;
  logic [CTX_W-1:0] commit_ctx;
  logic commit_ais;
  logic [PENDING_CYCLES-1:0] read_valid_q;
  logic [PENDING_CYCLES-1:0][CTX_W-1:0] read_ctx_q;
  logic [PENDING_CYCLES:0] read_valid;
  logic [PENDING_CYCLES:0][CTX_W-1:0] read_ctx;
  logic refund_valid;
  logic [CTX_W-1:0] refund_ctx;

  always_comb begin
    read_valid  = {read_valid_q, commit_valid && !commit_ais};
    read_ctx[0] = commit_ctx;
    for (int unsigned k = 0; k < PENDING_CYCLES; k++) begin
      read_ctx[k+1] = read_ctx_q[k];
    end
    refund_valid = tbuf_pace_rd_refused && read_valid[REFUSE_LAG];
    refund_ctx   = read_ctx[REFUSE_LAG];
    if (refund_valid) begin
      read_valid[REFUSE_LAG] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_ctx_q   <= '0;
    end else begin
      read_valid_q <= read_valid[PENDING_CYCLES-1:0];
      read_ctx_q   <= read_ctx[PENDING_CYCLES-1:0];
    end
  end

  // PER-CONTEXT LOOP
  ctx_state_e [CONTEXTS-1:0] state_q;
  logic [CONTEXTS-1:0][LAG_W-1:0] lag_q;
  logic [CONTEXTS-1:0][RATE_W-1:0] rate_ff_q;
  logic [CONTEXTS-1:0][RATE_W-1:0] rate_q;
  logic [CONTEXTS-1:0][FILL_W-1:0] avail_q;
  logic [CONTEXTS-1:0][WORD_W-1:0] ais_index_q;
  logic [CONTEXTS-1:0][7:0] ais_mfas_q;
  logic [CONTEXTS-1:0] underflow_pending_q;
  logic [CONTEXTS-1:0][KEY_W-1:0] key_q;
  logic [CONTEXTS-1:0][1:0] ctx_lag_words;
  logic [CONTEXTS-1:0][1:0] ctx_word_count;
  logic [CONTEXTS-1:0] ctx_ais;
  logic [CTX_W-1:0] pick_ctx;
  logic event_found;
  logic [CTX_W-1:0] event_ctx;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    localparam logic [CTX_W-1:0] CTX_ID = CTX_W'(c);
    logic commit_hit;
    logic refund_hit;
    logic [FILL_W:0] target;
    logic [PENDING_W-1:0] reads_pending;
    logic [FILL_W:0] avail_keep;
    logic [FILL_W:0] avail_take;
    logic [FILL_W:0] avail_next;
    logic [LAG_INT_W-1:0] owed;
    logic signed [ERROR_W-1:0] fill_error;
    logic signed [RATE_W+2:0] correction;
    logic signed [RATE_W+2:0] rate_sum;
    logic signed [LAG_W-1:0] lag;
    logic signed [LAG_W:0] lag_grow;
    logic signed [LAG_W:0] lag_take;
    logic signed [LAG_W:0] lag_give;
    logic [LAG_W-1:0] lag_grow_sat;
    logic [LAG_W-1:0] lag_take_sat;
    logic [LAG_W-1:0] lag_give_sat;
    logic [LAG_W-1:0] lag_next;
    logic signed [LAG_INT_W-1:0] lag_int;
    logic [KEY_W-1:0] lag_quarters;
    logic [KEY_W:0] key_sum;
    logic [KEY_W-1:0] key_base;
    logic [KEY_W:0] key_raise;
    logic [KEY_W-1:0] key_next;
    logic running;
    logic fill_ready;
    logic empty;
    logic read_outstanding;
    logic drained;
    logic frame_end;

    assign commit_hit = commit_valid && commit_ctx == CTX_ID;
    assign refund_hit = refund_valid && refund_ctx == CTX_ID;
    assign target = cfg[c].slot_count > SLOT_W'(MIN_TARGET / TARGET_PER_SLOT) ?
        (FILL_W + 1)'(cfg[c].slot_count) * (FILL_W + 1)'(TARGET_PER_SLOT) : (FILL_W + 1)'(MIN_TARGET);
    assign running = state_q[c] == CTX_RUN || state_q[c] == CTX_AIS;
    assign fill_ready = {1'b0, avail_q[c]} >= target;
    assign empty = avail_q[c] == '0;
    // The fill view was formed a cycle ago and still counts a read refused now as taken, so the
    // drained check looks at the window as registered, before the refund takes the read out.
    assign drained = empty && !commit_hit && !read_outstanding;
    assign frame_end = commit_hit && commit_ais && ais_index_q[c] == WORD_W'(ODU_WORDS - 1);
    assign lag = $signed(lag_q[c]);
    assign lag_int = $signed(lag[LAG_W-1-:LAG_INT_W]);

    // Fill seen by the scheduler, less reads the buffer has not counted yet
    always_comb begin
      reads_pending = '0;
      for (int unsigned k = 1; k <= PENDING_CYCLES; k++) begin
        reads_pending = reads_pending + PENDING_W'(read_valid[k] && read_ctx[k] == CTX_ID);
      end
    end

    // Reads of the last two cycles, refused or not
    always_comb begin
      read_outstanding = 1'b0;
      for (int unsigned k = 0; k < PENDING_CYCLES; k++) begin
        read_outstanding = read_outstanding || (read_valid_q[k] && read_ctx_q[k] == CTX_ID);
      end
    end

    // Both outcomes of a pick are prepared so the late pick only selects one
    assign avail_keep = {1'b0, tbuf_pace_fill[c]} - (FILL_W + 1)'(reads_pending);
    assign avail_take = avail_keep - {{FILL_W{1'b0}}, 1'b1};
    assign avail_next = commit_hit && !commit_ais ? avail_take : avail_keep;
    // Words owed beyond the ripple of normal operation are not surplus. Counting them would
    // raise the rate while egress stalls, and the catch-up would then ask for more words than
    // the buffer holds. The ripple itself stays in, so the loop is unchanged while egress flows.
    assign owed = lag_int <= LAG_RIPPLE ? '0 : unsigned'(lag_int - LAG_RIPPLE);
    assign fill_error = $signed(
        {2'b00, avail_q[c]}
    ) - $signed(
        {1'b0, target}
    ) - $signed(
        {{(ERROR_W - LAG_INT_W) {1'b0}}, owed}
    );
    assign correction = $signed(
        {{(RATE_W + 3 - ERROR_W) {fill_error[ERROR_W-1]}}, fill_error}
    ) <<< (RATE_FRAC - KP_SHIFT);
    assign rate_sum = $signed({3'b000, rate_ff_q[c]}) + correction;
    assign lag_grow = $signed({lag[LAG_W-1], lag}) + $signed({(LAG_W + 1 - RATE_W)'(0), rate_q[c]});
    assign lag_take = lag_grow - $signed({1'b0, LAG_ONE});
    assign lag_grow_sat = lag_grow > $signed({1'b0, LAG_MAX}) ? LAG_MAX : lag_grow[LAG_W-1:0];
    assign lag_give = lag_grow + $signed({1'b0, LAG_ONE});
    assign lag_take_sat = lag_take < $signed({1'b1, LAG_MIN}) ? LAG_MIN : lag_take[LAG_W-1:0];
    assign lag_give_sat = lag_give > $signed({1'b0, LAG_MAX}) ? LAG_MAX : lag_give[LAG_W-1:0];

    // A pick and the refund of an earlier pick of the same context cancel
    always_comb begin
      lag_next = lag_grow_sat;
      if (commit_hit && !refund_hit) begin
        lag_next = lag_take_sat;
      end else if (refund_hit && !commit_hit) begin
        lag_next = lag_give_sat;
      end
    end

    // Priority for the next cycle: the credit 8 cycles ahead, in quarter words
    assign lag_quarters = lag < 0 ? '0 :
        lag[LAG_W-2:RATE_FRAC+KEY_W-2] != '0 ? '1 : lag[RATE_FRAC+KEY_W-3:RATE_FRAC-2];
    assign key_sum = {1'b0, lag_quarters} +
        (KEY_W + 1)'(rate_q[c][RATE_W-1:RATE_FRAC-HORIZON_SHIFT-2]);
    assign key_base = key_sum[KEY_W] ? '1 : key_sum[KEY_W-1:0];
    assign key_raise = {1'b0, key_base} + {1'b0, KEY_WORD};

    always_comb begin
      key_next = key_base;
      if (commit_hit && !refund_hit) begin
        key_next = key_base >= KEY_WORD ? key_base - KEY_WORD : '0;
      end else if (refund_hit && !commit_hit) begin
        key_next = key_raise[KEY_W] ? '1 : key_raise[KEY_W-1:0];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[c] <= CTX_OFF;
        lag_q[c] <= '0;
        rate_ff_q[c] <= '0;
        rate_q[c] <= '0;
        key_q[c] <= '0;
        avail_q[c] <= '0;
        ais_index_q[c] <= '0;
        ais_mfas_q[c] <= '0;
        underflow_pending_q[c] <= 1'b0;
      end else begin
        avail_q[c] <= avail_next[FILL_W] ? '0 : avail_next[FILL_W-1:0];

        if (rate_valid && rate_keep_q && rate_ctx == CTX_ID) begin
          rate_ff_q[c] <= rate_value;
        end

        // The fill term is dropped in AIS, where the buffer is empty by definition
        if (state_q[c] == CTX_RUN) begin
          rate_q[c] <= rate_sum < 0 ? '0 :
              rate_sum > $signed({3'b000, RATE_MAX}) ? RATE_MAX : rate_sum[RATE_W-1:0];
        end else if (state_q[c] == CTX_AIS) begin
          rate_q[c] <= rate_ff_q[c];
        end else begin
          rate_q[c] <= '0;
        end

        if (running) begin
          lag_q[c] <= lag_next;
          key_q[c] <= key_next;
        end else begin
          lag_q[c] <= '0;
          key_q[c] <= '0;
        end

        if (commit_hit && commit_ais) begin
          ais_index_q[c] <= frame_end ? '0 : ais_index_q[c] + 1'b1;
          if (frame_end) begin
            ais_mfas_q[c] <= ais_mfas_q[c] + 1'b1;
          end
        end

        if (event_found && event_ctx == CTX_ID) begin
          underflow_pending_q[c] <= 1'b0;
        end

        if (reconfig[c]) begin
          state_q[c] <= table_q[gmx_pace_bank][c].enable ? CTX_WAIT : CTX_OFF;
          lag_q[c] <= '0;
          ais_index_q[c] <= '0;
        end else if (!cfg[c].enable) begin
          state_q[c] <= CTX_OFF;
        end else if (sel_change[c]) begin
          state_q[c] <= CTX_WAIT;
          lag_q[c]   <= '0;
        end else begin
          case (state_q[c])
            CTX_OFF: state_q[c] <= CTX_WAIT;
            CTX_WAIT: begin
              if (ais_cause[c] && empty) begin
                state_q[c] <= CTX_AIS;
                ais_index_q[c] <= '0;
              end else if (fill_ready && settled) begin
                state_q[c] <= CTX_RUN;
              end
            end
            CTX_RUN: begin
              if (drained && ais_cause[c]) begin
                state_q[c] <= CTX_AIS;
                ais_index_q[c] <= '0;
              end else if (drained && lag_int >= LAG_UNDERFLOW) begin
                state_q[c] <= CTX_WAIT;
                lag_q[c] <= '0;
                underflow_pending_q[c] <= 1'b1;
              end
            end
            // Buffered words end AIS at once, even inside an AIS frame, because the egress buffer
            // holds far less than one LO frame and would otherwise overflow.
            CTX_AIS: begin
              if (fill_ready) begin
                state_q[c] <= CTX_RUN;
              end
            end
            default: ;
          endcase
        end
      end
    end

    // Scheduler view
    assign ctx_ais[c] = state_q[c] == CTX_AIS;
    assign ctx_lag_words[c] = !running || lag_int < 0 ? 2'd0 :
        lag_int > LAG_SATURATE ? 2'd3 : lag_int[1:0];
    assign ctx_word_count[c] = state_q[c] != CTX_RUN ? 2'd0 :
        avail_q[c][FILL_W-1:2] != '0 ? 2'd3 : avail_q[c][1:0];
  end

  // UNDERFLOW EVENTS, ONE PER CYCLE
  always_comb begin
    event_found = 1'b0;
    event_ctx   = '0;
    for (int c = CONTEXTS - 1; c >= 0; c--) begin
      if (underflow_pending_q[c]) begin
        event_found = 1'b1;
        event_ctx   = c[CTX_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_csr_evt_valid <= 1'b0;
      pace_csr_evt <= '0;
    end else begin
      pace_csr_evt_valid <= event_found;
      pace_csr_evt.underflow <= event_found;
      pace_csr_evt.ctx <= event_ctx;
    end
  end

  // SCHEDULER
  am_pace_sched #(
      .KEY_W(KEY_W)
  ) u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctx_key           (key_q),
      .ctx_lag_words     (ctx_lag_words),
      .ctx_word_count    (ctx_word_count),
      .ctx_ais           (ctx_ais),
      .pick_ais_index    (ais_index_q[ctx_index(pick_ctx)]),
      .pick_ais_mfas     (ais_mfas_q[ctx_index(pick_ctx)]),
      .pick_ctx          (pick_ctx),
      .commit_valid      (commit_valid),
      .commit_ctx        (commit_ctx),
      .commit_ais        (commit_ais),
      .pace_tbuf_rd_valid(pace_tbuf_rd_valid),
      .pace_tbuf_rd_ctx  (pace_tbuf_rd_ctx),
      .tbuf_pace_rd_valid(tbuf_pace_rd_valid),
      .tbuf_pace_rd_word (tbuf_pace_rd_word),
      .egr_tdata         (egr_tdata),
      .egr_tvalid        (egr_tvalid),
      .egr_tdest         (egr_tdest),
      .egr_tuser         (egr_tuser),
      .egr_tready        (egr_tready)
  );

endmodule
