// Testbench for am_gmx looped through a line model into two am_gdm.
module tb_gmx;
  import am_pkg::*;

  localparam int unsigned MF_WORDS = ODU_WORDS * MF_FRAMES;  // ODU4 words per multiframe
  localparam logic [255:0] ONES = '1;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic gdm_reset = 1'b0;  // demappers alone
  logic gdm_rst_n;
  logic far_end_fixed = 1'b0;  // table writes reach the demappers only
  logic gmx_tbl_wr_valid;
  longint unsigned cycle = 0;
  longint unsigned watchdog_cycles = 4_000_000;

  always #1.111ns clk = !clk;

  assign gdm_rst_n = rst_n && !gdm_reset;
  assign gmx_tbl_wr_valid = csr_tbl_wr_valid && !far_end_fixed;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > watchdog_cycles) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  // DUT SIGNALS
  logic csr_tbl_wr_valid = 1'b0;
  am_tbl_wr_t csr_tbl_wr = '0;
  logic csr_gmx_switch_req = 1'b0;
  am_gmx_cfg_t csr_gmx_cfg;
  am_gmx_status_t gmx_csr_status;
  logic gmx_tx_bank;
  logic gmx_tx_switch;
  logic gmx_tbuf_rd_valid;
  logic [CTX_W-1:0] gmx_tbuf_rd_ctx;
  logic tbuf_gmx_rd_valid;
  am_ctx_word_t tbuf_gmx_rd_word;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_gmx_fill;
  logic [PORTS-1:0] ltx_gmx_pull;
  logic [PORTS-1:0] ltx_gmx_sync;

  // Both modelled ports stay in frame sync
  assign ltx_gmx_sync = '1;
  logic gmx_ltx_valid;
  am_odu_word_t gmx_ltx_word;

  logic [PORTS-1:0] ohm_gdm_valid;
  am_odu_word_t [PORTS-1:0] ohm_gdm_word;
  logic [PORTS-1:0] ohm_gdm_sf;
  logic [PORTS-1:0] gdm_tbuf_valid;
  am_ctx_word_t [PORTS-1:0] gdm_tbuf_word;
  logic [PORTS-1:0] gdm_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] gdm_pace_cm;
  logic gmx_amp_rd_carrier;
  logic [1:0][CONTEXTS-1:0] carrier_mask = '0;  // AMP carriers, read through the mux
  int carrier_reads = 0;
  logic [PORTS-1:0][CONTEXTS-1:0] gdm_ctx_sf;
  am_gdm_status_t [PORTS-1:0] gdm_csr_status;
  logic [PORTS-1:0] gdm_csr_evt_valid;
  am_gdm_evt_t [PORTS-1:0] gdm_csr_evt;

  am_gmx u_gmx (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_tbl_wr_valid  (gmx_tbl_wr_valid),
      .csr_tbl_wr        (csr_tbl_wr),
      .csr_gmx_switch_req(csr_gmx_switch_req),
      .csr_gmx_cfg       (csr_gmx_cfg),
      .gmx_csr_status    (gmx_csr_status),
      .gmx_tx_bank       (gmx_tx_bank),
      .gmx_tx_switch     (gmx_tx_switch),
      .gmx_tbuf_rd_valid (gmx_tbuf_rd_valid),
      .gmx_tbuf_rd_ctx   (gmx_tbuf_rd_ctx),
      .gmx_amp_rd_carrier(gmx_amp_rd_carrier),
      .tbuf_gmx_rd_valid (tbuf_gmx_rd_valid),
      .tbuf_gmx_rd_word  (tbuf_gmx_rd_word),
      .tbuf_gmx_fill     (tbuf_gmx_fill),
      .amp_gmx_carrier   (carrier_mask),
      .gmx_amp_idle      (),
      .ltx_gmx_pull      (ltx_gmx_pull),
      .ltx_gmx_sync      (ltx_gmx_sync),
      .gmx_ltx_valid     (gmx_ltx_valid),
      .gmx_ltx_word      (gmx_ltx_word)
  );

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    am_gdm #(
        .PORT(1'(p))
    ) u_gdm (
        .clk              (clk),
        .rst_n            (gdm_rst_n),
        .ohm_gdm_valid    (ohm_gdm_valid[p]),
        .ohm_gdm_word     (ohm_gdm_word[p]),
        .ohm_gdm_sf       (ohm_gdm_sf[p]),
        .csr_tbl_wr_valid (csr_tbl_wr_valid),
        .csr_tbl_wr       (csr_tbl_wr),
        .gmx_gdm_bank     (gmx_tx_bank),
        .gdm_tbuf_valid   (gdm_tbuf_valid[p]),
        .gdm_tbuf_word    (gdm_tbuf_word[p]),
        .gdm_pace_cm_valid(gdm_pace_cm_valid[p]),
        .gdm_pace_cm      (gdm_pace_cm[p]),
        .gdm_ctx_sf       (gdm_ctx_sf[p]),
        .gdm_csr_status   (gdm_csr_status[p]),
        .gdm_csr_evt_valid(gdm_csr_evt_valid[p]),
        .gdm_csr_evt      (gdm_csr_evt[p])
    );
  end

  bind am_gmx am_gmx_chk u_gmx_chk (.*);
  bind am_gdm am_gdm_chk u_gdm_chk (.*);

  // TEST STATE
  string test_name;
  int unsigned errors = 0;

  task automatic fail_check(input string msg);
    errors++;
    $display("%%Error-CHECK cycle %0d: %s", cycle, msg);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endtask

  // TABLES (testbench copy)
  int tb_slot_ctx[2][SLOTS];
  int tb_slots[2][CONTEXTS];
  int tb_first[2][CONTEXTS];
  bit tb_enable[2][CONTEXTS];

  task automatic tbl_write_slot(input bit bank, input int slot, input int ctx);
    @(negedge clk);
    csr_tbl_wr_valid = 1'b1;
    csr_tbl_wr = '0;
    csr_tbl_wr.bank = bank;
    csr_tbl_wr.is_ctx = 1'b0;
    csr_tbl_wr.index = SLOT_W'(slot);
    csr_tbl_wr.slot.valid = (ctx >= 0);
    csr_tbl_wr.slot.ctx = (ctx >= 0) ? CTX_W'(ctx) : '0;
    tb_slot_ctx[bank][slot] = ctx;
    @(negedge clk);
    csr_tbl_wr_valid = 1'b0;
  endtask

  task automatic tbl_write_ctx(input bit bank, input int ctx, input bit enable, input int slots,
                               input int first, input real nominal);
    @(negedge clk);
    csr_tbl_wr_valid = 1'b1;
    csr_tbl_wr = '0;
    csr_tbl_wr.bank = bank;
    csr_tbl_wr.is_ctx = 1'b1;
    csr_tbl_wr.index = CTX_W'(ctx);
    csr_tbl_wr.cfg.enable = enable;
    csr_tbl_wr.cfg.kind = (slots == 1) ? ODU0 : ODUFLEX;
    csr_tbl_wr.cfg.slot_count = SLOT_W'(slots);
    csr_tbl_wr.cfg.first_slot = SLOT_W'(first);
    csr_tbl_wr.cfg.cm_nominal = 32'(longint'(nominal * 65536.0));
    tb_slots[bank][ctx] = slots;
    tb_first[bank][ctx] = first;
    tb_enable[bank][ctx] = enable;
    @(negedge clk);
    csr_tbl_wr_valid = 1'b0;
  endtask

  // Give context ctx the slots listed, in one bank
  task automatic map_context(input bit bank, input int ctx, input int slot_list[$],
                             input real nominal);
    foreach (slot_list[k]) tbl_write_slot(bank, slot_list[k], ctx);
    tbl_write_ctx(bank, ctx, 1'b1, slot_list.size(), slot_list.min() [0], nominal);
  endtask

  task automatic clear_bank(input bit bank);
    for (int s = 0; s < SLOTS; s++) tbl_write_slot(bank, s, -1);
    for (int c = 0; c < CONTEXTS; c++) tbl_write_ctx(bank, c, 1'b0, 0, 0, 0.0);
  endtask

  task automatic request_switch();
    @(negedge clk);
    csr_gmx_switch_req = 1'b1;
    @(negedge clk);
    csr_gmx_switch_req = 1'b0;
  endtask

  // LO ODU WORDS
  // A word names its context and sequence number; word 0 of a frame carries the FAS.
  function automatic logic [255:0] lo_word(input int ctx, input int unsigned seq);
    logic [255:0] w;
    w[255:192] = {8'(ctx), seq[23:0] ^ 24'hA5A5A5, seq};
    w[191:128] = {seq, ~seq};
    w[127:64] = {seq ^ 32'h5A5A5A5A, 32'(ctx) * 32'h01010101};
    w[63:0] = {seq * 32'd3, seq + 32'd7};
    if (seq % ODU_WORDS == 0) begin
      w[255:192] = {24'hF6F628, 8'(seq / ODU_WORDS), 24'h000000, 8'h00};
    end
    return w;
  endfunction

  function automatic bit is_ais_word(input logic [255:0] w);
    return (w == ONES) || (w[255:232] == 24'hF6F628 && w[223:0] == {24'h000000, 8'hFF, 192'(ONES)});
  endfunction

  // INGRESS BUFFER MODEL
  real rate_words[CONTEXTS];  // true words per multiframe
  longint unsigned phase[CONTEXTS];
  longint unsigned step[CONTEXTS];
  int unsigned next_seq[CONTEXTS];
  bit stopped[CONTEXTS];
  typedef struct {
    bit valid;
    am_ctx_word_t word;
  } read_t;
  am_ctx_word_t fifo[CONTEXTS][$];
  read_t rd_pipe[$];
  int unsigned underflow_reads = 0;
  int unsigned max_fill[CONTEXTS];

  // Ingress backpressure: a context with a hold rate now and then keeps its due words back for
  // a while and then lets them in at no more than one word every second cycle
  int unsigned hold_chance[CONTEXTS];  // one hold in this many cycles on average, 0 for none
  int unsigned hold_left[CONTEXTS];
  am_ctx_word_t backlog[CONTEXTS][$];
  longint unsigned fill_sum[CONTEXTS];  // fill summed over the cycles of this multiframe
  longint unsigned fill_cycles;

  function automatic void set_rate(input int ctx, input real words_per_mf);
    rate_words[ctx] = words_per_mf;
    step[ctx] = longint'(words_per_mf / real'(MF_WORDS) * 4294967296.0);
  endfunction

  // Pull pattern of the two line transmitters
  int unsigned pull_percent[PORTS] = '{97, 93};
  bit pull_enable = 1'b0;

  always @(negedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      ltx_gmx_pull[p] = pull_enable && ($urandom % 100 < pull_percent[p]);
    end
  end

  always @(posedge clk) begin
    am_ctx_word_t w;
    read_t r;
    if (!rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        fifo[c].delete();
        backlog[c].delete();
        phase[c] = 0;
      end
      rd_pipe.delete();
      tbuf_gmx_rd_valid <= 1'b0;
    end else begin
      // Data returns GMX_RD_LATENCY cycles after the request, through the AMP mux and LO tap
      r.valid = gmx_tbuf_rd_valid;
      r.word = '0;
      r.word.ctx = gmx_tbuf_rd_ctx;
      if (gmx_tbuf_rd_valid) begin
        if (fifo[gmx_tbuf_rd_ctx].size() == 0) begin
          underflow_reads++;
          fail_check($sformatf("read of empty context %0d", gmx_tbuf_rd_ctx));
        end else begin
          r.word = fifo[gmx_tbuf_rd_ctx].pop_front();
        end
      end
      rd_pipe.push_back(r);
      if (rd_pipe.size() >= GMX_RD_LATENCY) begin
        r = rd_pipe.pop_front();
        tbuf_gmx_rd_valid <= r.valid;
        tbuf_gmx_rd_word  <= r.word;
      end else begin
        tbuf_gmx_rd_valid <= 1'b0;
      end
      if (|ltx_gmx_pull) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (step[c] != 0 && !stopped[c]) begin
            phase[c] += step[c];
            while (phase[c] >= 64'h1_0000_0000) begin
              phase[c] -= 64'h1_0000_0000;
              w.ctx  = CTX_W'(c);
              w.sof  = (next_seq[c] % ODU_WORDS == 0);
              w.data = lo_word(c, next_seq[c]);
              if (hold_chance[c] != 0) backlog[c].push_back(w);
              else fifo[c].push_back(w);
              next_seq[c]++;
            end
          end
        end
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (hold_chance[c] == 0) continue;
        if (hold_left[c] > 0) begin
          hold_left[c]--;
        end else if ($urandom_range(hold_chance[c] - 1) == 0) begin
          hold_left[c] = $urandom_range(80, 20);
        end else if (backlog[c].size() > 0 && cycle % 2 == 0) begin
          fifo[c].push_back(backlog[c].pop_front());
        end
      end
      fill_cycles++;
      for (int c = 0; c < CONTEXTS; c++) begin
        tbuf_gmx_fill[c] <= FILL_W'(fifo[c].size());
        fill_sum[c] += fifo[c].size();
        if (fifo[c].size() > max_fill[c]) max_fill[c] = fifo[c].size();
      end
    end
  end

  // LINE MODEL
  int unsigned line_delay[PORTS] = '{3, 11};
  bit sf_force[PORTS];
  int corrupt_announce[PORTS];  // frames left whose bank bit is inverted
  int corrupt_jc3_frame[PORTS];  // multiframe index whose JC3 is inverted once, or -1
  int force_jc_frame[PORTS];  // multiframe index whose JC carries an oversized Cm once, or -1
  logic [23:0] jc_flip[PORTS][int];  // error pattern on {JC1, JC2, JC3} by multiframe index, once
  logic [2:0] jc_fec[PORTS][int];  // FEC flag on the words of {JC1, JC2, JC3}, with jc_flip
  bit oof_frame[PORTS][int];  // multiframe indexes whose words all come flagged unaligned, once
  int model_frame = -1;  // multiframe index of the frame on the line, from the last index sent
  int model_next_frame = -1;
  logic [23:0] rx_jc[PORTS];  // JC bytes as the port receives them
  logic [2:0] rx_jc_fec[PORTS];  // and the FEC flag of their words
  bit jc_touched[PORTS];  // a JC or OOF knob hit this frame
  bit oof_now[PORTS];
  bit oof_before[PORTS];  // the frame before was flagged unaligned
  bit row4_ais[PORTS];  // ODU4 AIS in the row 4 overhead lane of frames 3 to 79
  int drop_left[PORTS];  // whole frames still to be removed from the line, from the next frame
  bit dropping[PORTS];
  int garble_left[PORTS];  // frames of random words without SF after the drop ends
  int garble_index[PORTS];  // multiframe byte of the first of them without SF, or -1
  bit garbling[PORTS];
  bit garble_sf[PORTS];  // the garbled frame started under SF, so its index is not read
  bit garble_skip[PORTS];  // garbled frames come with neither FAS nor MFAS found
  bit sf_random[PORTS];  // words under SF carry random data instead of ODU-AIS
  int restart_word[PORTS];  // word of the next frame at which the far end restarts, or -1
  int restart_skip[PORTS];  // frames without FAS and MFAS that follow a far-end restart
  bit restarting[PORTS];
  int skip_left[PORTS];
  logic [7:0] mfas_offset[PORTS];  // added to the MFAS of every word on the line
  int mfas_error_frame[PORTS];  // multiframe index whose MFAS is errored once, or -1
  bit mfas_erroring[PORTS];
  logic [PORTS-1:0] line_valid_q[$];
  am_odu_word_t line_word_q[PORTS][$];

  always @(posedge clk) begin
    am_odu_word_t w;
    for (int p = 0; p < PORTS; p++) begin
      if (!rst_n) begin
        line_word_q[p].delete();
        ohm_gdm_valid[p] <= 1'b0;
        ohm_gdm_sf[p] <= 1'b0;
        continue;
      end
      // A valid word sits in the skew line for a fixed number of cycles
      if (gmx_ltx_valid) begin
        w = gmx_ltx_word;
        if (w.index == 0) begin
          if (p == 0) model_frame = model_next_frame;
          oof_before[p] = oof_now[p];
          oof_now[p] = oof_frame[p].exists(model_frame);
          if (oof_now[p]) oof_frame[p].delete(model_frame);
          jc_touched[p] = oof_now[p] || oof_before[p];
          dropping[p] = drop_left[p] > 0;
          if (dropping[p]) drop_left[p]--;
          garbling[p]  = !dropping[p] && garble_left[p] > 0;
          garble_sf[p] = sf_force[p];
          if (garbling[p]) garble_left[p]--;
          if (restarting[p]) begin
            restarting[p] = 1'b0;
            skip_left[p]  = restart_skip[p];
          end else if (skip_left[p] > 0) begin
            skip_left[p]--;
          end
        end
        if (restart_word[p] >= 0 && w.index == restart_word[p]) begin
          restarting[p]   = 1'b1;
          restart_word[p] = -1;
        end
        if (w.index == ODU_ROW_WORD[3] && corrupt_announce[p] > 0) begin
          w.data[71] = !w.data[71];
          corrupt_announce[p]--;
        end
        if (w.index == ODU_ROW_WORD[2] && corrupt_jc3_frame[p] >= 0
            && line_mf_of_frame() == corrupt_jc3_frame[p]) begin
          w.data[199:192] = ~w.data[199:192];
          corrupt_jc3_frame[p] = -1;
          jc_touched[p] = 1'b1;
        end
        if (force_jc_frame[p] >= 0 && line_mf_of_frame() == force_jc_frame[p]) begin
          jc_touched[p] = 1'b1;
          if (w.index == 0) w.data[199:192] = 8'hFF;
          if (w.index == ODU_ROW_WORD[1]) w.data[71:64] = 8'hF0;
          if (w.index == ODU_ROW_WORD[2]) begin
            w.data[199:192]   = crc8_model(16'hFFF0);
            force_jc_frame[p] = -1;
          end
        end
        if (model_frame >= 0 && jc_flip[p].exists(model_frame)) begin
          logic [2:0] fec;
          jc_touched[p] = 1'b1;
          fec = jc_fec[p].exists(model_frame) ? jc_fec[p][model_frame] : 3'b000;
          if (w.index == 0) begin
            w.data[199:192] = w.data[199:192] ^ jc_flip[p][model_frame][23:16];
            w.fec_fail = fec[2];
          end
          if (w.index == ODU_ROW_WORD[1]) begin
            w.data[71:64] = w.data[71:64] ^ jc_flip[p][model_frame][15:8];
            w.fec_fail = fec[1];
          end
          if (w.index == ODU_ROW_WORD[2]) begin
            w.data[199:192] = w.data[199:192] ^ jc_flip[p][model_frame][7:0];
            w.fec_fail = fec[0];
            jc_flip[p].delete(model_frame);
            jc_fec[p].delete(model_frame);
          end
          // A flagged word outside the JC must not matter
          if (fec != '0 && w.index == 1) w.fec_fail = 1'b1;
        end
        if (oof_now[p]) w.unaligned = 1'b1;
        if (w.index == ODU_ROW_WORD[3] && row4_ais[p] && line_mf_of_frame() > 2) begin
          w.data[127:64] = {8{AIS_BYTE}};
        end
        if (sf_force[p]) begin
          w.sf   = 1'b1;
          w.data = ONES;
          if (sf_random[p]) for (int k = 0; k < 8; k++) w.data[32*k+:32] = $urandom;
        end
        // A line framer still on its old phase passes random words without SF
        if (garbling[p]) begin
          for (int k = 0; k < 8; k++) w.data[32*k+:32] = $urandom;
          if (w.index == ODU_ROW_WORD[3] && garble_index[p] >= 0 && !garble_sf[p]) begin
            w.data[71:64]   = 8'(garble_index[p]);
            garble_index[p] = -1;
          end
          w.skip = garble_skip[p];
        end
        // Another stream from the restart word on, without any flag until the next frame start
        if (restarting[p] || skip_left[p] > 0) begin
          for (int k = 0; k < 8; k++) w.data[32*k+:32] = $urandom;
          w.skip = skip_left[p] > 0;
        end
        if (w.index == 0) begin
          mfas_erroring[p] = mfas_error_frame[p] >= 0 && line_mf_of_frame() == mfas_error_frame[p];
          if (mfas_erroring[p]) mfas_error_frame[p] = -1;
        end
        w.mfas = w.mfas + mfas_offset[p];
        if (mfas_erroring[p]) w.mfas = w.mfas ^ 8'h24;
        if (w.index == 0) {rx_jc[p][23:16], rx_jc_fec[p][2]} = {w.data[199:192], w.fec_fail};
        if (w.index == ODU_ROW_WORD[1]) {rx_jc[p][15:8], rx_jc_fec[p][1]} = {w.data[71:64], w.fec_fail};
        if (w.index == ODU_ROW_WORD[2]) {rx_jc[p][7:0], rx_jc_fec[p][0]} = {w.data[199:192], w.fec_fail};
        if (w.index == ODU_ROW_WORD[3] && jc_touched[p] && model_frame >= 0) begin
          model_port_jc(p, model_frame, gmx_ltx_word.data[71], rx_jc[p], rx_jc_fec[p] != '0,
                        !oof_now[p] && !oof_before[p]);
        end
        if (p == PORTS - 1 && w.index == ODU_ROW_WORD[3]) begin
          model_next_frame = (int'(gmx_ltx_word.data[70:64]) + 1) % MF_FRAMES;
        end
        if (!dropping[p]) line_word_q[p].push_back(w);
      end
      ohm_gdm_sf[p] <= sf_force[p];
      if (line_word_q[p].size() > line_delay[p]) begin
        ohm_gdm_valid[p] <= 1'b1;
        ohm_gdm_word[p]  <= line_word_q[p].pop_front();
      end else begin
        ohm_gdm_valid[p] <= 1'b0;
      end
    end
  end

  // CRC-8 of the JC bytes, x^8 + x^3 + x^2 + 1, written independently
  function automatic logic [7:0] crc8_model(input logic [15:0] value);
    logic [7:0] r;
    logic feedback;
    r = 8'h00;
    for (int b = 15; b >= 0; b--) begin
      feedback = r[7] ^ value[b];
      r = {r[6:0], 1'b0};
      if (feedback) r = r ^ 8'b0000_1101;
    end
    return r;
  endfunction

  // LINE DECODER (independent GMP model on the transmitted ODU4)
  am_odu_word_t frame_buf[ODU_WORDS];
  int line_frame_mf = -1;  // multiframe index of the frame being collected
  int mf_serial = 0;  // multiframes completed at the line tap
  int bank_of_serial[int];
  int cm_of[int][int];  // [context][multiframe serial]
  int latest_cm[CONTEXTS];
  int position[CONTEXTS];
  int cm_min[CONTEXTS];
  int cm_max[CONTEXTS];
  longint cm_sum[CONTEXTS];
  int cm_count[CONTEXTS];
  int measure_from_serial = 1 << 30;

  function automatic int line_mf_of_frame();
    return line_frame_mf;
  endfunction

  // Stream check of the words the line carries for each context
  bit line_synced[CONTEXTS];
  bit line_seen[CONTEXTS];  // a first sight may start anywhere in the stream
  int unsigned line_expect[CONTEXTS];
  int unsigned line_words[CONTEXTS];
  int unsigned line_syncs[CONTEXTS];
  int line_first_seq[CONTEXTS];  // sequence at which the line first carried data, or -1
  int unsigned ais_frames[CONTEXTS];
  int unsigned ais_pos[CONTEXTS];

  task automatic line_stream_word(input int c, input logic [255:0] w);
    int unsigned seq;
    seq = w[191:160];
    line_seen[c] = 1'b1;
    if (line_synced[c] && w == lo_word(c, line_expect[c])) begin
      line_expect[c]++;
      line_words[c]++;
    end else if (is_ais_word(w)) begin
      if (line_synced[c] && !stopped[c]) begin
        fail_check($sformatf("context %0d: AIS or filler on the line while running", c));
      end
      line_synced[c] = 1'b0;
      if (w != ONES) begin
        if (ais_pos[c] != 0 && ais_pos[c] != ODU_WORDS) ais_pos[c] = 0;
        ais_pos[c] = 1;
        ais_frames[c]++;
      end else if (ais_pos[c] != 0) begin
        ais_pos[c]++;
      end
    end else if (!line_synced[c] && w == lo_word(
            c, seq
        ) && (seq % ODU_WORDS == 0 || !line_seen[c])) begin
      line_synced[c] = 1'b1;
      if (line_first_seq[c] < 0) line_first_seq[c] = int'(seq);
      line_expect[c] = seq + 1;
      line_syncs[c]++;
      line_words[c]++;
    end else begin
      fail_check(
          $sformatf(
          "context %0d: line word %0h does not follow sequence %0d", c, w[255:160], line_expect[c]
          ));
      line_synced[c] = 1'b0;
    end
  endtask

  // Expected demapper output per port: words with the multiframe serial they came in
  typedef struct {
    logic [255:0] data;
    int serial;
  } tagged_word_t;
  tagged_word_t expect_q[PORTS][CONTEXTS][$];
  logic [255:0] got_q[PORTS][CONTEXTS][$];
  bit port_resync[PORTS][CONTEXTS];
  int port_first_serial[PORTS][CONTEXTS];
  int delivered[int][int][int];  // [port][context][serial]
  int port_fail_serial[PORTS];
  int unsigned port_words[PORTS];
  int unsigned sof_words[PORTS];
  int unsigned cm_checks = 0;
  int unsigned cm_report_checks = 0;

  // RECEIVED JC MODEL
  // A JC whose CRC fails is corrected when exactly one bit flip of the 24 makes the CRC good and
  // none of its words came from a failed FEC row. A context without a good JC on a port delivers
  // nothing there in the multiframe it governs.
  bit jc_lost[int][int][int];  // [port][context][multiframe serial]
  int unsigned exp_jc_errors[PORTS][CONTEXTS];
  int unsigned exp_jc_fixes[PORTS][CONTEXTS];
  int unsigned lost_checks = 0;

  function automatic int jc_decode(input logic [23:0] jc, output logic [15:0] cm);
    logic [23:0] trial;
    cm = jc[23:8];
    if (crc8_model(jc[23:8]) == jc[7:0]) return 0;
    for (int b = 0; b < 24; b++) begin
      trial = jc ^ (24'd1 << b);
      if (crc8_model(trial[23:8]) == trial[7:0]) begin
        cm = trial[23:8];
        return 1;
      end
    end
    return 2;
  endfunction

  function automatic bit lost_jc(input int p, input int c, input int serial);
    return jc_lost.exists(p) && jc_lost[p].exists(c) && jc_lost[p][c].exists(serial);
  endfunction

  // Called at row 4 of a frame whose JC or alignment a knob touched on port p
  task automatic model_port_jc(input int p, input int f, input bit bank, input logic [23:0] jc,
                               input bit fec_fail, input bit stored);
    int owner;
    int outcome;
    logic [15:0] cm;
    owner = tb_slot_ctx[bank][f];
    if (owner < 0 || !tb_enable[bank][owner] || tb_first[bank][owner] != f) return;
    if (!stored) begin
      jc_lost[p][owner][mf_serial+1] = 1'b1;
      return;
    end
    outcome = jc_decode(jc, cm);
    if (outcome == 1 && fec_fail) outcome = 2;
    if (outcome == 2 || int'(cm) > 477 * tb_slots[bank][owner]) begin
      jc_lost[p][owner][mf_serial+1] = 1'b1;
      exp_jc_errors[p][owner]++;
    end else if (outcome == 1) begin
      exp_jc_fixes[p][owner]++;
    end
  endtask

  // JC and multiframe byte, read as soon as row 4 starts
  task automatic process_jc();
    logic [7:0] jc1, jc2, jc3, mf_byte;
    int f, next_bank, owner;
    jc1 = frame_buf[0].data[199:192];
    jc2 = frame_buf[ODU_ROW_WORD[1]].data[71:64];
    jc3 = frame_buf[ODU_ROW_WORD[2]].data[199:192];
    mf_byte = frame_buf[ODU_ROW_WORD[3]].data[71:64];
    f = mf_byte[6:0];
    if (f != line_frame_mf)
      fail_check($sformatf("multiframe index %0d, expected %0d", f, line_frame_mf));
    next_bank = mf_byte[7];
    bank_of_serial[mf_serial+1] = next_bank;
    owner = tb_slot_ctx[next_bank][f];
    if (owner >= 0 && tb_enable[next_bank][owner] && tb_first[next_bank][owner] == f) begin
      if (crc8_model({jc1, jc2}) != jc3) fail_check($sformatf("JC CRC of context %0d", owner));
      if ({jc1, jc2} > 477 * tb_slots[next_bank][owner]) fail_check("Cm above P");
      cm_of[owner][mf_serial+1] = {jc1, jc2};
      latest_cm[owner] = {jc1, jc2};
    end
  endtask

  task automatic process_frame();
    logic [63:0] lanes[$];
    int f, bank;
    lanes.delete();
    for (int i = 0; i < ODU_WORDS; i++) begin
      for (int k = 0; k < LANES; k++) begin
        lanes.push_back(frame_buf[i].data[255-64*k-:64]);
      end
    end
    // Overhead lanes are 0, 478, 956 and 1434
    lanes.delete(1434);
    lanes.delete(956);
    lanes.delete(478);
    lanes.delete(0);
    f = line_frame_mf;
    // Payload words of this frame
    if (bank_of_serial.exists(mf_serial)) begin
      bank = bank_of_serial[mf_serial];
      for (int w = 0; w < PAYLOAD_WORDS; w++) begin
        int slot, c, cm, p_count;
        logic [255:0] data;
        slot = (PAYLOAD_WORDS * f + w) % SLOTS;
        c = tb_slot_ctx[bank][slot];
        if (c < 0 || !tb_enable[bank][c]) continue;
        if (!cm_of.exists(c) || !cm_of[c].exists(mf_serial)) continue;
        cm = cm_of[c][mf_serial];
        p_count = PAYLOAD_WORDS * tb_slots[bank][c];
        position[c]++;
        data = {lanes[4*w], lanes[4*w+1], lanes[4*w+2], lanes[4*w+3]};
        if ((longint'(position[c]) * cm) % p_count < cm) begin
          line_stream_word(c, data);
          for (int p = 0; p < PORTS; p++) begin
            tagged_word_t t;
            if (lost_jc(p, c, mf_serial)) begin
              flag_gap[p][c] = -1;
              continue;
            end
            t.data   = data;
            t.serial = mf_serial;
            expect_q[p][c].push_back(t);
          end
        end else if (data != '0) begin
          fail_check($sformatf(
                     "stuff word of context %0d is not zero (frame %0d word %0d position %0d Cm %0d data %0h)",
                     c,
                     f,
                     w,
                     position[c],
                     cm,
                     data[255:160]
                     ));
        end
      end
    end
    for (int p = 0; p < PORTS; p++) match_port(p);
  endtask

  // Line tap
  always @(posedge clk) begin
    if (!rst_n) begin
      line_frame_mf = -1;
    end else if (gmx_ltx_valid) begin
      frame_buf[gmx_ltx_word.index] = gmx_ltx_word;
      if (gmx_ltx_word.index == 0 && line_frame_mf >= 0) begin
        line_frame_mf = (line_frame_mf + 1) % MF_FRAMES;
      end
      if (gmx_ltx_word.index == ODU_ROW_WORD[3] && line_frame_mf < 0) begin
        line_frame_mf = gmx_ltx_word.data[70:64];
      end
      if (gmx_ltx_word.index == ODU_ROW_WORD[3] && line_frame_mf >= 0) process_jc();
      if (gmx_ltx_word.index == ODU_WORDS - 1 && line_frame_mf >= 0) begin
        process_frame();
        track_line_clock();
        if (line_frame_mf == MF_FRAMES - 1) begin
          mf_serial++;
          for (int c = 0; c < CONTEXTS; c++) position[c] = 0;
          end_of_multiframe();
        end
      end
    end
  end

  // Cm statistics and the per-multiframe count check
  task automatic end_of_multiframe();
    int s;
    s = mf_serial - 3;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (cm_of.exists(c) && cm_of[c].exists(mf_serial) && mf_serial >= measure_from_serial) begin
        int cm;
        cm = cm_of[c][mf_serial];
        cm_sum[c] += cm;
        cm_count[c]++;
        if (cm < cm_min[c]) cm_min[c] = cm;
        if (cm > cm_max[c]) cm_max[c] = cm;
      end
      for (int p = 0; p < PORTS; p++) begin
        if (lost_jc(p, c, s)) begin
          lost_checks++;
          if (delivered.exists(p) && delivered[p].exists(c) && delivered[p][c].exists(s)) begin
            fail_check($sformatf("port %0d context %0d: words in multiframe %0d without a JC", p,
                                 c, s));
          end
          continue;
        end
        if (port_first_serial[p][c] < 0 || port_first_serial[p][c] >= s) continue;
        if (port_fail_serial[p] >= s - 1) continue;
        if (!cm_of.exists(c) || !cm_of[c].exists(s)) continue;
        if (!delivered.exists(p) || !delivered[p].exists(c) || !delivered[p][c].exists(s)) begin
          if (cm_of[c][s] != 0)
            fail_check($sformatf("port %0d context %0d: nothing in multiframe %0d", p, c, s));
          continue;
        end
        cm_checks++;
        if (delivered[p][c][s] != cm_of[c][s]) begin
          fail_check($sformatf(
                     "port %0d context %0d multiframe %0d: %0d words, Cm %0d",
                     p,
                     c,
                     s,
                     delivered[p][c][s],
                     cm_of[c][s]
                     ));
        end
      end
    end
  endtask

  // DEMAPPER OUTPUT CHECK
  task automatic match_port(input int p);
    for (int c = 0; c < CONTEXTS; c++) begin
      while (got_q[p][c].size() > 0 && expect_q[p][c].size() > 0) begin
        if (port_resync[p][c]) begin
          while (expect_q[p][c].size() > 0 && expect_q[p][c][0].data != got_q[p][c][0]) begin
            void'(expect_q[p][c].pop_front());
          end
          if (expect_q[p][c].size() == 0) break;
          port_resync[p][c] = 1'b0;
          port_first_serial[p][c] = expect_q[p][c][0].serial;
        end
        if (expect_q[p][c][0].data != got_q[p][c][0]) begin
          fail_check($sformatf(
                     "port %0d context %0d: demapped word %0h, expected %0h",
                     p,
                     c,
                     got_q[p][c][0][255:160],
                     expect_q[p][c][0].data[255:160]
                     ));
          port_resync[p][c] = 1'b1;
          port_first_serial[p][c] = -1;
          void'(got_q[p][c].pop_front());
          continue;
        end
        if (!delivered.exists(
                p
            ) || !delivered[p].exists(
                c
            ) || !delivered[p][c].exists(
                expect_q[p][c][0].serial
            ))
          delivered[p][c][expect_q[p][c][0].serial] = 0;
        delivered[p][c][expect_q[p][c][0].serial]++;
        port_words[p]++;
        void'(got_q[p][c].pop_front());
        void'(expect_q[p][c].pop_front());
      end
      // Words left unmatched for long mean the demapper is ahead of the model
      if (expect_q[p][c].size() > 200000) void'(expect_q[p][c].pop_front());
    end
  endtask

  // FRAME START FLAGS
  // A flag marks a FAS, or the flywheel position 478 delivered words after the last flag of a
  // locked frame, for at most 5 frames in a row (the last where the loss is declared). After a
  // port failure the next flag must be a FAS.
  int flag_gap[PORTS][CONTEXTS];  // delivered words since the last flag, -1 if unknown
  int unsigned flywheel_flags[PORTS][CONTEXTS];
  longint unsigned first_flag_frame[PORTS][CONTEXTS];  // line frame of the first flag since cleared
  longint unsigned first_word_frame[PORTS][CONTEXTS];  // line frame of the first word since cleared
  longint unsigned line_frames = 0;

  task automatic check_sof(input int p, input am_ctx_word_t w);
    int c;
    bit fas;
    c   = w.ctx;
    fas = (w.data[255:232] == 24'hF6F628);
    if (first_word_frame[p][c] == 0) first_word_frame[p][c] = line_frames;
    if (w.sof) begin
      if (first_flag_frame[p][c] == 0) first_flag_frame[p][c] = line_frames;
      if (fas) begin
        flywheel_flags[p][c] = 0;
      end else if (flag_gap[p][c] == ODU_WORDS && flywheel_flags[p][c] < 5) begin
        flywheel_flags[p][c]++;
      end else begin
        fail_check($sformatf(
                   "port %0d context %0d: frame start without FAS, %0d words after the last",
                   p,
                   c,
                   flag_gap[p][c]
                   ));
      end
      flag_gap[p][c] = 0;
      sof_words[p]++;
    end else if (fas && flag_gap[p][c] == ODU_WORDS) begin
      fail_check($sformatf("port %0d context %0d: FAS on the flywheel without a frame start",
                           p, c));
    end
    if (flag_gap[p][c] >= 0) flag_gap[p][c]++;
  endtask

  always @(posedge clk) begin
    if (gmx_ltx_valid && gmx_ltx_word.index == ODU_WORDS - 1) line_frames++;
  end

  // A delivered word must be one that the client of its context wrote, or ODU-AIS
  bit line_blind[PORTS];  // the line carries another stream, so the port's output is resynced
  bit relocking[PORTS];
  int unsigned foreign_words[PORTS];

  function automatic bit client_word(input int c, input logic [255:0] w);
    int unsigned seq;
    seq = w[191:160];
    return is_ais_word(w) || (seq < next_seq[c] && w == lo_word(c, seq));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (gdm_tbuf_valid[p] && !client_word(gdm_tbuf_word[p].ctx, gdm_tbuf_word[p].data)) begin
          foreign_words[p]++;
          fail_check($sformatf("port %0d context %0d: word %0h that no client wrote", p,
                               gdm_tbuf_word[p].ctx, gdm_tbuf_word[p].data[255:160]));
        end
        if (gdm_tbuf_valid[p]) begin
          got_q[p][gdm_tbuf_word[p].ctx].push_back(gdm_tbuf_word[p].data);
          // Every data word names its own context, so a word of another slot shows at once
          if (gdm_tbuf_word[p].data != ONES && gdm_tbuf_word[p].data[255:232] != 24'hF6F628
              && gdm_tbuf_word[p].data[255:248] != 8'(gdm_tbuf_word[p].ctx)) begin
            fail_check($sformatf("port %0d context %0d: word of context %0d delivered", p,
                                 gdm_tbuf_word[p].ctx, gdm_tbuf_word[p].data[255:248]));
          end
          check_sof(p, gdm_tbuf_word[p]);
        end
        if (gdm_pace_cm_valid[p]) begin
          cm_report_checks++;
          if (lost_jc(p, gdm_pace_cm[p].ctx, mf_serial + 1)) begin
            fail_check($sformatf("port %0d context %0d: Cm report without a good JC", p,
                                 gdm_pace_cm[p].ctx));
          end
          if (gdm_pace_cm[p].cm != latest_cm[gdm_pace_cm[p].ctx]) begin
            fail_check($sformatf(
                       "port %0d context %0d: Cm report %0d, line carries %0d",
                       p,
                       gdm_pace_cm[p].ctx,
                       gdm_pace_cm[p].cm,
                       latest_cm[gdm_pace_cm[p].ctx]
                       ));
          end
        end
        if (sf_force[p] || gdm_reset || line_blind[p]) begin
          port_fail_serial[p] = mf_serial;
          for (int c = 0; c < CONTEXTS; c++) flag_gap[p][c] = -1;
          for (int c = 0; c < CONTEXTS; c++) begin
            port_resync[p][c] = 1'b1;
            port_first_serial[p][c] = -1;
            got_q[p][c].delete();
          end
          relocking[p] = 1'b1;
        end

        // Words written before a failure can still leave after it, and the stream then pauses
        // until the context relocks, so it may jump once more while the context is failed
        if (relocking[p]) begin
          relocking[p] = 1'b0;
          for (int c = 0; c < CONTEXTS; c++) begin
            if (gdm_ctx_sf[p][c]) begin
              relocking[p] = 1'b1;
              port_resync[p][c] = 1'b1;
              port_first_serial[p][c] = -1;
            end
          end
        end
      end
    end
  end

  // JC error and correction events
  int unsigned jc_events[PORTS][CONTEXTS];
  int unsigned jc_fixes[PORTS][CONTEXTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (rst_n && gdm_csr_evt_valid[p] && gdm_csr_evt[p].jc_error) begin
        jc_events[p][gdm_csr_evt[p].ctx]++;
      end
      if (rst_n && gdm_csr_evt_valid[p] && gdm_csr_evt[p].jc_corrected) begin
        jc_fixes[p][gdm_csr_evt[p].ctx]++;
      end
    end
  end

  task automatic check_jc_counts();
    int unsigned errors_seen;
    int unsigned fixes_seen;
    errors_seen = 0;
    fixes_seen  = 0;
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        errors_seen += jc_events[p][c];
        fixes_seen += jc_fixes[p][c];
        if (jc_events[p][c] != exp_jc_errors[p][c] || jc_fixes[p][c] != exp_jc_fixes[p][c]) begin
          fail_check($sformatf("port %0d context %0d: %0d JC errors and %0d corrected, expected %0d and %0d",
                               p, c, jc_events[p][c], jc_fixes[p][c], exp_jc_errors[p][c],
                               exp_jc_fixes[p][c]));
        end
      end
    end
    $display("RESULT JC errors %0d, corrected JC %0d, multiframes without a JC checked %0d",
             errors_seen, fixes_seen, lost_checks);
  endtask

  // SEQUENCES
  task automatic reset_model();
    for (int c = 0; c < CONTEXTS; c++) begin
      line_synced[c] = 1'b0;
      line_seen[c] = 1'b0;
      line_first_seq[c] = -1;
      next_seq[c] = 0;
      latest_cm[c] = -1;
      position[c] = 0;
      cm_min[c] = 1 << 30;
      cm_max[c] = -1;
      cm_sum[c] = 0;
      cm_count[c] = 0;
      for (int p = 0; p < PORTS; p++) begin
        expect_q[p][c].delete();
        got_q[p][c].delete();
        port_resync[p][c] = 1'b1;
        port_first_serial[p][c] = -1;
      end
    end
    cm_of.delete();
    bank_of_serial.delete();
    delivered.delete();
    jc_lost.delete();
    for (int p = 0; p < PORTS; p++) port_fail_serial[p] = -1;
  endtask

  task automatic wait_multiframes(input int count);
    int target;
    target = mf_serial + count;
    while (mf_serial < target) @(posedge clk);
  endtask

  task automatic wait_frames(input int count);
    repeat (count) begin
      @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_WORDS - 1));
    end
  endtask

  function automatic real ppm(input real nominal, input real offset);
    return nominal * (1.0 + offset * 1.0e-6);
  endfunction

  // The mean may differ from the true rate by the change in fill over the
  // window, which grows with the size of the context
  task automatic report_cm(input int c, input real nominal_rate, input int slots);
    real mean;
    real margin;
    if (cm_count[c] == 0) begin
      fail_check($sformatf("context %0d: no Cm measured", c));
      return;
    end
    mean = real'(cm_sum[c]) / real'(cm_count[c]);
    $display(
        "RESULT context %0d Cm mean %0.3f min %0d max %0d over %0d multiframes (true rate %0.3f)",
        c, mean, cm_min[c], cm_max[c], cm_count[c], rate_words[c]);
    margin = 0.1 + (3.0 + 0.3 * slots) / real'(cm_count[c]);
    if (mean < rate_words[c] - margin || mean > rate_words[c] + margin) begin
      fail_check($sformatf("context %0d: Cm mean %0.3f far from %0.3f", c, mean, rate_words[c]));
    end
    if (real'(cm_max[c]) > nominal_rate + 4 + slots / 4
        || real'(cm_min[c]) < nominal_rate - 4 - slots / 4) begin
      fail_check($sformatf("context %0d: Cm left nominal %0.2f", c, nominal_rate));
    end
  endtask

  // The fill must stay inside the 20n-word reservation of the context
  task automatic report_fill(input int c, input int slots);
    $display("RESULT context %0d largest ingress fill %0d words (reservation %0d)", c, max_fill[c],
             20 * slots);
    if (max_fill[c] > 20 * slots)
      fail_check($sformatf("context %0d: fill beyond its reservation", c));
  endtask

  task automatic check_running(input int c);
    if (!line_synced[c]) fail_check($sformatf("context %0d is not carrying data on the line", c));
    for (int p = 0; p < PORTS; p++) begin
      if (port_first_serial[p][c] < 0)
        fail_check($sformatf("port %0d: context %0d not delivered", p, c));
      if (gdm_ctx_sf[p][c]) fail_check($sformatf("port %0d: context %0d in server failure", p, c));
    end
  endtask

  // A context that is not in the table is never failed
  task automatic check_idle_contexts_clear();
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!tb_enable[gdm_csr_status[p].bank][c] && gdm_ctx_sf[p][c]) begin
          fail_check($sformatf("port %0d: disabled context %0d in server failure", p, c));
        end
      end
    end
  endtask

  // Mixed contexts, Cm near nominal at +-100 ppm, AIS on a stopped context,
  // table switch with re-slotting, reset in mid-traffic
  task automatic run_mixed();
    int slots_odu3[$];
    int slots_odu2[$];
    int moved[$];
    for (int s = 16; s < 47; s++) slots_odu3.push_back(s);
    for (int s = 8; s < 16; s++) slots_odu2.push_back(s);
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 1, '{1}, 454.0);
    map_context(0, 2, '{2}, 454.0);
    map_context(0, 3, '{79}, 454.0);
    map_context(0, 4, '{3, 50}, 911.82);
    map_context(0, 5, slots_odu2, 3662.65);
    map_context(0, 6, slots_odu3, 14712.68);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    set_rate(2, 454.0);
    set_rate(3, ppm(454.0, 37.0));
    set_rate(4, ppm(911.82, -100.0));
    set_rate(5, ppm(3662.65, 100.0));
    set_rate(6, ppm(14712.68, -100.0));
    wait_multiframes(4);
    for (int c = 0; c <= 6; c++) check_running(c);
    check_idle_contexts_clear();
    measure_from_serial = mf_serial + 1;
    wait_multiframes(6);
    report_cm(0, 454.0, 1);
    report_cm(1, 454.0, 1);
    report_cm(4, 911.82, 2);
    report_cm(5, 3662.65, 8);
    report_cm(6, 14712.68, 31);
    report_fill(0, 1);
    report_fill(1, 1);
    report_fill(4, 2);
    report_fill(5, 8);
    report_fill(6, 31);

    // Stop context 2 and expect ODU-AIS frames at the nominal rate
    stopped[2] = 1'b1;
    wait_multiframes(3);
    if (ais_frames[2] < 1) fail_check("context 2: no ODU-AIS frame after its ingress stopped");
    if (latest_cm[2] != 454) fail_check($sformatf("context 2: AIS Cm %0d", latest_cm[2]));
    $display("RESULT context 2 AIS frames %0d Cm %0d", ais_frames[2], latest_cm[2]);
    stopped[2] = 1'b0;
    line_syncs[2] = 0;
    wait_multiframes(2);
    if (line_syncs[2] != 1 || !line_synced[2]) fail_check("context 2 did not return to data");

    // Re-slot: context 3 moves from slot 79 to slot 60, context 4 grows to 3 slots
    clear_bank(1);
    map_context(1, 0, '{0}, 454.0);
    map_context(1, 1, '{1}, 454.0);
    map_context(1, 2, '{2}, 454.0);
    map_context(1, 3, '{60}, 454.0);
    map_context(1, 4, '{3, 50, 70}, 911.82);
    map_context(1, 5, slots_odu2, 3662.65);
    map_context(1, 6, slots_odu3, 14712.68);
    request_switch();
    wait_multiframes(3);
    if (gmx_tx_bank != 1'b1) fail_check("transmit bank did not flip");
    for (int p = 0; p < PORTS; p++) begin
      if (gdm_csr_status[p].bank != 1'b1) fail_check($sformatf("port %0d bank did not follow", p));
    end
    for (int c = 0; c <= 6; c++) check_running(c);

    // Reset in mid-traffic, then the same map again from the first cycle
    @(negedge clk);
    rst_n = 1'b0;
    pull_enable = 1'b0;
    repeat (5) @(negedge clk);
    reset_model();
    rst_n = 1'b1;
    pull_enable = 1'b1;
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 5, slots_odu2, 3662.65);
    wait_multiframes(4);
    check_running(0);
    check_running(5);
  endtask

  // A stopped context goes to ODU-AIS after the idle time at both ends of the field
  task automatic idle_stop(input int c, input int unsigned cycles);
    int unsigned waited;
    int unsigned bound;

    // Two multiframes and two LO frames, with a tenth added for beats not pulled
    bound = int'(1.1 * (2.0 * MF_WORDS + 2.0 * ODU_WORDS * MF_WORDS / rate_words[c]));
    csr_gmx_cfg.ais_idle_cycles = 16'(cycles);
    ais_frames[c] = 0;
    stopped[c] = 1'b1;
    @(posedge clk iff (tbuf_gmx_fill[c] == '0));
    repeat (cycles) begin
      @(posedge clk);
      if (tbuf_gmx_fill[c] != '0) fail_check($sformatf("context %0d refilled while stopped", c));
    end
    if (ais_frames[c] != 0) begin
      fail_check($sformatf("context %0d: ODU-AIS before %0d idle cycles", c, cycles));
    end
    waited = 0;
    while (ais_frames[c] == 0 && waited < bound) begin
      @(posedge clk);
      waited++;
    end
    if (ais_frames[c] == 0) begin
      fail_check($sformatf("context %0d: no ODU-AIS within %0d cycles after %0d idle cycles", c,
                           waited, cycles));
    end
    $display("RESULT context %0d idle %0d cycles, first ODU-AIS frame %0d cycles later", c, cycles,
             waited);
    stopped[c] = 1'b0;
    line_syncs[c] = 0;
    wait_multiframes(3);
    if (line_syncs[c] != 1 || !line_synced[c]) begin
      fail_check($sformatf("context %0d did not return to data", c));
    end
  endtask

  task automatic run_idle();
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 2, '{2}, 454.0);
    map_context(0, 4, '{3, 50}, 911.82);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(2, ppm(454.0, -100.0));
    set_rate(4, 911.82);
    wait_multiframes(4);
    for (int c = 0; c <= 4; c += 2) check_running(c);
    idle_stop(2, 65535);
    idle_stop(4, 65534);
    idle_stop(2, 0);
    idle_stop(4, 1);

    // The demapper relocks on the LO frames that follow the cut-short AIS frame
    for (int m = 0; m < 6 && (|gdm_ctx_sf[0] || |gdm_ctx_sf[1]); m++) begin
      wait_multiframes(1);
      $display("RESULT multiframe %0d after the last restart, port 0 sf %0h, port 1 sf %0h", m + 1,
               gdm_ctx_sf[0], gdm_ctx_sf[1]);
    end
    for (int c = 0; c <= 4; c += 2) check_running(c);
  endtask

  // One 80-slot context
  task automatic run_flex80();
    int all[$];
    for (int s = 0; s < SLOTS; s++) all.push_back(s);
    map_context(0, 9, all, 37000.5);
    set_rate(9, ppm(37000.5, 60.0));
    wait_multiframes(4);
    check_running(9);
    measure_from_serial = mf_serial + 1;
    wait_multiframes(5);
    report_cm(9, 37000.5, 80);
    report_fill(9, 80);
  endtask

  // An AMP carrier takes its Cm from a virtual fill and stays within one word of nominal,
  // whatever its buffer holds
  task automatic run_carrier();
    int slots_odu3[$];
    for (int s = 16; s < 47; s++) slots_odu3.push_back(s);
    carrier_mask[0][3] = 1'b1;
    carrier_mask[1][3] = 1'b1;
    map_context(0, 3, slots_odu3, 14712.68);
    map_context(0, 0, '{0}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(3, ppm(14712.68, 300.0));
    wait_multiframes(4);
    check_running(3);
    measure_from_serial = mf_serial + 1;
    wait_multiframes(8);
    $display("RESULT carrier Cm min %0d max %0d over %0d multiframes (nominal 14712.68)", cm_min[3],
             cm_max[3], cm_count[3]);
    if (cm_count[3] == 0 || cm_min[3] < 14712 || cm_max[3] > 14713) begin
      fail_check("carrier Cm left nominal by a word or more");
    end
    $display("RESULT carrier reads through the AMP mux: %0d", carrier_reads);
    if (carrier_reads == 0) fail_check("no carrier read was marked for the AMP mux");
    report_cm(0, 454.0, 1);
  endtask

  // Switch to a bank where carrier 3 has other slots and another nominal Cm. From the first
  // multiframe of the new bank on, every Cm on the line must be within one word of the new
  // nominal and every data position must carry the next word of the carrier.
  task automatic change_carrier(input bit bank, input int slot_list[$], input real nominal,
                                input real old_nominal);
    int serial;
    int cm;
    int checked;
    int unsigned words_before;
    int unsigned words;
    real expected;
    clear_bank(bank);
    map_context(bank, 0, '{0}, 454.0);
    map_context(bank, 3, slot_list, nominal);
    request_switch();
    wait_multiframes(1);
    checked = 0;
    words_before = line_words[3];
    repeat (10) begin
      wait_multiframes(1);
      serial = mf_serial - 1;
      words = line_words[3] - words_before;
      words_before = line_words[3];
      if (!bank_of_serial.exists(serial) || !cm_of.exists(3) || !cm_of[3].exists(serial)) begin
        fail_check($sformatf("carrier: no Cm decoded for multiframe %0d", serial));
        continue;
      end
      cm = cm_of[3][serial];
      expected = (bank_of_serial[serial] == bank) ? nominal : old_nominal;
      if (bank_of_serial[serial] == bank) checked++;
      $display("RESULT carrier multiframe %0d bank %0d Cm %0d words on the line %0d", serial,
               bank_of_serial[serial], cm, words);
      if (real'(cm) <= expected - 1.0 || real'(cm) >= expected + 1.0) begin
        fail_check($sformatf("carrier Cm %0d in multiframe %0d, nominal %0.2f", cm, serial,
                             expected));
      end
      if (words != cm) begin
        fail_check($sformatf("carrier multiframe %0d: %0d words on the line, Cm %0d", serial,
                             words, cm));
      end
    end
    if (gmx_tx_bank != bank) fail_check("transmit bank did not flip");
    if (checked < 8) fail_check($sformatf("only %0d multiframes of the new bank", checked));
    check_running(3);
    check_running(0);
    while (!(gdm_csr_status[0].bank == bank && gdm_csr_status[0].bank_locked
             && gdm_csr_status[1].bank == bank && gdm_csr_status[1].bank_locked)) begin
      @(posedge clk);
    end
  endtask

  // An ODU3 carrier on 31 slots becomes an ODU2 on 8 of them at a switch, and an ODU3 again at
  // the next. Its client runs above the ODU3 rate, so the carrier never runs short of words.
  task automatic run_carrier_change();
    int slots_odu3[$];
    int slots_odu2[$];
    for (int s = 16; s < 47; s++) slots_odu3.push_back(s);
    slots_odu2 = '{16, 20, 24, 28, 32, 36, 40, 44};
    carrier_mask[0][3] = 1'b1;
    carrier_mask[1][3] = 1'b1;
    map_context(0, 3, slots_odu3, 14712.68);
    map_context(0, 0, '{0}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(3, ppm(14712.68, 300.0));
    wait_multiframes(4);
    check_running(3);
    measure_from_serial = mf_serial + 1;
    change_carrier(1, slots_odu2, 3662.65, 14712.68);
    change_carrier(0, slots_odu3, 14712.68, 3662.65);
    report_cm(0, 454.0, 1);
  endtask

  always @(posedge clk) begin
    if (gmx_tbuf_rd_valid && gmx_amp_rd_carrier) begin
      carrier_reads++;
      if (!carrier_mask[gmx_tx_bank][gmx_tbuf_rd_ctx]) fail_check("carrier read for a leaf");
    end
  end

  // LINE CLOCK
  // Words a context has carried on the line since the window opened, against an ideal clock at
  // its true rate that steps by a frame's share of the rate at each frame end
  bit clock_on[CONTEXTS];
  longint unsigned clock_frames[CONTEXTS];
  int unsigned clock_base[CONTEXTS];
  real clock_low[CONTEXTS];
  real clock_high[CONTEXTS];

  task automatic track_line_clock();
    real lead;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!clock_on[c]) continue;
      clock_frames[c]++;
      lead = real'(line_words[c] - clock_base[c])
          - rate_words[c] * real'(clock_frames[c]) / real'(MF_FRAMES);
      if (lead < clock_low[c]) clock_low[c] = lead;
      if (lead > clock_high[c]) clock_high[c] = lead;
    end
  endtask

  task automatic start_line_clock(input int c);
    clock_on[c] = 1'b1;
    clock_frames[c] = 0;
    clock_base[c] = line_words[c];
    clock_low[c] = 0.0;
    clock_high[c] = 0.0;
  endtask

  // An ODU3 and an ODU2 at exactly their nominal rates under ingress backpressure. From 200
  // frames after each carries data, the words on the line must keep to an ideal clock at the true
  // rate, and the mean fill of every multiframe must sit at the target of 10n words.
  localparam real SETTLE_CLOCK_LIMIT = 2.0;  // words, half the range of the lead
  localparam real SETTLE_FILL_LIMIT = 2.0;  // words from the target

  task automatic run_settle();
    int slots_odu3[$];
    int slots_odu2[$];
    int contexts[$];
    int slot_counts[$];
    real distance;  // of a multiframe's mean fill from the target
    real worst_fill[CONTEXTS];
    for (int k = 0; k < 31; k++) slots_odu3.push_back((k * 80 + 40) / 31);
    slots_odu2 = '{0, 10, 20, 30, 41, 51, 61, 71};
    contexts = '{6, 5};
    slot_counts = '{31, 8};
    map_context(0, 6, slots_odu3, 14712.68);
    map_context(0, 5, slots_odu2, 3662.65);
    set_rate(6, 14712.68);
    set_rate(5, 3662.65);
    hold_chance[6] = 2000;
    hold_chance[5] = 2000;
    wait (line_synced[6] && line_synced[5]);
    wait_frames(200);
    foreach (contexts[i]) begin
      start_line_clock(contexts[i]);
      worst_fill[contexts[i]] = 0.0;
    end
    measure_from_serial = mf_serial + 1;
    wait_multiframes(1);
    repeat (8) begin
      foreach (contexts[i]) fill_sum[contexts[i]] = 0;
      fill_cycles = 0;
      wait_multiframes(1);
      foreach (contexts[i]) begin
        int c;
        c = contexts[i];
        distance = real'(fill_sum[c]) / real'(fill_cycles) - 10.0 * slot_counts[i];
        if (distance < 0.0) distance = -distance;
        if (distance > worst_fill[c]) worst_fill[c] = distance;
      end
    end
    foreach (contexts[i]) begin
      int c;
      real half;
      c = contexts[i];
      half = (clock_high[c] - clock_low[c]) / 2.0;
      $display("RESULT context %0d line clock lead %0.2f to %0.2f words over %0d frames, half range %0.2f",
               c, clock_low[c], clock_high[c], clock_frames[c], half);
      $display("RESULT context %0d worst multiframe mean fill %0.2f words from the target %0d", c,
               worst_fill[c], 10 * slot_counts[i]);
      if (half > SETTLE_CLOCK_LIMIT) begin
        fail_check($sformatf("context %0d strays %0.2f words from its line clock", c, half));
      end
      if (worst_fill[c] > SETTLE_FILL_LIMIT) begin
        fail_check($sformatf("context %0d mean fill %0.2f words from its target", c, worst_fill[c]));
      end
      report_cm(c, rate_words[c], slot_counts[i]);
      clock_on[c] = 1'b0;
    end
  endtask

  // Cm at both ends of its range in a full ODU4, and JC errors
  task automatic run_cm_range();
    int low [$];
    int high[$];
    for (int s = 0; s < 40; s++) low.push_back(s);
    for (int s = 40; s < 80; s++) high.push_back(s);
    map_context(0, 0, low, 19080.0);
    map_context(0, 1, high, 0.0);
    set_rate(0, 19080.0);
    wait_multiframes(4);
    check_running(0);
    measure_from_serial = mf_serial + 1;
    wait_multiframes(4);
    $display("RESULT context 0 Cm min %0d max %0d (P 19080)", cm_min[0], cm_max[0]);
    $display("RESULT context 1 Cm min %0d max %0d (P 19080)", cm_min[1], cm_max[1]);
    if (cm_max[0] != 19080) fail_check("context 0 never reached Cm = P");
    if (cm_max[1] != 0 || cm_min[1] != 0) fail_check("context 1 left Cm = 0");

    // Bad CRC on port 1 and an oversized Cm with a good CRC on port 0
    corrupt_jc3_frame[1] = 0;
    force_jc_frame[0] = 40;
    wait_multiframes(2);
    $display("RESULT JC errors port 0 context 1: %0d, port 1 context 0: %0d", jc_events[0][1],
             jc_events[1][0]);
    if (jc_events[1][0] != 1) fail_check("no JC error for a bad CRC");
    if (jc_events[0][1] != 1) fail_check("no JC error for Cm above P");
    if (jc_events[0][0] + jc_events[1][1] != 0) fail_check("JC error on a clean context");
    wait_multiframes(2);
    check_running(0);
    check_jc_counts();
  endtask

  // JC ERRORS
  // Sixteen contexts in two groups. The errors of one multiframe hit one group on port 1, so a
  // context that loses its JC has a clean one in the next multiframe, and port 0 stays clean.
  int jc_group[2][$];

  task automatic map_jc_contexts();
    int odu0_slots[$];
    int odu2_slots[$];
    int all[$];
    odu0_slots = '{0, 5, 11, 17, 23, 29, 34, 47, 53, 59, 64, 70, 76, 79};
    for (int s = 36; s < 44; s++) odu2_slots.push_back(s);
    foreach (odu0_slots[i]) begin
      map_context(0, 20 + i, '{odu0_slots[i]}, 454.0);
      set_rate(20 + i, ppm(454.0, -100.0 + 15.0 * i));
      all.push_back(20 + i);
    end
    map_context(0, 40, odu2_slots, 3662.65);
    set_rate(40, ppm(3662.65, 50.0));
    all.push_back(40);
    map_context(0, 41, '{44, 45}, 911.82);
    set_rate(41, ppm(911.82, -80.0));
    all.push_back(41);
    jc_group[0].delete();
    jc_group[1].delete();
    foreach (all[i]) jc_group[i%2].push_back(all[i]);
    wait_multiframes(4);
    foreach (all[i]) check_running(all[i]);
  endtask

  // One multiframe of JC errors on port 1, mask i on context i of the group
  task automatic jc_flip_multiframe(input int group, input logic [23:0] masks[$],
                                    input logic [2:0] fec[$]);
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == MF_FRAMES - 1));
    foreach (masks[i]) begin
      jc_flip[1][tb_first[0][jc_group[group][i]]] = masks[i];
      if (i < fec.size()) jc_fec[1][tb_first[0][jc_group[group][i]]] = fec[i];
    end
    @(posedge clk iff (jc_flip[1].size() == 0));
  endtask

  task automatic jc_flip_all(input logic [23:0] masks[$], input logic [2:0] fec[$] = {});
    logic [23:0] batch[$];
    logic [2:0] fec_batch[$];
    int group;
    group = 0;
    foreach (masks[i]) begin
      batch.push_back(masks[i]);
      if (i < fec.size()) fec_batch.push_back(fec[i]);
      if (batch.size() == jc_group[group].size() || i == masks.size() - 1) begin
        jc_flip_multiframe(group, batch, fec_batch);
        batch.delete();
        fec_batch.delete();
        group = 1 - group;
      end
    end
    wait_multiframes(4);
    foreach (jc_group[g, i]) check_running(jc_group[g][i]);
    check_jc_counts();
  endtask

  // Every single-bit error of JC1 to JC3 is corrected, and no word is lost
  task automatic run_gdm_jcfix();
    logic [23:0] masks[$];
    map_jc_contexts();
    for (int b = 0; b < 24; b++) masks.push_back(24'd1 << b);
    jc_flip_all(masks);
    if (lost_checks != 0) fail_check("a corrected JC cost a multiframe");
  endtask

  // Every two-bit error is detected, its context delivers nothing in the multiframe it governs and
  // resumes in the next
  task automatic run_gdm_jcdouble();
    logic [23:0] masks[$];
    map_jc_contexts();
    for (int i = 0; i < 24; i++) begin
      for (int j = i + 1; j < 24; j++) masks.push_back((24'd1 << i) | (24'd1 << j));
    end
    jc_flip_all(masks);
    if (lost_checks != masks.size()) begin
      fail_check($sformatf("%0d multiframes without a JC checked for %0d errors", lost_checks,
                           masks.size()));
    end
  endtask

  // Every single-bit error of JC1 to JC3 whose words carry the FEC flag on one, two or all three
  // of them is counted as a JC error and costs its multiframe, and a clean JC with the flag on is
  // taken as sent
  task automatic run_gdm_jcfec();
    logic [23:0] masks[$];
    logic [2:0] fec[$];
    int flagged;
    map_jc_contexts();
    for (int b = 0; b < 24; b++) begin
      masks.push_back(24'd1 << b);
      fec.push_back((b % 4 == 3) ? 3'b111 : 3'(1 << (b % 3)));
    end
    for (int i = 0; i < 8; i++) begin
      masks.push_back('0);
      fec.push_back(3'(i % 7 + 1));
    end
    flagged = masks.size() - 8;
    jc_flip_all(masks, fec);
    if (lost_checks != flagged) begin
      fail_check($sformatf("%0d multiframes without a JC checked for %0d flagged errors",
                           lost_checks, flagged));
    end
  endtask

  // Frames flagged unaligned across the JC frames of some contexts, as an OOF without LOF gives.
  // No good frame stores those JC, so their contexts deliver nothing in the next multiframe and no
  // JC error is counted. The second run ends at frame 79 and covers the JC of frame 0 after it.
  task automatic run_gdm_jcoof();
    int lost;
    map_jc_contexts();
    for (int run = 0; run < 2; run++) begin
      @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
          && line_frame_mf == MF_FRAMES - 1));
      for (int f = 0; f < 5; f++) oof_frame[1][(run == 0) ? 20 + f : 75 + f] = 1'b1;
      @(posedge clk iff (oof_frame[1].size() == 0));
      wait_multiframes(1);
    end
    wait_multiframes(4);
    foreach (jc_group[g, i]) check_running(jc_group[g][i]);
    check_jc_counts();
    lost = 0;
    foreach (jc_lost[p, c, m]) lost++;
    $display("RESULT multiframes without a stored JC %0d", lost);
    if (lost == 0 || lost_checks != lost) begin
      fail_check($sformatf("%0d multiframes without a JC checked, model has %0d", lost_checks, lost));
    end
  endtask

  // Two contexts trade slots, and the old bank is rewritten with the new table in the first
  // cycle in which both ports show the new bank, as software does after a switch
  task automatic run_bank_rewrite();
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 1, '{5}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    wait_multiframes(4);
    check_running(0);
    check_running(1);

    map_context(1, 0, '{5}, 454.0);
    map_context(1, 1, '{0}, 454.0);
    request_switch();
    while (!(gdm_csr_status[0].bank && gdm_csr_status[0].bank_locked
             && gdm_csr_status[1].bank && gdm_csr_status[1].bank_locked)) begin
      @(posedge clk);
    end
    map_context(0, 0, '{5}, 454.0);
    map_context(0, 1, '{0}, 454.0);
    wait_multiframes(4);
    check_running(0);
    check_running(1);
  endtask

  // Bank acceptance: 3 agreeing frames, rejection while failed, following the transmit bank
  task automatic run_bank();
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 1, '{5}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    wait_multiframes(4);
    check_running(0);
    check_running(1);

    // Two frames with a wrong bank bit change nothing
    corrupt_announce[1] = 2;
    wait_multiframes(2);
    if (gdm_csr_status[1].bank != 1'b0) fail_check("port 1 took a bank from two frames");
    check_running(0);
    check_running(1);

    // Switch while port 1 is failed across the flip
    clear_bank(1);
    map_context(1, 0, '{7}, 454.0);
    map_context(1, 1, '{5, 6}, 454.0);
    wait_frames(10);
    sf_force[1] = 1'b1;
    request_switch();
    repeat (20) @(posedge clk);
    while (gmx_tx_bank != 1'b1) begin
      @(posedge clk);
      if (gdm_csr_status[1].bank != gmx_tx_bank && gmx_tx_bank == 1'b0)
        fail_check("failed port does not follow the transmit bank");
    end
    wait_frames(30);
    if (gdm_csr_status[1].bank != 1'b1) fail_check("failed port does not follow the transmit bank");
    sf_force[1] = 1'b0;
    wait_frames(2);
    if (gdm_csr_status[1].bank_locked) fail_check("port 1 locked before 3 good frames");
    wait_multiframes(4);
    if (gdm_csr_status[0].bank != 1'b1 || gdm_csr_status[1].bank != 1'b1)
      fail_check("banks differ");
    if (!gdm_csr_status[1].bank_locked) fail_check("port 1 did not lock");
    check_running(0);
    check_running(1);
  endtask

  // Near-end reset at line frame 40 while the far-end mapper runs on. The JC store must come out
  // empty, so the contexts whose JC frames are skipped get no Cm report from the first scan.
  task automatic run_gdm_reset();
    map_context(0, 0, '{5}, 454.0);
    map_context(0, 1, '{20}, 454.0);
    map_context(0, 2, '{60}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    set_rate(2, 454.0);
    wait_multiframes(4);
    for (int c = 0; c <= 2; c++) check_running(c);

    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == 40));
    @(negedge clk);
    gdm_reset = 1'b1;
    repeat (5) @(negedge clk);
    gdm_reset = 1'b0;

    // Reload the cleared demapper tables
    far_end_fixed = 1'b1;
    map_context(0, 0, '{5}, 454.0);
    map_context(0, 1, '{20}, 454.0);
    map_context(0, 2, '{60}, 454.0);
    far_end_fixed = 1'b0;
    wait_multiframes(6);
    for (int c = 0; c <= 2; c++) check_running(c);

    // A reset late in frame 79 makes frame 1 the first good frame, which follows frame 0 and so
    // empties nothing. The JC of frame 0 was never stored, and the context whose first slot is 0
    // must get no Cm report from the first scan.
    map_context(0, 3, '{0}, 454.0);
    set_rate(3, ppm(454.0, 60.0));
    wait_multiframes(5);
    check_running(3);
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == 400 && line_frame_mf == 79));
    @(negedge clk);
    gdm_reset = 1'b1;
    repeat (5) @(negedge clk);
    gdm_reset = 1'b0;
    far_end_fixed = 1'b1;
    map_context(0, 0, '{5}, 454.0);
    map_context(0, 1, '{20}, 454.0);
    map_context(0, 2, '{60}, 454.0);
    map_context(0, 3, '{0}, 454.0);
    far_end_fixed = 1'b0;
    wait_multiframes(6);
    for (int c = 0; c <= 3; c++) check_running(c);
  endtask

  // Switch with ODU4 AIS on port 1 in every frame but 0 to 2. Frame 0 follows a frame without a
  // valid index, so it is not in multiframe and port 1 sees only 2 agreeing frames.
  task automatic run_bank_ais();
    map_context(0, 0, '{1}, 454.0);
    map_context(0, 1, '{2}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    wait_multiframes(4);
    check_running(0);
    check_running(1);

    // Same map in bank 1, so the data does not depend on the bank in force
    clear_bank(1);
    map_context(1, 0, '{1}, 454.0);
    map_context(1, 1, '{2}, 454.0);
    row4_ais[1] = 1'b1;
    wait_multiframes(1);
    request_switch();
    while (gmx_tx_bank != 1'b1) @(posedge clk);
    wait_multiframes(2);
    $display("RESULT bank under ODU4 AIS: port 0 %0d, port 1 %0d", gdm_csr_status[0].bank,
             gdm_csr_status[1].bank);
    if (gdm_csr_status[0].bank != 1'b1) fail_check("port 0 did not follow the transmit bank");
    if (gdm_csr_status[1].bank != 1'b0) fail_check("port 1 took a bank next to ODU4 AIS");
    check_running(0);
    check_running(1);

    row4_ais[1] = 1'b0;
    wait_multiframes(2);
    if (gdm_csr_status[1].bank != 1'b1) fail_check("port 1 kept its bank after the AIS cleared");
    check_running(0);
    check_running(1);
  endtask

  // Port 1 loses frames 31 to 37 of a multiframe without losing frame alignment, so its next
  // frame carries index 38 where 31 was due. That frame must be decoded with the slots of index
  // 38, and no context word may be delivered until the next multiframe start.
  task automatic run_gdm_realign();
    int odu2[$];
    for (int s = 10; s < 18; s++) odu2.push_back(s);
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 1, '{5}, 454.0);
    map_context(0, 2, odu2, 3662.65);
    map_context(0, 3, '{41}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    set_rate(2, 3662.65);
    set_rate(3, 454.0);
    wait_multiframes(4);
    for (int c = 0; c <= 3; c++) check_running(c);

    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == 30));
    drop_left[1] = 7;
    port_fail_serial[1] = mf_serial;

    // Port 1 picks up again at the next multiframe start, so its streams resume there
    do begin
      @(posedge clk);
      for (int c = 0; c < CONTEXTS; c++) begin
        port_resync[1][c] = 1'b1;
        port_first_serial[1][c] = -1;
      end
    end while (!(gmx_ltx_valid && gmx_ltx_word.index == 0 && line_frame_mf == 0));
    wait_multiframes(4);
    $display("RESULT port 1 multiframe index %0d after the realignment", gdm_csr_status[1].mf_index);
    for (int c = 0; c <= 3; c++) check_running(c);
  endtask

  // Port 0 loses its line from frame 5 of one multiframe to frame 25 of the next, with no valid
  // words in between, so no scan runs over the JC read before the loss. The first scan after
  // lock-up must not take that JC as the Cm of the next multiframe. The client rate steps up
  // during the outage so that the Cm of the two multiframes differ.
  task automatic run_gdm_recover();
    int flex[$];
    for (int s = 1; s <= 20; s++) flex.push_back(s);
    map_context(0, 33, flex, 9062.0);
    map_context(0, 2, '{40}, 454.0);
    set_rate(33, ppm(9062.0, -91.0));
    set_rate(2, ppm(454.0, 100.0));
    wait_multiframes(4);
    check_running(33);
    check_running(2);

    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == 4));
    sf_force[0] = 1'b1;
    drop_left[0] = 100;
    set_rate(33, 9070.0);
    @(posedge clk iff (drop_left[0] == 0 && !dropping[0]));
    sf_force[0] = 1'b0;

    wait_multiframes(4);
    $display("RESULT port 0 back in multiframe %0d, Cm reports checked %0d",
             gdm_csr_status[0].mf_index, cm_report_checks);
    check_running(33);
    check_running(2);
  endtask

  // A new context whose first words arrive as one burst, between two of its positions, while it
  // is still sent as ODU-AIS. Its low Cm makes most of its positions stuff, so the first position
  // after the burst is a stuff position with the fill above the target. The line must carry the
  // context from word 0, the frame start that the client wrote first.
  task automatic run_start();
    localparam int BURST = 30;  // above the target of 20 words, inside the reservation of 40
    int unsigned limit;
    map_context(0, 12, '{20, 61}, 100.0);
    map_context(0, 0, '{5}, 454.0);
    set_rate(0, ppm(454.0, -40.0));
    wait_multiframes(2);
    @(negedge clk);
    for (int k = 0; k < BURST; k++) begin
      am_ctx_word_t w;
      w.ctx  = CTX_W'(12);
      w.sof  = (next_seq[12] % ODU_WORDS == 0);
      w.data = lo_word(12, next_seq[12]);
      fifo[12].push_back(w);
      next_seq[12]++;
    end
    set_rate(12, 100.0);
    limit = mf_serial + 8;
    while (line_first_seq[12] < 0 && mf_serial < limit) @(posedge clk);
    $display("RESULT context 12 first carried at sequence %0d", line_first_seq[12]);
    if (line_first_seq[12] < 0) fail_check("context 12 never carried data");
    else if (line_first_seq[12] != 0) begin
      fail_check($sformatf(
                 "context 12: words 0 to %0d never reached the line", line_first_seq[12] - 1));
    end
    // A LO frame of context 12 spans about five multiframes, too long to wait for the demappers
    wait_multiframes(4);
    if (!line_synced[12]) fail_check("context 12 is not carrying data on the line");
    check_running(0);
  endtask

  // Server failure raised again on a port after its contexts came back
  bit sf_watch = 1'b0;
  logic [PORTS-1:0][CONTEXTS-1:0] sf_seen_clear;
  int unsigned sf_returns[PORTS][CONTEXTS];

  always @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!sf_watch) begin
          sf_seen_clear[p][c] <= 1'b0;
        end else if (!gdm_ctx_sf[p][c]) begin
          sf_seen_clear[p][c] <= 1'b1;
        end else if (sf_seen_clear[p][c]) begin
          sf_returns[p][c]++;
          sf_seen_clear[p][c] <= 1'b0;
          fail_check($sformatf("port %0d: context %0d failed again after its recovery", p, c));
        end
      end
    end
  end

  // Port 0 loses its line twice while the ODUflex rate steps, once inside a multiframe and once
  // across a multiframe start. After the second failure the Cm held from before it is wrong for the
  // multiframe in which the port comes back. The LO frames found after each recovery must hold
  // through 400 frames of clean line on both ports.
  task automatic port_outage(input int start_frame, input int frames, input real flex_rate);
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == start_frame));
    sf_watch = 1'b0;
    sf_force[0] = 1'b1;
    drop_left[0] = frames;
    set_rate(9, flex_rate);
    @(posedge clk iff (drop_left[0] == 0 && !dropping[0]));
    sf_force[0] = 1'b0;
    sf_watch = 1'b1;
    wait_frames(400);
    check_running(9);
    check_running(68);
  endtask

  task automatic run_gdm_slip();
    int flex[$];
    for (int s = 1; s <= 20; s++) flex.push_back(s);
    map_context(0, 9, flex, 9062.0);
    map_context(0, 68, '{41, 42}, 911.82);
    set_rate(9, ppm(9062.0, -91.0));
    set_rate(68, ppm(911.82, 100.0));
    wait_multiframes(4);
    check_running(9);
    check_running(68);

    port_outage(20, 12, 9070.0);
    port_outage(70, 20, ppm(9062.0, -91.0));
    $display("RESULT port 0 returns to server failure: context 9 %0d, context 68 %0d",
             sf_returns[0][9], sf_returns[0][68]);
    sf_watch = 1'b0;
  endtask

  // Port 0 loses the frames after frame start_frame of a multiframe. A context in frame must leave
  // server failure with the port, at the multiframe start that ends the hold, and its first frame
  // start after the failure must be a FAS within one LO frame of the first word it delivers once
  // it has left server failure. Words written before the outage may leave earlier.
  // The line may also carry garbled frames without SF after the outage, as a line framer on its old
  // phase does until it loses frame, and a context whose JC frame falls among them waits as well.
  int outage_garble = 0;
  int outage_garble_index = -1;
  int outage_mfas_step = 0;  // MFAS jump after the outage, as from a far end that restarted

  task automatic relock_outage(input int start_frame, input int frames, input int ctx_list[$],
                               input real lo_frame_list[$]);
    longint unsigned start;
    longint unsigned clear[int];
    int bound;
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == start_frame));
    start = line_frames;
    sf_watch = 1'b0;
    sf_force[0] = 1'b1;
    drop_left[0] = frames;
    garble_left[0] = outage_garble;
    garble_index[0] = outage_garble_index;
    @(posedge clk iff (drop_left[0] == 0 && !dropping[0]));
    sf_force[0] = 1'b0;
    mfas_offset[0] += 8'(outage_mfas_step);
    foreach (ctx_list[i]) begin
      first_flag_frame[0][ctx_list[i]] = 0;
      first_word_frame[0][ctx_list[i]] = 0;
    end
    sf_watch = 1'b1;

    // The port accepts a bank after 3 good frames, and its hold ends at the next multiframe start.
    // A context whose JC frame was lost, or came first after the gap, waits one more multiframe.
    while (clear.size() < ctx_list.size() && line_frames < start + 3 * MF_FRAMES) begin
      @(posedge clk);
      foreach (ctx_list[i]) begin
        if (!clear.exists(i) && !gdm_ctx_sf[0][ctx_list[i]]) begin
          clear[i] = line_frames;
          first_flag_frame[0][ctx_list[i]] = 0;
          first_word_frame[0][ctx_list[i]] = 0;
        end
      end
    end
    wait_frames(400);
    foreach (ctx_list[i]) begin
      int  c;
      real relock;
      real flag_delay;
      c = ctx_list[i];
      bound = MF_FRAMES - start_frame + 2;
      if (tb_first[0][c] > start_frame
          && tb_first[0][c] <= start_frame + frames + outage_garble + 1) begin
        bound += MF_FRAMES;
      end
      relock = clear.exists(i) ? real'(clear[i] - start) : -1.0;

      // After an MFAS jump every JC held from before the gap belongs to another stream, so a
      // context whose JC frame came before the first good frame must wait one more multiframe
      if (outage_mfas_step != 0 && tb_first[0][c] <= start_frame + frames + outage_garble + 1) begin
        bound = MF_FRAMES - start_frame + 2 + MF_FRAMES;
        if (clear.exists(i) && relock <= real'(bound - MF_FRAMES)) begin
          fail_check($sformatf(
                     "context %0d: relocked after %0.0f frames on a JC from before the MFAS jump",
                     c,
                     relock
                     ));
        end
      end
      flag_delay = real'(first_flag_frame[0][c]) - real'(first_word_frame[0][c]);
      $display("RESULT outage of %0d frames from frame %0d: context %0d relocked after %0.0f %s",
               frames, start_frame, c, relock, $sformatf(
               "frames (bound %0d), first frame start %0.0f frames after its first word (LO frame %0.1f)",
               bound, flag_delay, lo_frame_list[i]));
      if (!clear.exists(i) || relock > real'(bound)) begin
        fail_check($sformatf(
                   "context %0d: server failure held %0.0f frames after an outage of %0d",
                   c,
                   relock,
                   frames
                   ));
      end
      if (first_flag_frame[0][c] == 0 || first_word_frame[0][c] == 0
          || flag_delay > lo_frame_list[i] + 1.0) begin
        fail_check($sformatf("context %0d: no frame start within a LO frame of delivery", c));
      end
      check_running(c);
    end
    sf_watch = 1'b0;
  endtask

  // Three contexts, one of whose JC frames falls in each outage, so that its positions stay
  // unknown for one more multiframe
  task automatic run_gdm_relock();
    int flex[$];
    for (int s = 1; s <= 20; s++) flex.push_back(s);
    map_context(0, 9, flex, 9062.0);
    map_context(0, 68, '{22}, 454.0);
    map_context(0, 70, '{50, 51}, 911.82);
    set_rate(9, ppm(9062.0, -91.0));
    set_rate(68, ppm(454.0, 100.0));
    set_rate(70, ppm(911.82, -100.0));
    wait_multiframes(4);
    check_running(9);
    check_running(68);
    check_running(70);

    relock_outage(20, 4, '{9, 68, 70}, '{4.2, 84.2, 42.0});
    relock_outage(44, 12, '{9, 68, 70}, '{4.2, 84.2, 42.0});
    $display("RESULT port 0 returns to server failure: context 9 %0d, 68 %0d, 70 %0d",
             sf_returns[0][9], sf_returns[0][68], sf_returns[0][70]);
  endtask

  // A short outage after frame 0 of a multiframe must keep the JC of a context whose first slot
  // is 0, so that the context leaves server failure at the next multiframe start. The garbled
  // frames after each outage carry a lower multiframe index, then index 0, where the JC of that
  // context is kept.
  task automatic run_gdm_jckeep();
    int flex[$];
    for (int s = 0; s < 20; s++) flex.push_back(s);
    map_context(0, 34, flex, 9062.0);
    map_context(0, 59, '{43}, 454.0);
    set_rate(34, ppm(9062.0, 23.0));
    set_rate(59, ppm(454.0, 86.0));
    wait_multiframes(4);
    check_running(34);
    check_running(59);

    relock_outage(14, 5, '{34, 59}, '{4.2, 84.2});
    outage_garble = 3;
    outage_garble_index = 3;
    relock_outage(14, 5, '{34, 59}, '{4.2, 84.2});
    outage_garble_index = 0;
    relock_outage(40, 5, '{34, 59}, '{4.2, 84.2});
    outage_garble = 0;
    outage_garble_index = -1;
    $display("RESULT port 0 returns to server failure: context 34 %0d, 59 %0d", sf_returns[0][34],
             sf_returns[0][59]);
  endtask

  // Port 0 fails for a few words while the words before the failure are still in the delay line.
  // The words under SF carry random data, and none of them may leave once the failure clears.
  task automatic fail_window(input int frame, input int word, input int words, input int ctx_list[$]);
    int left;
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == word && line_frame_mf == frame));
    sf_force[0] = 1'b1;
    left = words;
    while (left > 0) begin
      @(posedge clk);
      if (gmx_ltx_valid) left--;
    end
    sf_force[0] = 1'b0;
    wait_multiframes(3);
    foreach (ctx_list[i]) check_running(ctx_list[i]);
    $display("RESULT failure of %0d words from frame %0d word %0d: foreign words %0d", words,
             frame, word, foreign_words[0]);
  endtask

  task automatic run_gdm_failgate();
    int odu2[$];
    for (int s = 40; s < 48; s++) odu2.push_back(s);
    map_context(0, 0, '{0}, 454.0);
    map_context(0, 1, '{30}, 454.0);
    map_context(0, 2, odu2, 3662.65);
    map_context(0, 3, '{79}, 454.0);
    set_rate(0, ppm(454.0, 100.0));
    set_rate(1, ppm(454.0, -100.0));
    set_rate(2, ppm(3662.65, 50.0));
    set_rate(3, 454.0);
    sf_random[0] = 1'b1;
    wait_multiframes(4);
    for (int c = 0; c <= 3; c++) check_running(c);

    // After the multiframe byte, across a frame start, and while the JC scan runs
    fail_window(30, 400, 100, '{0, 1, 2, 3});
    fail_window(50, 450, 60, '{0, 1, 2, 3});
    fail_window(79, 362, 100, '{0, 1, 2, 3});
    fail_window(20, 10, 4, '{0, 1, 2, 3});
  endtask

  // A loss of signal followed by random frames without SF, as a line framer on its old phase passes
  // them. The second of them carries multiframe index 79 and, by chance, passes as a frame with
  // FAS or MFAS found. It must neither start a JC scan that empties the JC kept over the loss nor
  // deliver a word. Later outages send the random frames as missed frames.
  task automatic run_gdm_los79();
    int flex[$];
    for (int s = 0; s < 20; s++) flex.push_back(s);
    map_context(0, 34, flex, 9062.0);
    map_context(0, 59, '{43}, 454.0);
    set_rate(34, ppm(9062.0, 23.0));
    set_rate(59, ppm(454.0, 86.0));
    wait_multiframes(4);
    check_running(34);
    check_running(59);

    outage_garble = 3;
    outage_garble_index = 79;
    relock_outage(14, 5, '{34, 59}, '{4.2, 84.2});
    outage_garble_index = 79;
    relock_outage(50, 3, '{34, 59}, '{4.2, 84.2});
    garble_skip[0] = 1'b1;
    outage_garble_index = 79;
    relock_outage(14, 5, '{34, 59}, '{4.2, 84.2});
    garble_skip[0] = 1'b0;
    outage_garble = 0;
    outage_garble_index = -1;
    $display("RESULT port 0 foreign words %0d, returns to server failure: context 34 %0d, 59 %0d",
             foreign_words[0], sf_returns[0][34], sf_returns[0][59]);
  endtask

  // Port 0 stops for whole frames under SF, as a line in LOS does, so the delay line keeps the
  // words written before the stop. Once the line returns, none of them may leave, because they are
  // older than every word that the stop has cost. A context has at most 479 x slots / 80 words in
  // the delay line, and the stop costs it about 6 words per slot and frame.
  bit freeze_watch;
  int unsigned freeze_last_seq[CONTEXTS];  // last word delivered before the line returned
  int unsigned freeze_bound[CONTEXTS];
  int unsigned freeze_late[CONTEXTS];
  int unsigned freeze_fresh[CONTEXTS];

  always @(posedge clk) begin
    int c;
    int unsigned seq;
    if (rst_n && gdm_tbuf_valid[0] && !is_ais_word(gdm_tbuf_word[0].data)) begin
      c   = int'(gdm_tbuf_word[0].ctx);
      seq = gdm_tbuf_word[0].data[191:160];
      if (!freeze_watch) begin
        freeze_last_seq[c] = seq;
      end else if (seq <= freeze_last_seq[c] + freeze_bound[c]) begin
        freeze_late[c]++;
        fail_check($sformatf("port 0 context %0d: word %0d from before the stop delivered after it",
                             c, seq));
      end else begin
        freeze_fresh[c]++;
      end
    end
  end

  task automatic los_freeze(input int start_frame, input int frames, input int ctx_list[$],
                            input int slot_list[$]);
    foreach (ctx_list[i]) begin
      freeze_bound[ctx_list[i]] = (479 * slot_list[i] + 79) / 80;
      freeze_late[ctx_list[i]]  = 0;
      freeze_fresh[ctx_list[i]] = 0;
    end
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == ODU_ROW_WORD[3]
        && line_frame_mf == start_frame));
    sf_force[0]  = 1'b1;
    drop_left[0] = frames;
    @(posedge clk iff (drop_left[0] == 0 && !dropping[0]));
    sf_force[0]  = 1'b0;
    freeze_watch = 1'b1;
    wait_multiframes(3);
    freeze_watch = 1'b0;
    foreach (ctx_list[i]) begin
      check_running(ctx_list[i]);
      if (freeze_fresh[ctx_list[i]] == 0) begin
        fail_check($sformatf("context %0d: no word after the stop", ctx_list[i]));
      end
      $display("RESULT stop of %0d frames from frame %0d: context %0d late words %0d, fresh %0d",
               frames, start_frame, ctx_list[i], freeze_late[ctx_list[i]],
               freeze_fresh[ctx_list[i]]);
    end
  endtask

  task automatic run_gdm_losfreeze();
    int odu2[$];
    for (int s = 40; s < 48; s++) odu2.push_back(s);
    map_context(0, 5, '{10}, 454.0);
    map_context(0, 6, '{20, 21}, 911.82);
    map_context(0, 7, odu2, 3662.65);
    set_rate(5, ppm(454.0, 100.0));
    set_rate(6, ppm(911.82, -100.0));
    set_rate(7, ppm(3662.65, 40.0));
    wait_multiframes(4);
    for (int c = 5; c <= 7; c++) check_running(c);

    los_freeze(30, 12, '{5, 6, 7}, '{1, 2, 8});
    los_freeze(12, 70, '{5, 6, 7}, '{1, 2, 8});
  endtask

  // The far end restarts inside a frame at a given word, so the rest of that frame and the next
  // frames carry another stream. The frame start after the restart shows neither FAS nor MFAS,
  // and neither that frame nor the one in which the restart happened may deliver a word. Every
  // context fails on the port and relocks once the stream is back.
  task automatic far_end_restart(input int frame, input int word, input int frames,
                                 input int ctx_list[$]);
    logic [CONTEXTS-1:0] failed;
    int unsigned foreign_before;
    foreign_before = foreign_words[0];
    failed = '0;
    @(posedge clk iff (gmx_ltx_valid && gmx_ltx_word.index == 1 && line_frame_mf == frame));
    restart_skip[0] = frames;
    restart_word[0] = word;
    line_blind[0] = 1'b1;
    do begin
      @(posedge clk);
      failed |= gdm_ctx_sf[0];
    end while (restart_word[0] >= 0 || restarting[0] || skip_left[0] > 0);

    // The skew line and the delay line still hold words of the other stream
    repeat (3 * ODU_WORDS) begin
      @(posedge clk);
      failed |= gdm_ctx_sf[0];
    end
    line_blind[0] = 1'b0;
    wait_multiframes(3);
    foreach (ctx_list[i]) begin
      if (!failed[ctx_list[i]]) begin
        fail_check($sformatf("context %0d not failed on a far-end restart", ctx_list[i]));
      end
      check_running(ctx_list[i]);
    end
    $display("RESULT far-end restart at frame %0d word %0d, %0d frames missed: foreign words %0d",
             frame, word, frames, foreign_words[0] - foreign_before);
  endtask

  task automatic run_gdm_restart();
    int flex[$];
    for (int s = 1; s <= 20; s++) flex.push_back(s);
    map_context(0, 9, flex, 9062.0);
    map_context(0, 68, '{22}, 454.0);
    map_context(0, 70, '{50, 51}, 911.82);
    set_rate(9, ppm(9062.0, -91.0));
    set_rate(68, ppm(454.0, 100.0));
    set_rate(70, ppm(911.82, -100.0));
    wait_multiframes(4);
    check_running(9);
    check_running(68);
    check_running(70);

    // An errored MFAS alone, in a frame that follows the last good one, keeps every stored JC
    mfas_error_frame[0] = 40;
    wait_multiframes(3);
    check_running(9);
    check_running(68);
    check_running(70);

    far_end_restart(30, 400, 3, '{9, 68, 70});
    far_end_restart(60, 100, 2, '{9, 68, 70});
    far_end_restart(79, 460, 4, '{9, 68, 70});

    // A far end that comes back after a gap with its index further on and its MFAS elsewhere
    outage_mfas_step = 37;
    relock_outage(30, 6, '{9, 68, 70}, '{4.2, 84.2, 42.0});
    outage_mfas_step = 0;
  endtask

  initial begin
    csr_gmx_cfg = '0;
    csr_gmx_cfg.ais_idle_cycles = 16'd2000;
    for (int p = 0; p < PORTS; p++) begin
      sf_force[p] = 1'b0;
      corrupt_announce[p] = 0;
      corrupt_jc3_frame[p] = -1;
      force_jc_frame[p] = -1;
      row4_ais[p] = 1'b0;
      drop_left[p] = 0;
      dropping[p] = 1'b0;
      garble_left[p] = 0;
      garble_index[p] = -1;
      garbling[p] = 1'b0;
      garble_sf[p] = 1'b0;
      garble_skip[p] = 1'b0;
      sf_random[p] = 1'b0;
      restart_word[p] = -1;
      restart_skip[p] = 0;
      restarting[p] = 1'b0;
      skip_left[p] = 0;
      mfas_offset[p] = '0;
      mfas_error_frame[p] = -1;
      mfas_erroring[p] = 1'b0;
      line_blind[p] = 1'b0;
      relocking[p] = 1'b0;
      foreign_words[p] = 0;
    end
    for (int c = 0; c < CONTEXTS; c++) begin
      step[c] = 0;
      stopped[c] = 1'b0;
      max_fill[c] = 0;
      hold_chance[c] = 0;
      hold_left[c] = 0;
      clock_on[c] = 1'b0;
      ais_frames[c] = 0;
      ais_pos[c] = 0;
      line_syncs[c] = 0;
      for (int p = 0; p < PORTS; p++) begin
        sf_returns[p][c] = 0;
        flag_gap[p][c] = -1;
        flywheel_flags[p][c] = 0;
        first_flag_frame[p][c] = 0;
        first_word_frame[p][c] = 0;
      end
    end
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < SLOTS; s++) tb_slot_ctx[b][s] = -1;
      for (int c = 0; c < CONTEXTS; c++) begin
        tb_enable[b][c] = 1'b0;
        tb_slots[b][c]  = 0;
        tb_first[b][c]  = 0;
      end
    end
    reset_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "mixed";
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    pull_enable = 1'b1;
    case (test_name)
      "mixed": run_mixed();
      "flex80": run_flex80();
      "cmrange": run_cm_range();
      "bank": run_bank();
      "bank_rewrite": run_bank_rewrite();
      "gdm_reset": run_gdm_reset();
      "bank_ais": run_bank_ais();
      "gdm_realign": run_gdm_realign();
      "gdm_recover": run_gdm_recover();
      "gdm_slip": run_gdm_slip();
      "gdm_relock": run_gdm_relock();
      "gdm_jckeep": run_gdm_jckeep();
      "gdm_failgate": run_gdm_failgate();
      "gdm_los79": run_gdm_los79();
      "gdm_restart": run_gdm_restart();
      "gdm_losfreeze": run_gdm_losfreeze();
      "gdm_jcfix": run_gdm_jcfix();
      "gdm_jcdouble": run_gdm_jcdouble();
      "gdm_jcoof": run_gdm_jcoof();
      "gdm_jcfec": run_gdm_jcfec();
      "carrier": run_carrier();
      "carrier_change": run_carrier_change();
      "start": run_start();
      "idle": run_idle();
      "settle": run_settle();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    for (int p = 0; p < PORTS; p++) begin
      $display("RESULT port %0d demapped words checked %0d, frame starts %0d", p, port_words[p],
               sof_words[p]);
    end
    $display("RESULT multiframe word counts checked against Cm: %0d, Cm reports checked: %0d",
             cm_checks, cm_report_checks);
    $display("RESULT ingress reads of an empty context: %0d", underflow_reads);
    if (cm_checks == 0) fail_check("no multiframe count was checked");
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
