// Unit testbench for am_amp against an independent model of the AMP mapping.
module tb_amp;
  import am_pkg::*;

  localparam int unsigned MAX_CARRIERS = 4;
  localparam logic [WORD_BITS-1:0] ONES = '1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.111ns clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  logic csr_tbl_wr_valid = 1'b0;
  am_tbl_wr_t csr_tbl_wr = '0;
  logic gmx_tx_bank = 1'b0;
  logic [1:0][CONTEXTS-1:0] amp_carrier;
  logic [1:0][CONTEXTS-1:0] amp_ing_drop;
  logic gmx_amp_rd_valid = 1'b0;
  am_amp_rd_t gmx_amp_rd = '0;
  logic [CONTEXTS-1:0] gmx_amp_idle = '0;
  logic amp_gmx_rd_valid;
  am_ctx_word_t amp_gmx_rd_word;
  logic amp_tbuf_rd_valid;
  logic [CTX_W-1:0] amp_tbuf_rd_ctx;
  logic tbuf_amp_rd_valid = 1'b0;
  am_ctx_word_t tbuf_amp_rd_word = '0;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_amp_fill = '0;
  logic amp_looh_tap_valid;
  am_ctx_word_t amp_looh_tap_word;
  logic [CTX_W-1:0] amp_looh_tap_carrier;
  logic looh_amp_tap_valid = 1'b0;
  logic [WORD_BITS-1:0] looh_amp_tap_data = '0;
  logic [PORTS-1:0] gdm_amp_valid = '0;
  am_ctx_word_t [PORTS-1:0] gdm_amp_word = '0;
  logic [PORTS-1:0] gdm_amp_bank = '0;
  logic [PORTS-1:0][CONTEXTS-1:0] gdm_amp_sf = '0;
  logic [PORTS-1:0] gdm_amp_mf_tick = '0;
  logic [PORTS-1:0] gdm_amp_cm_busy = '0;
  logic [PORTS-1:0] amp_egr_valid;
  am_ctx_word_t [PORTS-1:0] amp_egr_word;
  logic [PORTS-1:0] amp_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] amp_pace_cm;
  logic [PORTS-1:0][CONTEXTS-1:0] amp_ctx_sf;
  am_amp_car_status_t [CONTEXTS-1:0] amp_csr_carrier;
  logic [CONTEXTS-1:0][5:0] amp_csr_jc;
  am_amp_status_t amp_csr_status;
  logic amp_csr_evt;

  am_amp u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_tbl_wr_valid    (csr_tbl_wr_valid),
      .csr_tbl_wr          (csr_tbl_wr),
      .gmx_tx_bank         (gmx_tx_bank),
      .amp_carrier         (amp_carrier),
      .amp_ing_drop        (amp_ing_drop),
      .gmx_amp_rd_valid    (gmx_amp_rd_valid),
      .gmx_amp_rd          (gmx_amp_rd),
      .gmx_amp_idle        (gmx_amp_idle),
      .amp_gmx_rd_valid    (amp_gmx_rd_valid),
      .amp_gmx_rd_word     (amp_gmx_rd_word),
      .amp_tbuf_rd_valid   (amp_tbuf_rd_valid),
      .amp_tbuf_rd_ctx     (amp_tbuf_rd_ctx),
      .tbuf_amp_rd_valid   (tbuf_amp_rd_valid),
      .tbuf_amp_rd_word    (tbuf_amp_rd_word),
      .tbuf_amp_fill       (tbuf_amp_fill),
      .amp_looh_tap_valid  (amp_looh_tap_valid),
      .amp_looh_tap_word   (amp_looh_tap_word),
      .amp_looh_tap_carrier(amp_looh_tap_carrier),
      .looh_amp_tap_valid  (looh_amp_tap_valid),
      .looh_amp_tap_data   (looh_amp_tap_data),
      .gdm_amp_valid       (gdm_amp_valid),
      .gdm_amp_word        (gdm_amp_word),
      .gdm_amp_bank        (gdm_amp_bank),
      .gdm_amp_sf          (gdm_amp_sf),
      .gdm_amp_mf_tick     (gdm_amp_mf_tick),
      .gdm_amp_cm_busy     (gdm_amp_cm_busy),
      .amp_egr_valid       (amp_egr_valid),
      .amp_egr_word        (amp_egr_word),
      .amp_pace_cm_valid   (amp_pace_cm_valid),
      .amp_pace_cm         (amp_pace_cm),
      .amp_ctx_sf          (amp_ctx_sf),
      .amp_csr_carrier     (amp_csr_carrier),
      .amp_csr_jc          (amp_csr_jc),
      .amp_csr_status      (amp_csr_status),
      .amp_csr_evt         (amp_csr_evt)
  );

  bind am_amp am_amp_chk u_chk (.*);
  bind am_amp_queue am_amp_mux_chk u_mux_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .pop        (pop),
      .copy_issue (copy_issue_q[gmx_amp_rd.ctx]),
      .copy_sub   (copy_sub_q[gmx_amp_rd.ctx]),
      .head_valid (head_valid),
      .head_read  (head.read),
      .head_sub   (head.sub),
      .queue_valid(desc_valid_q[pop_entry][rd_ptr_q[pop_entry]]),
      .queue_read (desc_q[pop_entry][rd_ptr_q[pop_entry]].read),
      .queue_sub  (desc_q[pop_entry][rd_ptr_q[pop_entry]].sub)
  );

  // SCENARIO TABLES (the model's own copy)
  typedef struct {
    bit enable;
    bit sub;
    am_odu_kind_e kind;
    int parent;
    logic [15:0] slots;
    int first;  // lowest ODU4 slot of a direct context
    int count;  // ODU4 slots of a direct context
    int cm;  // CM_NOMINAL
  } ctx_desc_t;

  ctx_desc_t desc[2][CONTEXTS];
  real client_rate[CONTEXTS];  // words per cycle
  real client_acc[CONTEXTS];
  bit client_on[CONTEXTS];
  real carrier_rate[CONTEXTS];
  real carrier_acc[CONTEXTS];
  int carrier_pending[CONTEXTS];
  int direct_ctx = 70;
  real direct_rate = 0.08;
  int errors = 0;
  string test_name;

  task automatic fail_check(input string msg);
    errors++;
    if (errors <= 200) begin
      $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endtask

  // A sub-tributary of carrier car in bank b, with a sound entry
  function automatic bit sub_of(input int b, input int c, input int car);
    return desc[b][c].enable && desc[b][c].sub && !faulty[c] && desc[b][c].parent == car;
  endfunction

  // A sub-tributary of carrier car in bank b, sound or faulty
  function automatic bit carried_in(input int b, input int c, input int car);
    return desc[b][c].enable && desc[b][c].sub && desc[b][c].parent == car;
  endfunction

  // ODU4 slot table of each bank, the context of each slot or -1
  int odu4_slot[2][SLOTS];

  // A sub-tributary carried unchanged across a switch: sound under car in both banks, with the
  // same own entry, and its carrier's entry (CM_NOMINAL aside) and ODU4 slots alike as well.
  // The carrier's PARENT is compared although a direct context does not use it, because both
  // tributary buffers flush on it.
  function automatic bit unchanged_sub(input int c, input int car);
    if (!sub_of(0, c, car) || !sub_of(1, c, car)) return 1'b0;
    if (desc[0][c].kind != desc[1][c].kind || desc[0][c].slots != desc[1][c].slots) return 1'b0;
    if (desc[0][car].enable != desc[1][car].enable || desc[0][car].sub != desc[1][car].sub
        || desc[0][car].kind != desc[1][car].kind || desc[0][car].parent != desc[1][car].parent
        || desc[0][car].first != desc[1][car].first || desc[0][car].count != desc[1][car].count)
    begin
      return 1'b0;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if ((odu4_slot[0][s] == car) != (odu4_slot[1][s] == car)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Contexts that take a new ring at the flip. Their words from renew_seq on belong to the new
  // role, and the earlier ones to the old.
  bit flush_at_flip[CONTEXTS];
  bit renewed[CONTEXTS];
  int renew_seq[CONTEXTS];
  int old_carrier_reads[CONTEXTS];
  int old_role_egress[PORTS][CONTEXTS];
  int renew_first[POINTS][CONTEXTS];  // first word of the new role, or -1
  int renew_ones[POINTS][CONTEXTS];  // all-ones words after it
  int left_ones[CONTEXTS];  // all-ones words at positions left at a flip
  bit restart_check[CONTEXTS];  // restarted by its carrier, judged from its new ring on
  longint renew_cycle[CONTEXTS];
  bit refilled[CONTEXTS];  // a word entered the new ring
  int lag_reads[CONTEXTS];  // reads of the new ring before its first word
  int restart_fill_max[CONTEXTS];

  // Client words carry their context and sequence number, so any word can be checked alone
  function automatic logic [WORD_BITS-1:0] client_word(input int ctx, input int seq);
    logic [WORD_BITS-1:0] w;
    logic [31:0] h;
    h = 32'(seq) * 32'h9E3779B1 ^ 32'(ctx) * 32'h85EBCA6B;
    w = {8'hC3, 8'(ctx), 32'(seq), {6{h}}, 16'(h ^ 32'h5A5A)};
    if (seq % ODU_WORDS == 0) begin
      w[255:192] = {FAS_PATTERN, 8'(seq / ODU_WORDS), 24'h000000, 8'h00};
      w[191:144] = {8'hC3, 8'(ctx), 32'(seq)};
    end
    return w;
  endfunction

  // Returns the sequence number of a client word of ctx, or -1 for AIS, or -2 for anything else
  function automatic int classify(input int ctx, input logic [WORD_BITS-1:0] w);
    int seq;
    if (w == ONES) return -1;
    if (w[255:232] == FAS_PATTERN && w[199:192] == AIS_BYTE && w[191:0] == ONES[191:0]) return -1;
    if (w[255:232] == FAS_PATTERN && w[199:192] == 8'h00) begin
      if (w[191:176] != {8'hC3, 8'(ctx)}) return -2;
      seq = int'(w[175:144]);
    end else begin
      if (w[255:240] != {8'hC3, 8'(ctx)}) return -2;
      seq = int'(w[239:208]);
    end
    if (seq < 0 || client_word(ctx, seq) != w) return -2;
    return seq;
  endfunction

  // STREAM CHECKERS: 0 line model, 1 and 2 egress of ports 0 and 1, 3 transmit inner tap
  localparam int unsigned POINTS = 4;
  int next_seq[POINTS][CONTEXTS];
  bit started[POINTS][CONTEXTS];
  bit resync[POINTS][CONTEXTS];  // a gap is expected, so start again at the next frame
  bit tolerant[POINTS][CONTEXTS];  // words may be damaged while a maintenance signal is injected
  int stream_errors[POINTS][CONTEXTS];
  int tolerated[POINTS][CONTEXTS];
  longint words_seen[POINTS][CONTEXTS];
  bit touched[CONTEXTS];  // reconfigured on purpose in this test
  bit faulty[CONTEXTS];  // sub-tributary entry that must be neither placed nor emitted
  bit unchecked[CONTEXTS];  // its streams are judged by the test's own counts
  int tap_ctx = -1;  // words of this context are rewritten through the tap
  bit miss_on[CONTEXTS];  // some reads of this context miss once it carries data
  bit misses_stopped = 1'b0;
  int misses_injected[CONTEXTS];
  int ones_seen[POINTS][CONTEXTS];  // all-ones words after the stream started
  bit stopped[CONTEXTS];  // the client has stopped, so its buffer drains
  int line_first_seq[CONTEXTS];  // first word the line carried as data, or -1
  int startup_seq[CONTEXTS];  // first data word of the carrier's first multiframe in force, or -1
  int egress_first_seq[POINTS][CONTEXTS];
  bit line_startup_mf = 1'b0;  // the line model is in that multiframe
  localparam logic [WORD_BITS-1:0] TAP_MASK = {4{64'h0000_0000_A5A5_0F0F}};

  task automatic check_stream(input int point, input int ctx, input logic [WORD_BITS-1:0] w,
                              input int sof);
    int seq;
    if (ctx < CONTEXTS && unchecked[ctx]) return;
    if (ctx < CONTEXTS && faulty[ctx]) begin
      stream_errors[point][ctx]++;
      fail_check($sformatf("point %0d: word of faulty ctx %0d", point, ctx));
      return;
    end
    if (ctx == tap_ctx && point != 3 && classify(ctx, w) != -1) w = w ^ TAP_MASK;
    seq = classify(ctx, w);
    if (point == 0 && line_startup_mf && seq >= 0 && startup_seq[ctx] < 0) startup_seq[ctx] = seq;
    if (seq >= 0 && renewed[ctx] && seq >= renew_seq[ctx] && started[point][ctx]
        && next_seq[point][ctx] < renew_seq[ctx]) begin
      resync[point][ctx] = 1'b1;
    end
    if (tolerant[point][ctx] && (seq == -2 || resync[point][ctx])) begin
      tolerated[point][ctx]++;
      if (seq >= 0 && seq % ODU_WORDS == 0) begin
        resync[point][ctx]   = 1'b0;
        started[point][ctx]  = 1'b1;
        next_seq[point][ctx] = seq + 1;
      end
      return;
    end
    if (seq == -2) begin
      stream_errors[point][ctx]++;
      fail_check($sformatf("point %0d ctx %0d: foreign word %h", point, ctx, w[255:192]));
      return;
    end
    if (seq == -1) begin
      if (started[point][ctx]) ones_seen[point][ctx]++;
      if (renew_first[point][ctx] >= 0) renew_ones[point][ctx]++;
      if (started[point][ctx] && !resync[point][ctx] && !touched[ctx]) begin
        stream_errors[point][ctx]++;
        fail_check($sformatf("point %0d ctx %0d: AIS after data", point, ctx));
      end
      return;
    end
    if (point == 0 && stopped[ctx] && ones_seen[0][ctx] > 0) begin
      stream_errors[point][ctx]++;
      fail_check($sformatf("ctx %0d: word %0d carried after a fill word", ctx, seq));
    end
    if (!started[point][ctx] || resync[point][ctx]) begin
      if (seq % ODU_WORDS != 0) begin
        if (point == 0 && restart_check[ctx] && renewed[ctx] && seq >= renew_seq[ctx]) begin
          stream_errors[point][ctx]++;
          fail_check($sformatf("ctx %0d: restarts mid-frame at %0d", ctx, seq));
        end
        // The demux starts at a carrier multiframe, which may fall inside a LO frame
        if (!resync[point][ctx] && point == 0) begin
          stream_errors[point][ctx]++;
          fail_check($sformatf("point %0d ctx %0d: starts mid-frame at %0d", point, ctx, seq));
        end
        return;
      end
      if (point == 0 && line_first_seq[ctx] < 0) line_first_seq[ctx] = seq;
      if (renewed[ctx] && seq >= renew_seq[ctx] && renew_first[point][ctx] < 0) begin
        renew_first[point][ctx] = seq;
      end
      if (egress_first_seq[point][ctx] < 0) egress_first_seq[point][ctx] = seq;
      started[point][ctx] = 1'b1;
      resync[point][ctx]  = 1'b0;
    end else if (seq != next_seq[point][ctx]) begin
      stream_errors[point][ctx]++;
      fail_check($sformatf(
                 "point %0d ctx %0d: seq %0d, expected %0d", point, ctx, seq, next_seq[point][ctx]
                 ));
    end
    if (sof >= 0 && (sof == 1) != (seq % ODU_WORDS == 0)) begin
      stream_errors[point][ctx]++;
      fail_check($sformatf(
                 "point %0d ctx %0d: frame start flag %0d at seq %0d", point, ctx, sof, seq));
    end
    next_seq[point][ctx] = seq + 1;
    words_seen[point][ctx]++;
  endtask

  // INGRESS BUFFER MODEL
  logic [WORD_BITS-1:0] fifo_data[CONTEXTS][$];
  int client_seq[CONTEXTS];
  int client_dropped[CONTEXTS];  // words sent while the DUT asked for them to be dropped
  int fill_max[CONTEXTS];
  // A read seen at a clock edge returns TBUF_RD_LATENCY cycles after it was presented
  localparam int unsigned PIPE = TBUF_RD_LATENCY - 1;
  am_ctx_word_t rd_pipe[PIPE];
  bit rd_pipe_valid[PIPE];
  logic [CONTEXTS-1:0][FILL_W-1:0] fill_staged = '0;  // a read leaves the fill two cycles later

  bit ring_bank = 1'b0;  // the buffer takes the mapper's bank one cycle later

  always @(posedge clk) begin
    if (rst_n) begin
      // A carrier reads only the rings of its own sub-tributaries in the buffer's bank
      if (amp_tbuf_rd_valid && gmx_amp_rd.carrier
          && !sub_of(ring_bank, amp_tbuf_rd_ctx, gmx_amp_rd.ctx)) begin
        old_carrier_reads[amp_tbuf_rd_ctx]++;
        fail_check($sformatf("carrier %0d read ctx %0d from its ring of bank %0d", gmx_amp_rd.ctx,
                             amp_tbuf_rd_ctx, ring_bank));
      end
      tbuf_amp_rd_valid <= rd_pipe_valid[PIPE-1];
      tbuf_amp_rd_word  <= rd_pipe[PIPE-1];
      for (int i = PIPE - 1; i > 0; i--) begin
        rd_pipe[i] = rd_pipe[i-1];
        rd_pipe_valid[i] = rd_pipe_valid[i-1];
      end
      rd_pipe_valid[0] = 1'b0;
      // A miss returns no word and leaves the buffer as it was, as after a flush at a flip
      if (amp_tbuf_rd_valid && miss_on[amp_tbuf_rd_ctx] && !misses_stopped && started[0][amp_tbuf_rd_ctx] &&
          $urandom_range(
              99
          ) < 2) begin
        misses_injected[amp_tbuf_rd_ctx]++;
        rd_pipe[0] = '0;
        rd_pipe[0].ctx = amp_tbuf_rd_ctx;
      end else if (amp_tbuf_rd_valid) begin
        if (faulty[amp_tbuf_rd_ctx]) fail_check($sformatf("read of faulty ctx %0d", amp_tbuf_rd_ctx));
        if (restart_check[amp_tbuf_rd_ctx] && renewed[amp_tbuf_rd_ctx]
            && !refilled[amp_tbuf_rd_ctx] && cycle > renew_cycle[amp_tbuf_rd_ctx] + 1) begin
          lag_reads[amp_tbuf_rd_ctx]++;
        end
        if (fifo_data[amp_tbuf_rd_ctx].size() == 0) begin
          fail_check($sformatf("read of empty buffer, ctx %0d", amp_tbuf_rd_ctx));
          rd_pipe[0] = '0;
        end else begin
          rd_pipe[0].ctx  = amp_tbuf_rd_ctx;
          rd_pipe[0].data = fifo_data[amp_tbuf_rd_ctx].pop_front();
          rd_pipe[0].sof  = (rd_pipe[0].data[255:232] == FAS_PATTERN);
        end
        rd_pipe_valid[0] = 1'b1;
      end

      // A moved context starts its new ring empty at the flip
      if (ring_bank != gmx_tx_bank) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (!flush_at_flip[c]) continue;
          fifo_data[c].delete();
          renewed[c] = 1'b1;
          renew_seq[c] = client_seq[c];
          renew_cycle[c] = cycle;
          refilled[c] = 1'b0;
          restart_fill_max[c] = 0;
        end
      end
      ring_bank <= gmx_tx_bank;

      // Clients at their own rates
      for (int c = 0; c < CONTEXTS; c++) begin
        if (client_on[c]) begin
          client_acc[c] += client_rate[c];
          if (client_acc[c] >= 1.0) begin
            client_acc[c] -= 1.0;
            if (amp_ing_drop[gmx_tx_bank][c]) begin
              client_dropped[c]++;
            end else begin
              fifo_data[c].push_back(client_word(c, client_seq[c]));
              refilled[c] = 1'b1;
            end
            client_seq[c]++;
          end
        end
        if (fifo_data[c].size() > fill_max[c]) fill_max[c] = fifo_data[c].size();
        if (renewed[c] && fifo_data[c].size() > restart_fill_max[c]) begin
          restart_fill_max[c] = fifo_data[c].size();
        end
        fill_staged[c] <= FILL_W'(fifo_data[c].size());
        tbuf_amp_fill[c] <= fill_staged[c];
      end
    end
  end

  // MAPPER MODEL: carrier and direct requests at their rates, one per cycle. In burst mode a
  // context is served only with burst_run words pending and then back to back, like that many
  // adjacent slots.
  int rr = 0;
  bit burst = 1'b0;
  int burst_run[CONTEXTS];
  int burst_ctx = -1;
  int direct_sent = 0;
  int direct_checked = 0;
  int request_ctx[$];
  bit request_carrier[$];
  bit request_bank[$];  // mapper bank in the cycle the unit sees the request
  bit direct_on[CONTEXTS];  // read as a direct context

  always @(posedge clk) begin
    if (rst_n) begin
      int pick;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (carrier_rate[c] > 0.0) begin
          carrier_acc[c] += carrier_rate[c];
          if (carrier_acc[c] >= 1.0) begin
            carrier_acc[c] -= 1.0;
            carrier_pending[c]++;
          end
        end
      end
      pick = -1;
      if (burst && burst_ctx >= 0 && carrier_pending[burst_ctx] > 0) begin
        pick = burst_ctx;
      end else begin
        burst_ctx = -1;
        for (int i = 0; i < CONTEXTS; i++) begin
          int c;
          c = (rr + i) % CONTEXTS;
          if (pick < 0 && carrier_pending[c] > (burst ? burst_run[c] - 1 : 0)) pick = c;
        end
        if (burst) burst_ctx = pick;
      end
      gmx_amp_rd_valid <= 1'b0;
      if (pick >= 0) begin
        carrier_pending[pick]--;
        rr = pick + 1;
        gmx_amp_rd_valid <= 1'b1;
        gmx_amp_rd.ctx <= CTX_W'(pick);
        gmx_amp_rd.carrier <= !(pick == direct_ctx || direct_on[pick])
            || amp_carrier[gmx_tx_bank][pick];
        request_ctx.push_back(pick);
        request_carrier.push_back(!(pick == direct_ctx || direct_on[pick])
                                  || amp_carrier[gmx_tx_bank][pick]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && gmx_amp_rd_valid) request_bank.push_back(gmx_tx_bank);
  end

  // LINE MODEL: rebuild each carrier frame from lanes and check every position
  int car_k[CONTEXTS];
  logic [LANE_BITS-1:0] car_lanes[CONTEXTS][ODU_WORDS*LANES];
  int car_frames[CONTEXTS];
  int car_bank[CONTEXTS];  // bank in force in the current carrier multiframe, -1 unknown
  bit car_word_bank[CONTEXTS][ODU_WORDS];  // ODU4 bank of each word of the frame
  int car_word_age[CONTEXTS][ODU_WORDS];  // words of the carrier taken before it in that bank
  bit car_request_bank[CONTEXTS];
  int car_bank_words[CONTEXTS];
  localparam int unsigned DECIDED_WORDS = 8;  // decided carrier words queued per carrier
  int car_announce[CONTEXTS];
  int car_last_mfas[CONTEXTS];
  int car_jc_prev[CONTEXTS][16];
  int car_jc_cur[CONTEXTS][16];
  int sub_pos[CONTEXTS];
  int sub_data_words[CONTEXTS];
  int sub_mf_words[CONTEXTS][$];
  int sub_mf_frames[CONTEXTS][$];  // frames of the carrier multiframe of each count
  int car_widen_mfas[CONTEXTS];  // MFAS where the carrier last became an ODU3, or -1
  int join_mf[CONTEXTS];  // multiframe counts before the last join
  int jc_count[CONTEXTS][4];
  longint carrier_words = 0;

  function automatic int fixed_stuff(input int carrier, input int sub, input int bank);
    if (desc[bank][carrier].kind != ODU3) return 0;
    return (desc[bank][sub].kind == ODU2) ? 3 : 2;
  endfunction

  // A fresh demux is in multiframe from the carrier's third frame and accepts its bank at the
  // fifth, which takes force at the next carrier multiframe start
  int car_first_mfas[CONTEXTS];

  function automatic bit startup_mf(input int car, input int index, input int slots);
    int first;
    first = 5;
    while ((car_first_mfas[car] + first) % slots != 0) first++;
    return index >= first && index < first + slots;
  endfunction

  function automatic int first_slot(input logic [15:0] slots);
    for (int s = 0; s < 16; s++) if (slots[s]) return s;
    return -1;
  endfunction

  // Frames per carrier multiframe in a bank, from the other bank where the carrier is not enabled
  function automatic int carrier_frames(input int car, input int bank);
    int b;
    b = desc[bank][car].enable ? bank : 1 - bank;
    return (desc[b][car].kind == ODU3) ? 16 : 4;
  endfunction

  task automatic model_frame(input int car);
    int slots;
    int f;
    int mfas;
    logic [LANE_BITS-1:0] oh[4];
    logic [WORD_BITS-1:0] pw;
    int lane;
    int w;
    slots = carrier_frames(car, (car_bank[car] >= 0) ? car_bank[car] : int'(gmx_tx_bank));
    for (int r = 0; r < ROWS; r++) oh[r] = car_lanes[car][r*ODU_WORDS];
    if (oh[0][63:40] != FAS_PATTERN) fail_check($sformatf("carrier %0d: no FAS", car));
    if (oh[0][31:8] != 24'h0 || oh[1][63:8] != 56'h0 || oh[2][63:8] != 56'h0
        || oh[3][63:8] != 56'h0) begin
      fail_check($sformatf("carrier %0d: overhead not zero", car));
    end
    mfas = int'(oh[0][39:32]);
    if (car_frames[car] > 0 && mfas != ((car_last_mfas[car] + 1) % 256)) begin
      fail_check($sformatf("carrier %0d: MFAS %0d after %0d", car, mfas, car_last_mfas[car]));
    end
    car_last_mfas[car] = mfas;
    if (car_frames[car] == 0) car_first_mfas[car] = mfas;
    line_startup_mf = startup_mf(car, car_frames[car], slots);

    // A new multiframe takes the bank announced in the last one. Where the frame format changes,
    // that is only at a multiframe start of both formats (MFAS mod 16 = 0), and the carrier slots
    // that the last ODU2 multiframe had no frame for start the first ODU3 multiframe with JC 00.
    if (mfas % slots == 0) begin
      int last_bank;
      int last_slots;
      last_bank = car_bank[car];
      last_slots = slots;
      if (last_bank >= 0 && car_announce[car] != last_bank && mfas % 16 != 0
          && (carrier_frames(car, last_bank) == 16 || carrier_frames(car, car_announce[car]) == 16))
      begin
        fail_check($sformatf("carrier %0d: bank %0d announced for the multiframe at MFAS %0d", car,
                             car_announce[car], mfas));
      end else begin
        car_bank[car] = car_announce[car];
      end
      slots = carrier_frames(car, car_bank[car]);
      car_jc_prev[car] = car_jc_cur[car];
      if (last_bank >= 0 && last_bank != car_bank[car] && last_slots == 4 && slots == 16) begin
        for (int s = 4; s < 16; s++) car_jc_prev[car][s] = 0;
        car_widen_mfas[car] = mfas;
      end
      // A context that another carrier still carries in its own bank keeps its positions there
      for (int c = 0; c < CONTEXTS; c++) begin
        bit here;
        bit joined;
        if (!(desc[0][c].sub && desc[0][c].parent == car)
            && !(desc[1][c].sub && desc[1][c].parent == car)) begin
          continue;
        end
        here = car_bank[car] >= 0 && carried_in(car_bank[car], c, car);
        joined = last_bank >= 0 && (!carried_in(last_bank, c, car)
            || (last_bank != car_bank[car] && !unchanged_sub(c, car)));

        // A context that leaves this carrier, or is not carried unchanged, keeps its positions
        // under the new entry, and the multiframe of its flip is cut short, so it is not counted
        if (!here || (car_word_bank[car][0] != car_bank[car] && !unchanged_sub(c, car))) begin
          continue;
        end
        if (!joined) begin
          sub_mf_words[c].push_back(sub_data_words[c]);
          sub_mf_frames[c].push_back(last_slots);
        end else begin
          join_mf[c] = sub_mf_words[c].size();
        end
        sub_pos[c] = 0;
        sub_data_words[c] = 0;
      end
    end else if (car_announce[car] != int'(oh[3][7]) && car_announce[car] >= 0) begin
      fail_check($sformatf("carrier %0d: announce changed inside a multiframe", car));
    end
    f = mfas % slots;
    if (int'(oh[3][6:0]) != f)
      fail_check($sformatf("carrier %0d: index %0d in frame %0d", car, oh[3][6:0], f));
    if (oh[0][7:0] != oh[1][7:0] || oh[0][7:0] != oh[2][7:0] || oh[0][7:2] != 0
        || oh[0][1:0] == JC_UNUSED) begin
      fail_check($sformatf("carrier %0d: JC bytes %h %h %h", car, oh[0][7:0], oh[1][7:0], oh[2][7:0]
                 ));
    end
    car_announce[car] = int'(oh[3][7]);
    car_jc_cur[car][f] = int'(oh[0][1:0]);

    // Payload words, lanes in order past the four overhead lanes
    lane = 0;
    for (w = 0; w < PAYLOAD_WORDS; w++) begin
      int slot;
      int owner;
      for (int q = 0; q < LANES; q++) begin
        if (lane % ODU_WORDS == 0) lane++;
        pw[WORD_BITS-1-LANE_BITS*q-:LANE_BITS] = car_lanes[car][lane];
        lane++;
      end
      if (car_bank[car] < 0) continue;
      slot  = (PAYLOAD_WORDS * f + w) % slots;
      owner = -1;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (desc[car_bank[car]][c].enable && desc[car_bank[car]][c].sub && !faulty[c]
            && desc[car_bank[car]][c].parent == car && desc[car_bank[car]][c].slots[slot]) begin
          owner = c;
        end
      end
      // A context that leaves the carrier, or is not carried unchanged, has no positions in
      // words of the ODU4 bank that it leaves for. They carry zeros, except that a data position
      // decided before the flip may carry an all-ones word. At most one queue of decided words
      // can be taken after the flip, and their kind is not tracked here, so any of them may be
      // all ones.
      if (owner >= 0) begin
        int k;
        k = (w < int'(ODU_ROW_WORD[3])) ? w : w + 1;
        if (car_word_bank[car][k] != car_bank[car] && !unchanged_sub(owner, car)) begin
          if (pw == ONES && car_word_age[car][k] < DECIDED_WORDS) begin
            left_ones[owner]++;
          end else if (pw != '0) begin
            fail_check($sformatf("carrier %0d: word %0d at a position that ctx %0d left", car,
                                 classify(owner, pw), owner));
          end
          continue;
        end
      end
      if (owner < 0) begin
        if (pw != '0) fail_check($sformatf("carrier %0d: unused slot %0d not zero", car, slot));
      end else begin
        int fixed;
        int jc;
        bit data;
        fixed = fixed_stuff(car, owner, car_bank[car]);
        jc = car_jc_prev[car][first_slot(desc[car_bank[car]][owner].slots)];
        data = (sub_pos[owner] >= fixed + 2) || (sub_pos[owner] == fixed && jc == 1)
            || (sub_pos[owner] == fixed + 1 && jc != 3);
        if (data) begin
          sub_data_words[owner]++;
          check_stream(0, owner, pw, -1);
        end else if (pw != '0) begin
          fail_check($sformatf("carrier %0d: stuff of ctx %0d not zero", car, owner));
        end
        sub_pos[owner]++;
      end
    end
    line_startup_mf = 1'b0;
    jc_count[car][car_jc_cur[car][f]]++;
    car_frames[car]++;
  endtask

  // Carrier words: the line model, the latency of direct reads, and both demux ports
  typedef enum int {
    FAULT_NONE,
    FAULT_LOSS,
    FAULT_LCK
  } fault_e;
  fault_e fault_mode = FAULT_NONE;
  int fault_ctx = -1;

  always @(posedge clk) begin
    for (int c = 0; c < CONTEXTS; c++) begin
      gdm_amp_sf[1][c] <= (c == fault_ctx) && (fault_mode == FAULT_LOSS);
    end
  end

  // LCK keeps row 1 columns 1 to 7 and puts 0x55 everywhere else
  function automatic logic [WORD_BITS-1:0] lck_word(input logic [WORD_BITS-1:0] w, input bit first);
    logic [WORD_BITS-1:0] result;
    result = {WORD_BYTES{LCK_BYTE}};
    if (first) result[255:200] = w[255:200];
    return result;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      gdm_amp_valid <= '0;
      if (amp_gmx_rd_valid) begin
        int ctx;
        bit carrier;
        bit bank;
        ctx = request_ctx.pop_front();
        carrier = request_carrier.pop_front();
        bank = request_bank.pop_front();
        if (int'(amp_gmx_rd_word.ctx) != ctx) fail_check("returned word for another context");
        if (!carrier) begin
          check_stream(0, ctx, amp_gmx_rd_word.data, amp_gmx_rd_word.sof);
          direct_checked++;
        end else begin
          carrier_words++;
          if (amp_gmx_rd_word.sof != (car_k[ctx] == 0)) begin
            fail_check($sformatf("carrier %0d: frame start flag at word %0d", ctx, car_k[ctx]));
          end
          for (int q = 0; q < LANES; q++) begin
            car_lanes[ctx][car_k[ctx]*LANES+q] = amp_gmx_rd_word.data[WORD_BITS-1-LANE_BITS*q-:LANE_BITS];
          end
          car_word_bank[ctx][car_k[ctx]] = bank;
          if (bank != car_request_bank[ctx]) car_bank_words[ctx] = 0;
          car_request_bank[ctx] = bank;
          car_word_age[ctx][car_k[ctx]] = car_bank_words[ctx];
          if (car_bank_words[ctx] < DECIDED_WORDS) car_bank_words[ctx]++;
          car_k[ctx]++;
          if (car_k[ctx] == ODU_WORDS) begin
            car_k[ctx] = 0;
            model_frame(ctx);
          end
          gdm_amp_valid[0] <= 1'b1;
          gdm_amp_word[0]  <= amp_gmx_rd_word;
          gdm_amp_bank[0]  <= bank;
          gdm_amp_valid[1] <= !(ctx == fault_ctx && fault_mode == FAULT_LOSS);
          gdm_amp_word[1]  <= amp_gmx_rd_word;
          gdm_amp_bank[1]  <= bank;
          if (ctx == fault_ctx && fault_mode == FAULT_LCK) begin
            gdm_amp_word[1].data <= lck_word(amp_gmx_rd_word.data, car_k[ctx] == 1);
          end
        end
      end
    end
  end

  // Transmit inner tap, rewritten in the next cycle for one context
  always @(posedge clk) begin
    if (rst_n) begin
      looh_amp_tap_valid <= 1'b0;
      if (amp_looh_tap_valid) begin
        check_stream(3, int'(amp_looh_tap_word.ctx), amp_looh_tap_word.data,
                     int'(amp_looh_tap_word.sof));
        if (!desc[gmx_tx_bank][amp_looh_tap_carrier].enable) begin
          fail_check("tap word for a carrier that is not enabled");
        end
        if (int'(amp_looh_tap_word.ctx) == tap_ctx) begin
          looh_amp_tap_valid <= 1'b1;
          looh_amp_tap_data  <= amp_looh_tap_word.data ^ TAP_MASK;
        end
      end
    end
  end

  // Every carrier word is decided before the mapper takes it
  always @(posedge clk) begin
    if (rst_n && u_dut.mux_empty) fail_check("carrier word taken before it was decided");
  end

  // Only an enabled, direct ODU2 or ODU3 may be flagged as a carrier
  bit carrier_flag_seen[2][CONTEXTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (amp_carrier[b][c] && !carrier_flag_seen[b][c] && !(desc[b][c].enable
              && !desc[b][c].sub && (desc[b][c].kind == ODU2 || desc[b][c].kind == ODU3))) begin
            carrier_flag_seen[b][c] = 1'b1;
            fail_check($sformatf("bank %0d ctx %0d flagged as a carrier", b, c));
          end
        end
      end
    end
  end

  // Egress of both demux ports. Each word leaves AMP_DMX_LATENCY cycles after its carrier word,
  // and only for a sub-tributary of that carrier in the ODU4 bank of that word.
  longint cm_reported[PORTS][CONTEXTS];
  longint words_delivered[PORTS][CONTEXTS];
  localparam int unsigned HISTORY = 16;
  bit fed_valid[PORTS][HISTORY];
  int fed_ctx[PORTS][HISTORY];
  bit fed_bank[PORTS][HISTORY];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      fed_valid[p][cycle%HISTORY] = gdm_amp_valid[p];
      fed_ctx[p][cycle%HISTORY]   = int'(gdm_amp_word[p].ctx);
      fed_bank[p][cycle%HISTORY]  = gdm_amp_bank[p];
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (amp_egr_valid[p]) begin
          int at;
          int ctx;
          at  = int'((cycle + HISTORY - AMP_DMX_LATENCY) % HISTORY);
          ctx = int'(amp_egr_word[p].ctx);
          if (!fed_valid[p][at]) begin
            fail_check($sformatf("port %0d: ctx %0d emitted without a carrier word", p, ctx));
          end else if (!sub_of(fed_bank[p][at], ctx, fed_ctx[p][at])) begin
            old_role_egress[p][ctx]++;
            fail_check($sformatf("port %0d: ctx %0d emitted by carrier %0d, not its parent in bank %0d",
                                 p, ctx, fed_ctx[p][at], fed_bank[p][at]));
          end
          words_delivered[p][amp_egr_word[p].ctx]++;
          check_stream(1 + p, int'(amp_egr_word[p].ctx), amp_egr_word[p].data,
                       int'(amp_egr_word[p].sof));
        end
        if (amp_pace_cm_valid[p]) begin
          cm_reported[p][amp_pace_cm[p].ctx] += longint'(amp_pace_cm[p].cm);
        end
      end
    end
  end

  // A Cm is reported only for a sub-tributary of the ODU4 bank of the multiframe that ended at
  // the tick, and only a sub-tributary of the port's ODU4 bank fails with its carrier
  bit port_bank_q[PORTS][3];  // ODU4 bank of each port in the last three cycles
  bit report_bank[PORTS];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (gdm_amp_mf_tick[p]) report_bank[p] = port_bank_q[p][0];
        if (amp_pace_cm_valid[p] && !desc[report_bank[p]][amp_pace_cm[p].ctx].sub) begin
          fail_check($sformatf("port %0d: Cm of ctx %0d, not a sub-tributary in bank %0d", p,
                               amp_pace_cm[p].ctx, report_bank[p]));
        end
        for (int c = 0; c < CONTEXTS; c++) begin
          if (amp_ctx_sf[p][c] && port_bank_q[p][1] == port_bank_q[p][2]
              && !(desc[port_bank_q[p][1]][c].enable && desc[port_bank_q[p][1]][c].sub)) begin
            fail_check($sformatf("port %0d: ctx %0d failed, not a sub-tributary in bank %0d", p, c,
                                 port_bank_q[p][1]));
          end
        end
        port_bank_q[p][2] = port_bank_q[p][1];
        port_bank_q[p][1] = port_bank_q[p][0];
        port_bank_q[p][0] = gdm_amp_bank[p];
      end
    end
  end

  // Pacer ticks and Cm bursts of the demapper
  always @(posedge clk) begin
    if (rst_n) begin
      gdm_amp_mf_tick <= (cycle % 20000 == 0) ? 2'b11 : 2'b00;
      gdm_amp_cm_busy <= {2{(cycle % 20000) > 10 && (cycle % 20000) < 40}};
    end
  end

  // TABLE WRITES
  task automatic write_ctx(input int bank, input int ctx);
    @(posedge clk);
    csr_tbl_wr_valid <= 1'b1;
    csr_tbl_wr <= '0;
    csr_tbl_wr.bank <= 1'(bank);
    csr_tbl_wr.is_ctx <= 1'b1;
    csr_tbl_wr.index <= CTX_W'(ctx);
    csr_tbl_wr.cfg.enable <= desc[bank][ctx].enable;
    csr_tbl_wr.cfg.kind <= desc[bank][ctx].kind;
    csr_tbl_wr.cfg.sub <= desc[bank][ctx].sub;
    csr_tbl_wr.cfg.parent <= CTX_W'(desc[bank][ctx].parent);
    csr_tbl_wr.cfg.carrier_slots <= desc[bank][ctx].slots;
    if (desc[bank][ctx].sub) begin
      csr_tbl_wr.cfg.slot_count <= SLOT_W'($countones(desc[bank][ctx].slots));
      csr_tbl_wr.cfg.first_slot <= SLOT_W'(first_slot(desc[bank][ctx].slots));
    end else begin
      csr_tbl_wr.cfg.slot_count <= SLOT_W'(desc[bank][ctx].count);
      csr_tbl_wr.cfg.first_slot <= SLOT_W'(desc[bank][ctx].first);
    end
    csr_tbl_wr.cfg.cm_nominal <= 32'(desc[bank][ctx].cm);
    @(posedge clk);
    csr_tbl_wr_valid <= 1'b0;
  endtask

  task automatic write_slot(input int bank, input int slot);
    @(posedge clk);
    csr_tbl_wr_valid <= 1'b1;
    csr_tbl_wr <= '0;
    csr_tbl_wr.bank <= 1'(bank);
    csr_tbl_wr.is_ctx <= 1'b0;
    csr_tbl_wr.index <= CTX_W'(slot);
    csr_tbl_wr.slot.valid <= (odu4_slot[bank][slot] >= 0);
    csr_tbl_wr.slot.ctx <= CTX_W'((odu4_slot[bank][slot] >= 0) ? odu4_slot[bank][slot] : 0);
    @(posedge clk);
    csr_tbl_wr_valid <= 1'b0;
  endtask

  // Gives a direct context the ODU4 slots first to last, with the given ones left out
  task automatic place_odu4(input int bank, input int ctx, input int first, input int last,
                            input int skip_first = -1, input int skip_last = -2);
    int count;
    count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      if (odu4_slot[bank][s] == ctx) odu4_slot[bank][s] = -1;
      if (s >= first && s <= last && !(s >= skip_first && s <= skip_last)) begin
        odu4_slot[bank][s] = ctx;
        count++;
      end
    end
    desc[bank][ctx].first = first;
    desc[bank][ctx].count = count;
  endtask

  task automatic write_slots(input int bank);
    for (int s = 0; s < SLOTS; s++) write_slot(bank, s);
  endtask

  task automatic set_carrier(input int bank, input int ctx, input am_odu_kind_e kind);
    desc[bank][ctx] = '{enable: 1, sub: 0, kind: kind, parent: 0, slots: 0, default: 0};
  endtask

  task automatic set_sub(input int bank, input int ctx, input int parent, input am_odu_kind_e kind,
                         input logic [15:0] slots);
    desc[bank][ctx] = '{enable: 1, sub: 1, kind: kind, parent: parent, slots: slots, default: 0};
  endtask

  // Client rate from the words it needs per carrier multiframe at the carrier's request rate
  task automatic start_client(input int ctx, input int parent, input real need, input real ppm);
    int slots;
    slots = (desc[gmx_tx_bank][parent].kind == ODU3) ? 16 : 4;
    client_rate[ctx] = carrier_rate[parent] * need / real'(ODU_WORDS * slots) * (1.0 + ppm * 1e-6);
    client_on[ctx] = 1'b1;
  endtask

  task automatic load_both_banks();
    for (int b = 0; b < 2; b++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (desc[b][c].enable) write_ctx(b, c);
      end
    end
  endtask

  task automatic run_frames(input int car, input int frames);
    int target;
    target = car_frames[car] + frames;
    while (car_frames[car] < target) @(posedge clk);
  endtask

  // SCENARIOS
  real ppm_spread;

  // A sub-tributary entry in both banks whose parent or slot is wrong, with a client writing
  localparam int unsigned FAULT_SUB = 30;

  task automatic add_faulty(input int parent, input am_odu_kind_e kind, input logic [15:0] slots);
    for (int b = 0; b < 2; b++) begin
      desc[b][FAULT_SUB] = '{enable: 1, sub: 1, kind: kind, parent: parent, slots: slots, default: 0};
    end
    faulty[FAULT_SUB] = 1'b1;
    touched[FAULT_SUB] = 1'b1;
    client_rate[FAULT_SUB] = 0.01;
    client_on[FAULT_SUB] = 1'b1;
  endtask

  task automatic setup_odu3_odu1(input bit with_odu2_carrier, input int subs);
    set_carrier(0, 0, ODU3);
    for (int s = 0; s < subs; s++) begin
      set_sub(0, 1 + s, 0, ODU1, 16'(1) << s);
    end
    if (with_odu2_carrier) begin
      set_carrier(0, 20, ODU2);
      for (int s = 0; s < 4; s++) set_sub(0, 21 + s, 20, ODU1, 16'(1) << s);
    end
    desc[1] = desc[0];
    load_both_banks();
    repeat (200) @(posedge clk);
    carrier_rate[0] = 0.6;
    if (with_odu2_carrier) carrier_rate[20] = 0.6 * 3662.65 / 14712.68;
    for (int s = 0; s < subs; s++) begin
      start_client(1 + s, 0, 473.98, -ppm_spread + 2.0 * ppm_spread * real'(s) / 15.0);
    end
    if (with_odu2_carrier) begin
      for (int s = 0; s < 4; s++) begin
        start_client(21 + s, 20, 475.99, ppm_spread - 2.0 * ppm_spread * real'(s) / 3.0);
      end
    end
  endtask

  task automatic setup_odu3_mixed();
    set_carrier(0, 0, ODU3);
    set_sub(0, 1, 0, ODU2, 16'h00F0);
    for (int s = 0; s < 12; s++) begin
      int slot;
      slot = (s < 4) ? s : s + 4;
      set_sub(0, 2 + s, 0, ODU1, 16'(1) << slot);
    end
    desc[1] = desc[0];
    load_both_banks();
    repeat (200) @(posedge clk);
    carrier_rate[0] = 0.7;
    start_client(1, 0, 1903.93, ppm_spread);
    for (int s = 0; s < 12; s++) begin
      start_client(2 + s, 0, 473.98, -ppm_spread + 2.0 * ppm_spread * real'(s) / 11.0);
    end
  endtask

  // Remove ctx 5, move ctx 6 from carrier slot 5 to 15 and add ctx 17 on slot 4
  task automatic reslot();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][5].enable = 1'b0;
    desc[idle][6].slots = 16'h8000;
    set_sub(idle, 17, 0, ODU1, 16'h0010);
    write_ctx(idle, 5);
    write_ctx(idle, 6);
    write_ctx(idle, 17);
    touched[5] = 1'b1;
    flush_at_flip[6] = 1'b1;
    touched[6] = 1'b1;
    repeat (200) @(posedge clk);
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    wait (car_bank[0] == idle);
    start_client(17, 0, 473.98, 50.0);
    client_on[5] = 1'b0;
  endtask

  // Move ctx 2 between carrier slots 1 and 0, with ctx 1 removed from slot 0 at the first switch.
  // The JC of frames 0 and 1 of the multiframe that announces a switch belongs to the new bank,
  // and ctx 2 runs far below nominal, so its JC is mostly 11 and a JC taken from the wrong bank
  // shows as a stuff word delivered or a data word lost.
  task automatic reslot_low(input int switches);
    start_client(2, 0, 473.98, -1200.0);
    run_frames(0, 16 * 6);
    for (int i = 0; i < switches; i++) begin
      int idle;
      idle = 1 - int'(gmx_tx_bank);
      desc[idle][1].enable = 1'b0;
      desc[idle][2].slots = (i % 2 == 0) ? 16'h0001 : 16'h0002;
      write_ctx(idle, 1);
      write_ctx(idle, 2);
      touched[1] = 1'b1;
      flush_at_flip[2] = 1'b1;
      touched[2] = 1'b1;
      repeat (200) @(posedge clk);
      gmx_tx_bank <= 1'(idle);
      @(posedge clk);
      wait (car_bank[0] == idle);
      client_on[1] = 1'b0;
      run_frames(0, 16 * 3);
    end
  endtask

  // A new ODU3 carrier with four ODU1 in the idle bank only, then a switch to it
  localparam int unsigned NEW_CARRIER = 40;

  task automatic add_carrier(input int sub_slot[4]);
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    set_carrier(idle, NEW_CARRIER, ODU3);
    write_ctx(idle, NEW_CARRIER);
    for (int s = 0; s < 4; s++) begin
      set_sub(idle, NEW_CARRIER + 1 + s, NEW_CARRIER, ODU1, 16'(1) << sub_slot[s]);
      write_ctx(idle, NEW_CARRIER + 1 + s);
    end

    // The entry is taken and its first words are decided while the old bank is in force
    repeat (400) @(posedge clk);
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    carrier_rate[NEW_CARRIER] = 0.1;

    // The clients write once the carrier has taken the new bank, as after a re-slot
    wait (car_bank[NEW_CARRIER] == idle);
    for (int s = 0; s < 4; s++) start_client(NEW_CARRIER + 1 + s, NEW_CARRIER, 473.98, 20.0);
  endtask

  // A new ODU1 on carrier slot 15 whose first words arrive as one burst after its last data
  // position of a carrier multiframe, while it still waits as ODU-AIS. Its next positions are the
  // two fixed stuff words and NJO, so the burst lifts the fill past the target before them. The
  // line must carry it from word 0, the frame start that the client wrote first.
  localparam int unsigned START_CTX = 16;

  task automatic start_burst();
    localparam int BURST = 30;  // above the target of 18 words, inside the page share of 36
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    set_sub(idle, START_CTX, 0, ODU1, 16'h8000);
    write_ctx(idle, START_CTX);
    repeat (200) @(posedge clk);
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    wait (car_bank[0] == idle);

    // Frame 15 has just been checked, so the mux is deciding the first words of frame 0
    do @(negedge clk); while (!(car_last_mfas[0] % 16 == 15 && car_k[0] < 2));
    for (int k = 0; k < BURST; k++) begin
      fifo_data[START_CTX].push_back(client_word(START_CTX, client_seq[START_CTX]));
      client_seq[START_CTX]++;
    end
    start_client(START_CTX, 0, 473.98, 0.0);
    $display("RESULT ctx %0d: %0d words written at cycle %0d, carrier word %0d of frame 0",
             START_CTX, BURST, cycle, car_k[0]);
    run_frames(0, 16 * 4);
    $display("RESULT ctx %0d first carried at sequence %0d", START_CTX, line_first_seq[START_CTX]);
    if (line_first_seq[START_CTX] < 0) begin
      fail_check($sformatf("ctx %0d never carried data", START_CTX));
    end else if (line_first_seq[START_CTX] != 0) begin
      fail_check(
          $sformatf(
          "ctx %0d: words 0 to %0d never reached the line", START_CTX, line_first_seq[START_CTX] - 1
          ));
    end
  endtask

  // Three new sub-tributaries whose clients start at the ODU4 switch, one of each kind. Their
  // carriers take the new bank one or two carrier multiframes later, and the words sent until
  // then must be dropped, so that each one starts near its target fill, from a frame start, and
  // carries every later word.
  localparam int unsigned SWITCH_ODU2 = 17;
  localparam int unsigned SWITCH_ODU1 = 16;
  localparam int unsigned SWITCH_IN_ODU2 = 24;

  task automatic setup_switch_start();
    set_carrier(0, 0, ODU3);
    for (int s = 0; s < 8; s++) set_sub(0, 1 + s, 0, ODU1, 16'(1) << s);
    set_carrier(0, 20, ODU2);
    for (int s = 0; s < 3; s++) set_sub(0, 21 + s, 20, ODU1, 16'(1) << s);
    desc[1] = desc[0];
    load_both_banks();
    repeat (200) @(posedge clk);
    carrier_rate[0] = 0.6;
    carrier_rate[20] = 0.6 * 3662.65 / 14712.68;
    for (int s = 0; s < 8; s++) start_client(1 + s, 0, 473.98, -ppm_spread + 25.0 * real'(s));
    for (int s = 0; s < 3; s++) start_client(21 + s, 20, 475.99, ppm_spread - 100.0 * real'(s));
  endtask

  task automatic switch_start();
    int idle;
    int subs[3];
    idle = 1 - int'(gmx_tx_bank);
    subs = '{SWITCH_ODU2, SWITCH_ODU1, SWITCH_IN_ODU2};
    set_sub(idle, SWITCH_ODU2, 0, ODU2, 16'h0F00);
    set_sub(idle, SWITCH_ODU1, 0, ODU1, 16'h1000);
    set_sub(idle, SWITCH_IN_ODU2, 20, ODU1, 16'h0008);
    foreach (subs[i]) write_ctx(idle, subs[i]);
    repeat (200) @(posedge clk);
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    start_client(SWITCH_ODU2, 0, 1903.93, 50.0);
    start_client(SWITCH_ODU1, 0, 473.98, 50.0);
    start_client(SWITCH_IN_ODU2, 20, 475.99, 50.0);
    $display("RESULT clients of ctx %0d, %0d and %0d start at the switch, cycle %0d", SWITCH_ODU2,
             SWITCH_ODU1, SWITCH_IN_ODU2, cycle);

    // The live table is copied into the old bank once both carriers have taken it
    wait (car_bank[0] == idle && car_bank[20] == idle);
    desc[1-idle] = desc[idle];
    foreach (subs[i]) write_ctx(1 - idle, subs[i]);
    run_frames(0, 16 * 8);
    foreach (subs[i]) begin
      int c;
      c = subs[i];
      $display("RESULT ctx %0d: %0d words dropped, first on the line %0d, fill max %0d of %0d", c,
               client_dropped[c], line_first_seq[c], fill_max[c], page_share(c));
      if (client_dropped[c] == 0) fail_check($sformatf("ctx %0d: no word dropped", c));
      if (line_first_seq[c] < 0) fail_check($sformatf("ctx %0d never carried data", c));
      if (fill_max[c] > page_share(c)) begin
        fail_check($sformatf("ctx %0d: fill %0d beyond its own pages", c, fill_max[c]));
      end
    end
  endtask

  // An ODU2 on carrier slots 4 to 7 of the ODU3, whose words come four in a row, and ODU1 on
  // every fourth word of the ODU2 carrier. The mapper takes each carrier in runs as long as its
  // ODU4 slots, 31 and 8.
  localparam int unsigned DRAIN_ODU2 = 1;
  localparam int unsigned DRAIN_ODU1 = 21;

  task automatic setup_drain();
    set_carrier(0, 0, ODU3);
    set_sub(0, DRAIN_ODU2, 0, ODU2, 16'h00F0);
    for (int s = 0; s < 12; s++) set_sub(0, 2 + s, 0, ODU1, 16'(1) << ((s < 4) ? s : s + 4));
    set_carrier(0, 20, ODU2);
    for (int s = 0; s < 4; s++) set_sub(0, 21 + s, 20, ODU1, 16'(1) << s);
    desc[1] = desc[0];
    load_both_banks();
    burst = 1'b1;
    burst_run[20] = 8;
    repeat (200) @(posedge clk);
    carrier_rate[0] = 0.7;
    carrier_rate[20] = 0.7 * 3662.65 / 14712.68;
    start_client(DRAIN_ODU2, 0, 1903.93, ppm_spread);
    for (int s = 0; s < 12; s++) begin
      start_client(2 + s, 0, 473.98, -ppm_spread + 2.0 * ppm_spread * real'(s) / 11.0);
    end
    for (int s = 0; s < 4; s++) begin
      start_client(21 + s, 20, 475.99, ppm_spread - 2.0 * ppm_spread * real'(s) / 3.0);
    end
  endtask

  // Two clients stop while their carriers run on. Each data position then carries the next word
  // in the buffer, and an all-ones word only once the buffer has no word left for it.
  task automatic drain();
    int subs[2];
    subs = '{DRAIN_ODU2, DRAIN_ODU1};
    foreach (subs[i]) begin
      client_on[subs[i]] = 1'b0;
      touched[subs[i]] = 1'b1;
      stopped[subs[i]] = 1'b1;
      ones_seen[0][subs[i]] = 0;
    end
    run_frames(0, 16 * 2);
    foreach (subs[i]) begin
      int c;
      c = subs[i];
      $display("RESULT ctx %0d: last word written %0d, next on the line %0d, %0d fill words", c,
               client_seq[c] - 1, next_seq[0][c], ones_seen[0][c]);
      if (next_seq[0][c] != client_seq[c]) begin
        fail_check($sformatf("ctx %0d: line stops at word %0d of %0d written", c, next_seq[0][c],
                             client_seq[c]));
      end
      if (ones_seen[0][c] == 0) fail_check($sformatf("ctx %0d: buffer never ran empty", c));
    end
  endtask

  // CONTEXTS THAT LEAVE THEIR CARRIER
  // The ODU4 flips just after the ODU3's multiframe start, so the ODU3 keeps the old bank for
  // nearly two more carrier multiframes. Each moved context takes a new ring at the flip. Its old
  // carrier must read nothing from that ring, and no demux may emit its words from a carrier
  // that does not hold it in the ODU4 bank of the carrier word.
  task automatic flip_after_mf_start(input int idle);
    repeat (200) @(posedge clk);
    do @(negedge clk); while (!(car_last_mfas[0] % 16 == 15 && car_k[0] < 2));
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    $display("RESULT switch to bank %0d at cycle %0d, ODU3 word %0d of frame 0", idle, cycle,
             car_k[0]);
  endtask

  task automatic check_moved(input int c, input bit new_carrier);
    $display("RESULT ctx %0d: new ring from word %0d, line at %0d, egress at %0d and %0d", c,
             renew_seq[c], next_seq[0][c], next_seq[1][c], next_seq[2][c]);
    $display("RESULT ctx %0d: %0d old carrier reads, %0d and %0d old role egress words", c,
             old_carrier_reads[c], old_role_egress[0][c], old_role_egress[1][c]);
    if (!renewed[c]) fail_check($sformatf("ctx %0d: no new ring", c));

    // A context that joins a carrier starts as a new one, from a frame start with no fill word
    if (new_carrier) begin
      $display("RESULT ctx %0d: new role from word %0d on the line, %0d and %0d on egress", c,
               renew_first[0][c], renew_first[1][c], renew_first[2][c]);
      for (int p = 0; p <= PORTS; p++) begin
        if (renew_ones[p][c] != 0) begin
          fail_check($sformatf("ctx %0d: %0d all-ones words at point %0d after its new start", c,
                               renew_ones[p][c], p));
        end
      end
    end
    if (next_seq[0][c] <= renew_seq[c] + ODU_WORDS) begin
      fail_check($sformatf("ctx %0d: new role never carried a whole frame on the line", c));
    end
    for (int p = 1; p <= PORTS; p++) begin
      if (new_carrier && next_seq[p][c] <= renew_seq[c] + ODU_WORDS) begin
        fail_check($sformatf("ctx %0d: new role never delivered a whole frame on port %0d", c,
                             p - 1));
      end
      if (!new_carrier && next_seq[p][c] >= renew_seq[c]) begin
        fail_check($sformatf("ctx %0d: word of its new ring on port %0d", c, p - 1));
      end
    end
  endtask

  // An ODU1 of the ODU3 becomes a direct ODU1, read by the mapper once its new ring holds a few
  // words, at a rate just below its client's
  localparam int unsigned MOVE_DIRECT = 3;

  task automatic move_direct();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][MOVE_DIRECT] = '{enable: 1, sub: 0, kind: ODU1, parent: 0, slots: 0, default: 0};
    write_ctx(idle, MOVE_DIRECT);
    flush_at_flip[MOVE_DIRECT] = 1'b1;
    touched[MOVE_DIRECT] = 1'b1;
    flip_after_mf_start(idle);
    fork
      begin
        while (fifo_data[MOVE_DIRECT].size() < 30) @(posedge clk);
        direct_on[MOVE_DIRECT] = 1'b1;
        carrier_rate[MOVE_DIRECT] = client_rate[MOVE_DIRECT] * 0.998;
      end
    join_none

    // The ODU3 is lost on port 1 while it still holds the old bank there, which must not fail
    // the context that left it
    run_frames(0, 16);
    for (int c = 1; c <= 16; c++) begin
      if (c == MOVE_DIRECT) continue;
      resync[2][c]   = 1'b1;
      tolerant[2][c] = 1'b1;
    end
    fault_ctx  = 0;
    fault_mode = FAULT_LOSS;
    run_frames(0, 6);
    $display("RESULT ODU3 lost on port 1 at bank %0d in force there, cycle %0d",
             amp_csr_carrier[0].rx[1].bank, cycle);
    fault_mode = FAULT_NONE;
    repeat (20) @(posedge clk);
    for (int c = 1; c <= 16; c++) tolerant[2][c] = 1'b0;
    run_frames(0, 16 * 6);
    check_moved(MOVE_DIRECT, 1'b0);
  endtask

  // The ODU1 on carrier slot 3 of the ODU2 and the one on carrier slot 14 of the ODU3 change
  // carriers, to the free slot 15 of the ODU3 and to the slot that the first one leaves. Each
  // new carrier waits as its old one did, so whichever takes the bank first, the other still
  // holds the context that it gains.
  localparam int unsigned MOVE_TO_ODU3 = 24;
  localparam int unsigned MOVE_TO_ODU2 = 15;

  task automatic move_carrier();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    set_sub(idle, MOVE_TO_ODU3, 0, ODU1, 16'h8000);
    set_sub(idle, MOVE_TO_ODU2, 20, ODU1, 16'h0008);
    write_ctx(idle, MOVE_TO_ODU3);
    write_ctx(idle, MOVE_TO_ODU2);
    foreach (flush_at_flip[c]) begin
      if (c == MOVE_TO_ODU3 || c == MOVE_TO_ODU2) begin
        flush_at_flip[c] = 1'b1;
        touched[c] = 1'b1;
      end
    end
    flip_after_mf_start(idle);
    wait (car_bank[0] == idle && car_bank[20] == idle);
    $display("RESULT both carriers in bank %0d at cycle %0d", idle, cycle);
    run_frames(0, 16 * 6);
    check_moved(MOVE_TO_ODU3, 1'b1);
    check_moved(MOVE_TO_ODU2, 1'b1);
  endtask

  // CONTEXTS RESTARTED BY THEIR CARRIER
  // A sub-tributary that keeps its parent but is not carried unchanged is flushed in both buffers
  // at the flip. Its old carrier frame carries zeros at its slots until the carrier takes the new
  // bank, and it then starts as a new sub-tributary: ODU-AIS, then data from a frame start.
  localparam real RATE_ODU3 = 0.4;
  localparam real RATE_ODU2 = RATE_ODU3 * 3662.65 / 14712.68;
  localparam int CM_ODU3 = 32'h3978AE14;
  localparam int CM_ODU2 = 32'h0E4EA666;

  task automatic expect_restart(input int c);
    flush_at_flip[c] = 1'b1;
    touched[c] = 1'b1;
    restart_check[c] = 1'b1;
    for (int p = 0; p < POINTS; p++) begin
      renew_first[p][c] = -1;
      renew_ones[p][c]  = 0;
    end
  endtask

  task automatic check_restart(input int c);
    int share;
    share = (desc[gmx_tx_bank][desc[gmx_tx_bank][c].parent].kind == ODU2) ? 40
        : ((desc[gmx_tx_bank][c].kind == ODU2) ? 152 : 36);
    check_moved(c, 1'b1);
    $display("RESULT ctx %0d: %0d words dropped, %0d early reads, fill max %0d of %0d since the flip",
             c, client_dropped[c], lag_reads[c], restart_fill_max[c], share);
    if (client_dropped[c] == 0) fail_check($sformatf("ctx %0d: no word dropped", c));
    if (lag_reads[c] != 0) fail_check($sformatf("ctx %0d: read before its new ring had a word", c));
    if (restart_fill_max[c] > share) begin
      fail_check($sformatf("ctx %0d: fill %0d beyond its own pages", c, restart_fill_max[c]));
    end
    if (renew_first[0][c] < 0) fail_check($sformatf("ctx %0d: no data after the restart", c));
    if (sub_mf_words[c].size() <= join_mf[c] + 3) begin
      fail_check($sformatf("ctx %0d: no whole multiframe judged after the restart", c));
    end
    check_mf_range(c, join_mf[c]);
    for (int p = 1; p <= PORTS; p++) begin
      if (renew_first[p][c] != renew_first[0][c]) begin
        fail_check($sformatf("ctx %0d: egress %0d restarts at %0d, the line at %0d", c, p - 1,
                             renew_first[p][c], renew_first[0][c]));
      end
    end
  endtask

  // Flip just after the carrier has started a multiframe, so that it keeps the old bank for
  // almost two more. The carrier's multiframes before the flip can be counted from an MFAS of
  // the given phase modulo 16 instead.
  task automatic flip_after(input int car, input int idle, input int phase = -1);
    int slots;
    repeat (300) @(posedge clk);
    slots = carrier_frames(car, car_bank[car]);
    if (phase >= 0) slots = 16;
    do @(negedge clk);
    while (!(car_last_mfas[car] % slots == (phase >= 0 ? phase : slots) - 1 && car_k[car] < 2));
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    $display("RESULT switch to bank %0d at cycle %0d, carrier %0d word %0d of frame 0", idle,
             cycle, car, car_k[car]);
  endtask

  // An ODU3 on ODU4 slots 0 to 30 and an ODU2 on slots 31 to 38, each with ODU1 on carrier
  // slots 0 to 3, which fit both kinds
  localparam int unsigned KIND_ODU3 = 0;
  localparam int unsigned KIND_ODU2 = 20;

  task automatic setup_carrier_change();
    for (int b = 0; b < 2; b++) begin
      for (int slot = 0; slot < SLOTS; slot++) odu4_slot[b][slot] = -1;
    end
    set_carrier(0, KIND_ODU3, ODU3);
    desc[0][KIND_ODU3].cm = CM_ODU3;
    place_odu4(0, KIND_ODU3, 0, 30);
    set_carrier(0, KIND_ODU2, ODU2);
    desc[0][KIND_ODU2].cm = CM_ODU2;
    place_odu4(0, KIND_ODU2, 31, 38);
    place_odu4(0, direct_ctx, 79, 79);
    for (int s = 0; s < 4; s++) begin
      set_sub(0, KIND_ODU3 + 1 + s, KIND_ODU3, ODU1, 16'(1) << s);
      set_sub(0, KIND_ODU2 + 1 + s, KIND_ODU2, ODU1, 16'(1) << s);
    end
    desc[1] = desc[0];
    odu4_slot[1] = odu4_slot[0];
    load_both_banks();
    write_slots(0);
    write_slots(1);
    repeat (200) @(posedge clk);
    carrier_rate[KIND_ODU3] = RATE_ODU3;
    carrier_rate[KIND_ODU2] = RATE_ODU2;
    for (int s = 0; s < 4; s++) begin
      start_client(KIND_ODU3 + 1 + s, KIND_ODU3, 473.98, -60.0 + 40.0 * real'(s));
      start_client(KIND_ODU2 + 1 + s, KIND_ODU2, 475.99, 60.0 - 40.0 * real'(s));
    end
  endtask

  // Once the carrier takes the new bank, run and judge the restart of its four sub-tributaries
  task automatic judge_restart(input int car, input int idle, input int frames);
    wait (car_bank[car] == idle);
    $display("RESULT carrier %0d takes the new bank at cycle %0d", car, cycle);
    run_frames(car, frames);
    for (int s = 0; s < 4; s++) check_restart(car + 1 + s);
  endtask

  // The ODU3 becomes an ODU2 on 8 of its slots, and the ODU2's only change is its CM_NOMINAL.
  // The mapper reads each carrier at its new rate from the ODU4 flip.
  task automatic carrier_kind_down();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][KIND_ODU3].kind = ODU2;
    desc[idle][KIND_ODU3].cm = CM_ODU2;
    place_odu4(idle, KIND_ODU3, 0, 7);
    desc[idle][KIND_ODU2].cm = CM_ODU2 + 32'h0000_8000;
    write_ctx(idle, KIND_ODU3);
    write_ctx(idle, KIND_ODU2);
    write_slots(idle);
    for (int s = 0; s < 4; s++) expect_restart(KIND_ODU3 + 1 + s);
    flip_after(KIND_ODU3, idle);
    carrier_rate[KIND_ODU3] = RATE_ODU2;
    judge_restart(KIND_ODU3, idle, 4 * 8);
  endtask

  // The ODU2 becomes an ODU3 on ODU4 slots 31 to 61. The switch lands in the ODU2 multiframe at
  // MFAS 8 modulo 16, or at 12 with mid set, where a carrier that took the bank one multiframe
  // after it announced it would flip at 4. Either way the carrier must wait for an MFAS of 0
  // modulo 16.
  task automatic carrier_kind_up(input bit mid);
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][KIND_ODU2].kind = ODU3;
    desc[idle][KIND_ODU2].cm = CM_ODU3;
    place_odu4(idle, KIND_ODU2, 31, 61);
    write_ctx(idle, KIND_ODU2);
    write_slots(idle);
    for (int s = 0; s < 4; s++) expect_restart(KIND_ODU2 + 1 + s);
    flip_after(KIND_ODU2, idle, mid ? 12 : 8);
    carrier_rate[KIND_ODU2] = RATE_ODU3;
    wait (car_bank[KIND_ODU2] == idle);
    $display("RESULT carrier %0d takes the new bank at cycle %0d, MFAS %0d", KIND_ODU2, cycle,
             car_last_mfas[KIND_ODU2]);
    if (car_widen_mfas[KIND_ODU2] < 0 || car_widen_mfas[KIND_ODU2] % 16 != 0) begin
      fail_check($sformatf("carrier %0d: no ODU3 multiframe start at the change", KIND_ODU2));
    end
    run_frames(KIND_ODU2, 16 * 6);
    for (int s = 0; s < 4; s++) check_restart(KIND_ODU2 + 1 + s);
  endtask

  // The ODU3 moves to ODU4 slots 0 and 40 to 69. Its FIRST_SLOT and SLOT_COUNT stay, so only
  // the slot table tells the move.
  task automatic carrier_slots();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    place_odu4(idle, KIND_ODU3, 0, 69, 1, 39);
    write_slots(idle);
    for (int s = 0; s < 4; s++) expect_restart(KIND_ODU3 + 1 + s);
    flip_after(KIND_ODU3, idle);
    judge_restart(KIND_ODU3, idle, 16 * 6);
  endtask

  // Only the PARENT field of the ODU3 changes, to the direct ODU0. The ODU3 stays direct with SUB
  // clear, so the field means nothing for it, but the buffers flush its ODU1 on it.
  task automatic parent_field();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][KIND_ODU3].parent = direct_ctx;
    write_ctx(idle, KIND_ODU3);
    for (int s = 0; s < 4; s++) begin
      expect_restart(KIND_ODU3 + 1 + s);
      if (unchanged_sub(KIND_ODU3 + 1 + s, KIND_ODU3)) begin
        fail_check($sformatf("ctx %0d: the line model carries it unchanged", KIND_ODU3 + 1 + s));
      end
    end
    flip_after(KIND_ODU3, idle);
    judge_restart(KIND_ODU3, idle, 16 * 6);
  endtask

  // ctx 6 moves from carrier slot 5 to 15 of the ODU3, and ctx 21 and 22 of the ODU2 swap
  // carrier slots 0 and 1, all three while they carry data
  task automatic reslot_restart();
    int idle;
    int subs[3];
    idle = 1 - int'(gmx_tx_bank);
    subs = '{6, 21, 22};
    desc[idle][6].slots  = 16'h8000;
    desc[idle][21].slots = 16'h0002;
    desc[idle][22].slots = 16'h0001;
    foreach (subs[i]) begin
      write_ctx(idle, subs[i]);
      expect_restart(subs[i]);
    end
    flip_after(0, idle);
    wait (car_bank[0] == idle && car_bank[20] == idle);
    $display("RESULT both carriers in bank %0d at cycle %0d", idle, cycle);
    run_frames(0, 16 * 6);
    foreach (subs[i]) check_restart(subs[i]);
  endtask

  // A fault on carrier 0 at port 1 only, optionally with a table switch inside it
  task automatic port1_fault(input fault_e mode, input bit with_switch);
    for (int c = 1; c <= 16; c++) begin
      resync[2][c]   = 1'b1;
      tolerant[2][c] = 1'b1;
    end
    fault_ctx  = 0;
    fault_mode = mode;
    run_frames(0, 6);
    for (int c = 0; c < CONTEXTS; c++) begin
      bit expect_fail;
      expect_fail = desc[gmx_tx_bank][c].enable && desc[gmx_tx_bank][c].sub
          && desc[gmx_tx_bank][c].parent == 0;
      if (amp_ctx_sf[1][c] != expect_fail) begin
        fail_check($sformatf("port 1 ctx %0d failure %0d during the fault", c, amp_ctx_sf[1][c]));
      end
      if (amp_ctx_sf[0][c]) fail_check($sformatf("port 0 ctx %0d failed", c));
    end
    if (with_switch) reslot();
    run_frames(0, 16 * 2);
    fault_mode = FAULT_NONE;
    repeat (20) @(posedge clk);
    for (int c = 1; c <= 17; c++) tolerant[2][c] = 1'b0;
    run_frames(0, 16 * 3);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (amp_ctx_sf[1][c] && !touched[c]) begin
        fail_check($sformatf("port 1 ctx %0d still failed after recovery", c));
      end
    end
    run_frames(0, 16 * 4);
    for (int c = 1; c <= 17; c++) begin
      if (client_on[c] && !touched[c] && !started[2][c]) begin
        fail_check($sformatf("port 1 ctx %0d never resumed", c));
      end
    end
  endtask

  // The demux reports at most the words it delivered
  task automatic check_cm_reports();
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!desc[0][c].sub || !client_on[c] || touched[c]) continue;
        if (cm_reported[p][c] == 0 || cm_reported[p][c] > words_delivered[p][c]) begin
          fail_check($sformatf(
                     "port %0d ctx %0d: %0d words reported, %0d delivered",
                     p,
                     c,
                     cm_reported[p][c],
                     words_delivered[p][c]
                     ));
        end
      end
    end
  endtask

  // Words of the sub-tributary's own pages
  function automatic int page_share(input int c);
    if (desc[0][desc[0][c].parent].kind == ODU2) return 40;
    return (desc[0][c].kind == ODU2) ? 152 : 36;
  endfunction

  // A CONTEXT THAT LEAVES ITS CARRIER
  // From the ODU4 flip the context's ring is the one of its new role, and from the flip of each
  // port's bank it is delivered in that role only. The old carrier still has it in its own bank
  // in force for one or two carrier multiframes, and nothing of it may go through that carrier.
  localparam int unsigned LEAVER = 5;  // ODU1 on carrier slot 4 of carrier 0
  localparam int unsigned MOVER = 24;  // ODU1 on carrier slot 3 of carrier 20
  localparam int unsigned FLIP_MARGIN = 100;  // carrier words decided before the flip
  int leave_ctx = -1;
  int leave_carrier = -1;
  longint leave_cycle;
  int leave_reads = 0;
  int leave_overlap = -1;  // the new carrier, whose bank in force is watched
  int leave_overlap_reads = 0;
  int leave_bank;
  int leave_words[PORTS];
  bit leave_cm_check = 1'b0;
  int leave_cms[PORTS];
  longint leave_cm_words[PORTS];

  always @(posedge clk) begin
    if (rst_n && leave_ctx >= 0 && cycle > leave_cycle + FLIP_MARGIN) begin
      if (amp_tbuf_rd_valid && int'(amp_tbuf_rd_ctx) == leave_ctx && gmx_amp_rd_valid
          && int'(gmx_amp_rd.ctx) == leave_carrier) begin
        if (leave_reads == 0) begin
          $display("RESULT cycle %0d: first read of ctx %0d by carrier %0d after the flip", cycle,
                   leave_ctx, leave_carrier);
        end
        leave_reads++;
        if (leave_overlap >= 0 && car_bank[leave_overlap] == leave_bank) leave_overlap_reads++;
      end
      if (u_dut.g_port[0].u_dmx.emit && int'(u_dut.g_port[0].u_dmx.x4_sub_q) == leave_ctx
          && int'(u_dut.g_port[0].u_dmx.x4_q.ctx) == leave_carrier) begin
        if (leave_words[0] == 0) begin
          $display("RESULT cycle %0d: first word of ctx %0d emitted by carrier %0d after the flip",
                   cycle, leave_ctx, leave_carrier);
        end
        leave_words[0]++;
      end
      if (u_dut.g_port[1].u_dmx.emit && int'(u_dut.g_port[1].u_dmx.x4_sub_q) == leave_ctx
          && int'(u_dut.g_port[1].u_dmx.x4_q.ctx) == leave_carrier) begin
        leave_words[1]++;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (leave_cm_check && amp_pace_cm_valid[p] && int'(amp_pace_cm[p].ctx) == leave_ctx) begin
          leave_cms[p]++;
          leave_cm_words[p] += longint'(amp_pace_cm[p].cm);
        end
      end
    end
  end

  task automatic leave_switch(input int ctx, input int carrier);
    int idle;
    int slots;
    idle = 1 - int'(gmx_tx_bank);
    write_ctx(idle, ctx);
    touched[ctx] = 1'b1;
    unchecked[ctx] = 1'b1;
    repeat (200) @(posedge clk);

    // Flip just after the old carrier has started a multiframe, so that it keeps the old bank
    // for almost two multiframes
    slots = (desc[gmx_tx_bank][carrier].kind == ODU3) ? 16 : 4;
    do @(negedge clk); while (!(car_last_mfas[carrier] % slots == slots - 1 && car_k[carrier] >= 10));
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);

    // The buffer model keeps the words of the old ring, so that no read decided before the flip
    // meets an empty buffer. They count like the new ring's words.
    leave_ctx = ctx;
    leave_carrier = carrier;
    leave_cycle = cycle;
    leave_bank = idle;
    $display("RESULT ctx %0d leaves carrier %0d at the flip, cycle %0d", ctx, carrier, cycle);
    if (leave_overlap >= 0) begin
      wait (car_bank[leave_overlap] == idle);
      $display("RESULT carrier %0d takes the new bank at cycle %0d", leave_overlap, cycle);
    end
    wait (car_bank[carrier] == idle);
    $display("RESULT carrier %0d takes the new bank at cycle %0d", carrier, cycle);
  endtask

  function automatic bit demux_in_bank(input int carrier, input int bank);
    for (int p = 0; p < PORTS; p++) begin
      if (!amp_csr_carrier[carrier].rx[p].locked || int'(amp_csr_carrier[carrier].rx[p].bank) != bank)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  // ctx 5 becomes a direct ODU1. The mapper would read it by GMP and the demapper would report its
  // Cm, so the AMP unit must neither read it, nor emit it, nor report a Cm or a failure for it.
  task automatic made_direct();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][LEAVER] = '{enable: 1, sub: 0, kind: ODU1, parent: 0, slots: 0, default: 0};
    leave_switch(LEAVER, 0);
    client_on[LEAVER] = 1'b0;
    wait (demux_in_bank(0, idle));

    // The first report after the demux flip may still count words delivered as a sub
    do @(posedge clk); while (!gdm_amp_mf_tick[0]);
    repeat (200) @(posedge clk);
    leave_cm_check = 1'b1;
    run_frames(0, 16 * 2);

    // Carrier 0 fails on port 1 while ctx 5 is still a sub in the old bank
    port1_fault(FAULT_LOSS, 1'b0);

    // The live table is copied into the old bank
    desc[1-idle][LEAVER] = desc[idle][LEAVER];
    write_ctx(1 - idle, LEAVER);
    run_frames(0, 16 * 2);
    leave_cm_check = 1'b0;
    $display("RESULT ctx %0d after it became direct: %0d buffer reads by carrier 0,", LEAVER,
             leave_reads);
    $display("RESULT   %0d and %0d words emitted, %0d and %0d Cm reports of %0d and %0d words",
             leave_words[0], leave_words[1], leave_cms[0], leave_cms[1], leave_cm_words[0],
             leave_cm_words[1]);
    if (leave_reads != 0) fail_check($sformatf("ctx %0d: read by its old carrier", LEAVER));
    for (int p = 0; p < PORTS; p++) begin
      if (leave_words[p] != 0) fail_check($sformatf("ctx %0d: emitted on port %0d", LEAVER, p));
      if (leave_cms[p] != 0) fail_check($sformatf("ctx %0d: Cm reported on port %0d", LEAVER, p));
    end
  endtask

  // ctx 24 moves from carrier slot 3 of the ODU2 carrier to carrier slot 15 of the ODU3 carrier
  task automatic moved();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    set_sub(idle, MOVER, 0, ODU1, 16'h8000);
    leave_overlap = 0;
    leave_switch(MOVER, 20);
    wait (car_bank[0] == idle);
    run_frames(0, 16 * 2);
    $display("RESULT ctx %0d after it moved: %0d buffer reads by carrier 20, %0d in the new bank",
             MOVER, leave_reads, leave_overlap_reads);
    $display("RESULT   %0d and %0d words emitted by the demux of carrier 20", leave_words[0],
             leave_words[1]);
    if (leave_reads != 0) fail_check($sformatf("ctx %0d: read by its old carrier", MOVER));
    for (int p = 0; p < PORTS; p++) begin
      if (leave_words[p] != 0) begin
        fail_check($sformatf("ctx %0d: emitted by its old carrier on port %0d", MOVER, p));
      end
    end
  endtask

  // ctx 5 is removed, and a later switch adds it back on the same carrier slot. Its second start
  // follows the start rule of a new sub-tributary. The testbench never raises gmx_amp_idle, as
  // with AIS_IDLE_CYCLES above the time that the context waits for its carrier.
  task automatic readd();
    int idle;
    idle = 1 - int'(gmx_tx_bank);
    desc[idle][LEAVER].enable = 1'b0;
    write_ctx(idle, LEAVER);
    touched[LEAVER] = 1'b1;
    repeat (200) @(posedge clk);
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    client_on[LEAVER] = 1'b0;
    wait (car_bank[0] == idle);
    desc[1-idle][LEAVER] = desc[idle][LEAVER];
    write_ctx(1 - idle, LEAVER);
    run_frames(0, 16 * 2);

    idle = 1 - int'(gmx_tx_bank);
    set_sub(idle, LEAVER, 0, ODU1, 16'h0010);
    write_ctx(idle, LEAVER);
    repeat (200) @(posedge clk);
    for (int p = 0; p < POINTS; p++) begin
      started[p][LEAVER] = 1'b0;
      resync[p][LEAVER] = 1'b0;
      ones_seen[p][LEAVER] = 0;
      egress_first_seq[p][LEAVER] = -1;
    end
    line_first_seq[LEAVER] = -1;
    startup_seq[LEAVER] = -1;
    touched[LEAVER] = 1'b0;
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);
    start_client(LEAVER, 0, 473.98, 50.0);
    run_frames(0, 16 * 8);
    $display("RESULT ctx %0d added again: first on the line %0d, %0d all-ones words after it",
             LEAVER, line_first_seq[LEAVER], ones_seen[0][LEAVER]);
    $display("RESULT ctx %0d: %0d all-ones words at the positions it left", LEAVER,
             left_ones[LEAVER]);
    if (line_first_seq[LEAVER] < 0) fail_check($sformatf("ctx %0d never carried data", LEAVER));
  endtask

  // AN ODU2 CARRIER THAT BECOMES AN ODU3
  // Both carriers keep their ODU1 on carrier slots 0 to 2, move the one on slot 3 to slot 9 and
  // gain a new ODU1 on slot 6. Carrier 40 runs four frames ahead of carrier 20, so one ODU4 switch
  // meets them at two phases of the ODU3 multiframe. A carrier that changes its kind is not
  // carried unchanged, so the kept and moved ODU1 are flushed at the flip and restart like the
  // new one once their carrier takes the new bank.
  localparam int KIND_CARRIER[2] = '{20, 40};
  localparam real KIND_ODU3_RATE = 0.4;  // carrier words per cycle once an ODU3
  localparam real KIND_ODU2_RATE = KIND_ODU3_RATE * 3662.65 / 14712.68;

  task automatic setup_kind_phase();
    foreach (KIND_CARRIER[i]) begin
      int car;
      car = KIND_CARRIER[i];
      set_carrier(0, car, ODU2);
      for (int s = 0; s < 4; s++) set_sub(0, car + 1 + s, car, ODU1, 16'(1) << s);
    end
    desc[1] = desc[0];
    load_both_banks();
    repeat (200) @(posedge clk);
    for (int i = 1; i >= 0; i--) begin
      int car;
      car = KIND_CARRIER[i];
      carrier_rate[car] = KIND_ODU2_RATE;
      for (int s = 0; s < 4; s++) start_client(car + 1 + s, car, 475.99, 60.0 - 40.0 * real'(s));
      if (i == 1) run_frames(car, 4);
    end
  endtask

  // The ODU4 switches in the last ODU2 multiframe before the one that starts at MFAS mod 16 =
  // phase - 4 of carrier 20, so a carrier that took the bank one multiframe after it announced it
  // would flip at phase on carrier 20 and at phase + 4 on carrier 40
  task automatic kind_phase(input int phase);
    int idle;
    int subs[$];
    int flip_seq[CONTEXTS];  // next word on the line when both carriers have flipped
    idle = 1 - int'(gmx_tx_bank);
    foreach (KIND_CARRIER[i]) begin
      int car;
      car = KIND_CARRIER[i];
      set_carrier(idle, car, ODU3);
      desc[idle][car+4].slots = 16'h0200;
      set_sub(idle, car + 5, car, ODU1, 16'h0040);
      for (int c = car; c <= car + 5; c++) write_ctx(idle, c);
      for (int c = car + 1; c <= car + 4; c++) expect_restart(c);
      for (int c = car + 1; c <= car + 5; c++) subs.push_back(c);
    end
    repeat (200) @(posedge clk);
    do @(negedge clk); while (!(car_last_mfas[20] % 16 == (phase + 10) % 16 && car_k[20] >= 10));
    gmx_tx_bank <= 1'(idle);
    @(posedge clk);

    // The mapper reads each carrier at its ODU3 rate from the ODU4 flip
    foreach (KIND_CARRIER[i]) begin
      int c;
      carrier_rate[KIND_CARRIER[i]] = KIND_ODU3_RATE;
      c = KIND_CARRIER[i] + 5;
      client_rate[c] = KIND_ODU3_RATE * 473.98 / real'(ODU_WORDS * 16) * (1.0 + 30e-6);
      client_on[c] = 1'b1;
    end
    $display("RESULT switch to bank %0d at cycle %0d, MFAS %0d and %0d in progress", idle, cycle,
             (car_last_mfas[20] + 1) % 256, (car_last_mfas[40] + 1) % 256);
    wait (car_bank[20] == idle && car_bank[40] == idle);
    foreach (KIND_CARRIER[i]) begin
      int car;
      car = KIND_CARRIER[i];
      $display("RESULT carrier %0d: ODU3 from MFAS %0d", car, car_widen_mfas[car]);
      if (car_widen_mfas[car] < 0 || car_widen_mfas[car] % 16 != 0) begin
        fail_check($sformatf("carrier %0d: no ODU3 multiframe start at the change", car));
      end
    end
    foreach (subs[i]) flip_seq[subs[i]] = next_seq[0][subs[i]];
    run_frames(20, 16 * 4);

    foreach (subs[i]) begin
      int c;
      c = subs[i];
      $display("RESULT ctx %0d: line at %0d from %0d at the flip, egress %0d and %0d, tap %0d", c,
               next_seq[0][c], flip_seq[c], next_seq[1][c], next_seq[2][c], next_seq[3][c]);
      for (int p = 0; p < POINTS; p++) begin
        if (next_seq[p][c] < flip_seq[c] + 2 * ODU_WORDS) begin
          fail_check($sformatf("ctx %0d: point %0d carried no two frames after the flip", c, p));
        end
      end
    end

    // A restarted ODU1 runs again from a frame start, without a gap or fill word
    foreach (KIND_CARRIER[i]) begin
      for (int c = KIND_CARRIER[i] + 1; c <= KIND_CARRIER[i] + 4; c++) check_restart(c);
    end

    // A new ODU1 waits as ODU-AIS, then runs from a frame start at the line and at both ports
    foreach (KIND_CARRIER[i]) begin
      int c;
      c = KIND_CARRIER[i] + 5;
      $display("RESULT ctx %0d: %0d words dropped, first on the line %0d, on egress %0d and %0d", c,
               client_dropped[c], line_first_seq[c], egress_first_seq[1][c],
               egress_first_seq[2][c]);
      if (line_first_seq[c] < 0) fail_check($sformatf("ctx %0d never carried data", c));
      for (int p = 1; p <= PORTS; p++) begin
        if (egress_first_seq[p][c] != line_first_seq[c]) begin
          fail_check($sformatf("ctx %0d: egress %0d starts at %0d, the line at %0d", c, p - 1,
                               egress_first_seq[p][c], line_first_seq[c]));
        end
      end
      for (int p = 0; p <= PORTS; p++) begin
        if (ones_seen[p][c] != 0) begin
          fail_check($sformatf("ctx %0d: %0d all-ones words at point %0d after its start", c,
                               ones_seen[p][c], p));
        end
      end
    end
  endtask

  // RESULTS
  task automatic report_and_finish();
    int total;
    int line_words;
    int egress_words;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!desc[0][c].sub && !desc[1][c].sub) continue;
      if (!client_on[c] || faulty[c]) continue;
      $write("RESULT ctx %0d: line %0d words, egress %0d and %0d, tap %0d,", c, words_seen[0][c],
             words_seen[1][c], words_seen[2][c], words_seen[3][c]);
      $display(" errors %0d %0d %0d %0d, tolerated on port 1 %0d, fill max %0d",
               stream_errors[0][c], stream_errors[1][c], stream_errors[2][c], stream_errors[3][c],
               tolerated[2][c], fill_max[c]);
      if (words_seen[1][c] == 0 && !touched[c]) fail_check($sformatf("ctx %0d never delivered", c));
      if (fill_max[c] > page_share(c) + 64) begin
        fail_check($sformatf("ctx %0d: fill %0d beyond its pages and pool cap", c, fill_max[c]));
      end
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      if (car_frames[c] > 0) begin
        $display("RESULT carrier %0d: %0d frames, JC 00 %0d, 01 %0d, 11 %0d", c, car_frames[c],
                 jc_count[c][0], jc_count[c][1], jc_count[c][3]);
      end
    end
    if (direct_ctx >= 0) $display("RESULT direct reads checked %0d", direct_checked);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!miss_on[c]) continue;
      $display("RESULT ctx %0d: %0d reads missed, %0d all-ones words on the line, %0d at the tap",
               c, misses_injected[c], ones_seen[0][c], ones_seen[3][c]);
      if (misses_injected[c] == 0) fail_check($sformatf("ctx %0d: no read missed", c));
      if (ones_seen[0][c] != misses_injected[c]) begin
        fail_check($sformatf(
                   "ctx %0d: %0d misses but %0d fill words", c, misses_injected[c], ones_seen[0][c]
                   ));
      end
      if (ones_seen[3][c] != 0) fail_check($sformatf("ctx %0d: fill word shown to the tap", c));
    end
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  endtask

  // Every sub-tributary that carries data in its carrier's first multiframe in force reaches both
  // egress ports from the first LO frame start at or after its first word of that multiframe
  task automatic check_startup();
    for (int c = 0; c < CONTEXTS; c++) begin
      int expected;
      if (startup_seq[c] < 0) continue;
      expected = (startup_seq[c] + ODU_WORDS - 1) / ODU_WORDS * ODU_WORDS;
      for (int p = 1; p <= PORTS; p++) begin
        if (egress_first_seq[p][c] != expected) begin
          fail_check($sformatf("ctx %0d: egress %0d starts at seq %0d, expected %0d", c, p - 1,
                               egress_first_seq[p][c], expected));
        end
      end
      $display("RESULT ctx %0d: start-up egress from seq %0d and %0d, expected %0d", c,
               egress_first_seq[1][c], egress_first_seq[2][c], expected);
    end
  endtask

  // Words of each sub-tributary per multiframe stay within the AMP range. The first multiframes
  // carry AIS until the fill target is reached.
  task automatic check_mf_range(input int c, input int first);
    int low;
    int high;
    for (int i = first + 3; i < sub_mf_words[c].size(); i++) begin
      high = (sub_mf_frames[c][i] == 4) ? 477 : ((desc[0][c].kind == ODU2) ? 1905 : 475);
      low  = high - 2;
      if (sub_mf_words[c][i] < low || sub_mf_words[c][i] > high) begin
        fail_check($sformatf("ctx %0d: %0d words in multiframe %0d", c, sub_mf_words[c][i], i));
      end
    end
  endtask

  task automatic check_mf_words();
    for (int c = 0; c < CONTEXTS; c++) begin
      if (desc[0][c].sub && !touched[c]) check_mf_range(c, 0);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "odu3_odu1";
    for (int c = 0; c < CONTEXTS; c++) begin
      // A new carrier entry starts in the transmit bank in force
      car_bank[c] = -1;
      car_announce[c] = 0;
      line_first_seq[c] = -1;
      startup_seq[c] = -1;
      car_widen_mfas[c] = -1;
      burst_run[c] = 31;
      for (int p = 0; p < POINTS; p++) egress_first_seq[p][c] = -1;
      for (int p = 0; p < POINTS; p++) renew_first[p][c] = -1;
      for (int b = 0; b < 2; b++)
      desc[b][c] = '{enable: 0, sub: 0, kind: ODU0, parent: 0, slots: 0, default: 0};
    end
    for (int b = 0; b < 2; b++) begin
      for (int slot = 0; slot < SLOTS; slot++) odu4_slot[b][slot] = -1;
    end
    desc[0][direct_ctx] = '{enable: 1, sub: 0, kind: ODU0, parent: 0, slots: 0, default: 0};
    desc[1][direct_ctx] = desc[0][direct_ctx];
    client_rate[direct_ctx] = direct_rate * 1.001;
    client_on[direct_ctx] = 1'b0;
    ppm_spread = 100.0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Faulty entries are written with the others, and carrier slot 15 stays free for them
    case (test_name)
      "fault_odu0": add_faulty(direct_ctx, ODU1, 16'h8000);
      "fault_disabled": add_faulty(71, ODU1, 16'h8000);
      "fault_sub": add_faulty(1, ODU1, 16'h8000);
      "fault_odu2e": begin
        for (int b = 0; b < 2; b++) begin
          desc[b][72] = '{enable: 1, sub: 0, kind: ODU2E, parent: 0, slots: 0, default: 0};
        end
        add_faulty(72, ODU1, 16'h8000);
      end
      "fault_range": add_faulty(100, ODU1, 16'h8000);
      "fault_fit": add_faulty(0, ODU2, 16'h8000);
      default: ;
    endcase

    case (test_name)
      "odu3_odu1": begin
        setup_odu3_odu1(1'b1, 16);
      end
      "odu3_mixed": begin
        setup_odu3_mixed();
      end
      "stress": begin
        ppm_spread = 1500.0;
        burst = 1'b1;
        setup_odu3_odu1(1'b1, 16);
      end
      "switch_start": begin
        setup_switch_start();
      end
      "drain": begin
        setup_drain();
      end
      "carrier_kind", "carrier_kind_up", "carrier_kind_up_mid", "carrier_slots", "parent_field":
      begin
        setup_carrier_change();
      end
      "kind_phase": begin
        setup_kind_phase();
      end
      "reslot_restart", "reslot", "reslot_jc", "loss", "lck", "tap", "new_carrier", "new_carrier_jc", "miss", "start",
          "fault_odu0", "fault_disabled", "fault_sub", "fault_odu2e", "fault_range", "fault_fit",
          "move_direct", "move_carrier", "made_direct", "moved", "readd":
      begin
        setup_odu3_odu1(1'b1, 15);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    client_on[direct_ctx] = 1'b1;
    repeat (200) @(posedge clk);
    carrier_rate[direct_ctx] = direct_rate;

    case (test_name)
      "reslot": begin
        run_frames(0, 16 * 6);
        reslot();
        run_frames(0, 16 * 12);
      end
      "reslot_jc": begin
        reslot_low(4);
        run_frames(0, 16 * 4);
      end
      "loss", "lck": begin
        run_frames(0, 16 * 6);
        port1_fault(test_name == "loss" ? FAULT_LOSS : FAULT_LCK, test_name == "lck");
      end
      "new_carrier": begin
        run_frames(0, 16 * 2);
        add_carrier('{0, 4, 8, 12});
        run_frames(NEW_CARRIER, 16 * 6);
      end

      // Clients on carrier slots 2 and 3 get their first JC in the frames where the demux takes
      // the new bank, and slots 6 and 7 stay unused. A demux that switches banks inside the
      // carrier's first multiframe then delivers zero words to those two clients.
      "new_carrier_jc": begin
        run_frames(0, 16 * 2);
        add_carrier('{2, 3, 9, 13});
        run_frames(NEW_CARRIER, 16 * 6);
      end
      "start": begin
        run_frames(0, 16 * 3);
        start_burst();
        run_frames(0, 16 * 2);
      end
      "switch_start": begin
        run_frames(0, 16 * 3);
        switch_start();
      end
      "drain": begin
        run_frames(0, 16 * 6);
        drain();
      end
      "move_direct": begin
        run_frames(0, 16 * 6);
        move_direct();
      end
      "move_carrier": begin
        run_frames(0, 16 * 6);
        move_carrier();
      end
      "made_direct": begin
        run_frames(0, 16 * 6);
        made_direct();
      end
      "moved": begin
        run_frames(0, 16 * 6);
        moved();
      end
      "readd": begin
        run_frames(0, 16 * 6);
        readd();
      end
      "carrier_kind": begin
        run_frames(KIND_ODU3, 16 * 6);
        carrier_kind_down();
      end
      "carrier_kind_up", "carrier_kind_up_mid": begin
        run_frames(KIND_ODU3, 16 * 6);
        carrier_kind_up(test_name == "carrier_kind_up_mid");
      end
      "carrier_slots": begin
        run_frames(KIND_ODU3, 16 * 6);
        carrier_slots();
      end
      "reslot_restart": begin
        run_frames(0, 16 * 6);
        reslot_restart();
      end
      "parent_field": begin
        run_frames(KIND_ODU3, 16 * 6);
        parent_field();
      end
      "kind_phase": begin
        int phase;
        if (!$value$plusargs("phase=%d", phase)) phase = 4;
        run_frames(20, 4 * 6);
        kind_phase(phase);
      end
      "tap": begin
        tap_ctx = 7;
        run_frames(0, 16 * 10);
      end

      // One sub-tributary and the direct context lose a few reads
      "miss": begin
        miss_on[5] = 1'b1;
        miss_on[direct_ctx] = 1'b1;
        touched[5] = 1'b1;
        touched[direct_ctx] = 1'b1;
        run_frames(0, 16 * 6);
        misses_stopped = 1'b1;
        run_frames(0, 16);
      end
      "fault_odu0", "fault_disabled", "fault_sub", "fault_odu2e", "fault_range", "fault_fit": begin
        run_frames(0, 16 * 8);
      end
      default: run_frames(0, 16 * 30);
    endcase
    check_mf_words();
    check_startup();
    check_cm_reports();
    report_and_finish();
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
