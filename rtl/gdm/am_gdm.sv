// GMP demapper of one receive port, with multiframe, bank and JC tracking.
// verilog_format: off
// Both ports demap alike, so PORT only names the instance.
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
// verilog_format: on
module am_gdm
  import am_pkg::*;
#(
    parameter bit PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // ODU4 FROM OVERHEAD MONITOR
    input logic         ohm_gdm_valid,
    input am_odu_word_t ohm_gdm_word,
    input logic         ohm_gdm_sf,

    // TABLES
    input logic       csr_tbl_wr_valid,
    input am_tbl_wr_t csr_tbl_wr,
    input logic       gmx_gdm_bank,

    // DEMAPPED CONTEXTS
    output logic                        gdm_tbuf_valid,
    output am_ctx_word_t                gdm_tbuf_word,
    output logic                        gdm_pace_cm_valid,
    output am_cm_evt_t                  gdm_pace_cm,
    output logic         [CONTEXTS-1:0] gdm_ctx_sf,

    // STATUS AND EVENTS
    output am_gdm_status_t gdm_csr_status,
    output logic           gdm_csr_evt_valid,
    output am_gdm_evt_t    gdm_csr_evt
);

  localparam logic [WORD_W-1:0] ROW2_WORD = ODU_ROW_WORD[1];
  localparam logic [WORD_W-1:0] ROW3_WORD = ODU_ROW_WORD[2];
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam logic [MF_W-1:0] LAST_MF = MF_W'(MF_FRAMES - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [1:0] AGREE_FRAMES = 2'd3;
  localparam logic [15:0] STALE_JC_CYCLES = 16'((MF_FRAMES - 1) * ODU_WORDS);  // 79 frames

  // Slot of payload word 0 in each frame of the multiframe, (477 f) mod 80
  function automatic logic [MF_FRAMES-1:0][SLOT_W-1:0] frame_slot_table();
    logic [MF_FRAMES-1:0][SLOT_W-1:0] table_out;
    int unsigned slot;
    slot = 0;
    for (int unsigned f = 0; f < MF_FRAMES; f++) begin
      table_out[f] = SLOT_W'(slot);
      slot = (slot + PAYLOAD_WORDS) % SLOTS;
    end
    return table_out;
  endfunction

  localparam logic [MF_FRAMES-1:0][SLOT_W-1:0] FRAME_SLOT = frame_slot_table();

  function automatic logic [MF_W-1:0] mf_inc(input logic [MF_W-1:0] mf);
    return (mf == LAST_MF) ? '0 : mf + 1'b1;
  endfunction

  // TABLE COPY
  am_slot_entry_t [1:0][SLOTS-1:0] tbl_slot;
  am_gmx_ctx_t [1:0][CONTEXTS-1:0] tbl_ctx;

  am_gmx_tbl u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr      (csr_tbl_wr),
      .tbl_slot        (tbl_slot),
      .tbl_ctx         (tbl_ctx)
  );

  // INPUT REGISTER
  logic in_valid_q;
  logic in_sf_q;
  logic in_skip_q;
  logic in_unaligned_q;
  logic [7:0] in_mfas_q;
  logic [WORD_W-1:0] idx;
  logic [WORD_BITS-1:0] cur;
  logic sf_q;
  logic fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_sf_q <= 1'b0;
      in_skip_q <= 1'b0;
      in_unaligned_q <= 1'b0;
      in_mfas_q <= '0;
      idx <= '0;
      cur <= '0;
      sf_q <= 1'b1;
    end else begin
      in_valid_q <= ohm_gdm_valid;
      sf_q <= ohm_gdm_sf;
      if (ohm_gdm_valid) begin
        in_sf_q <= ohm_gdm_word.sf;
        in_skip_q <= ohm_gdm_word.skip;
        in_unaligned_q <= ohm_gdm_word.unaligned;
        in_mfas_q <= ohm_gdm_word.mfas;
        idx <= ohm_gdm_word.index;
        cur <= ohm_gdm_word.data;
      end
    end
  end

  // A frame without FAS and MFAS fails the port for as long as its words arrive
  assign fail = sf_q || (in_valid_q && (in_sf_q || in_skip_q));

  // FRAME STATUS
  // Both flags collect over every cycle of a frame, not only over its words, so a loss of
  // signal between two words of a frame still marks the words after it.
  logic untrusted;
  logic frame_word0;
  logic frame_bad_q;  // overhead of this frame not to be trusted
  logic frame_bad;
  logic frame_fail_q;  // port failed since word 0, so the payload is not delivered
  logic frame_fail;

  assign untrusted = fail || (in_valid_q && in_unaligned_q);
  assign frame_word0 = in_valid_q && (idx == '0);
  assign frame_bad = (frame_bad_q && !frame_word0) || untrusted;
  assign frame_fail = (frame_fail_q && !frame_word0) || fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_bad_q  <= 1'b1;
      frame_fail_q <= 1'b1;
    end else begin
      frame_bad_q  <= frame_bad;
      frame_fail_q <= frame_fail;
    end
  end

  // PAYLOAD EXTRACTION
  logic [WORD_BITS-LANE_BITS-1:0] prev_q;  // last three lanes of the previous word
  logic [WORD_BITS-1:0] payload;

  always_comb begin
    if (idx <= ROW2_WORD) begin
      payload = {prev_q, cur[255:192]};
    end else if (idx == ROW2_WORD + 1'b1) begin
      payload = {prev_q[191:128], prev_q[63:0], cur[255:128]};
    end else if (idx < ROW3_WORD) begin
      payload = {prev_q[127:0], cur[255:128]};
    end else if (idx == ROW3_WORD) begin
      payload = {prev_q[127:0], cur[191:64]};
    end else if (idx < ROW4_WORD) begin
      payload = {prev_q[63:0], cur[255:64]};
    end else if (idx == ROW4_WORD) begin
      payload = {prev_q[63:0], cur[255:128], cur[63:0]};
    end else begin
      payload = cur;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
    end else if (in_valid_q) begin
      prev_q <= cur[WORD_BITS-LANE_BITS-1:0];
    end
  end

  // MULTIFRAME AND BANK
  logic [MF_W-1:0] mf_q;
  logic [MF_W-1:0] mf_next_q;
  logic [MF_W-1:0] prev_index_q;
  logic prev_index_ok_q;
  logic bank_rx_q;
  logic bank_next_q;
  logic cand_q;
  logic [1:0] agree_q;
  logic locked_q;
  logic hold_q;
  logic [7:0] jc1_q;
  logic [7:0] jc2_q;
  logic [7:0] jc3_q;

  logic at_mf_byte;
  logic [7:0] mf_byte;
  logic [MF_W-1:0] rx_index;
  logic maint;
  logic index_in_range;
  logic frame_good;
  logic [1:0] agree_new;
  logic cand_new;
  logic index_trusted;
  logic [MF_W-1:0] frame_index;
  logic realign;

  assign at_mf_byte = in_valid_q && (idx == ROW4_WORD);
  assign mf_byte = cur[71:64];
  assign rx_index = mf_byte[MF_W-1:0];
  // ODU4 AIS, OCI or LCK fill the whole row 4 overhead lane
  assign maint = (cur[127:64] == {8{AIS_BYTE}}) || (cur[127:64] == {8{OCI_BYTE}})
      || (cur[127:64] == {8{LCK_BYTE}});
  assign index_in_range = (rx_index <= LAST_MF);
  assign frame_good = !frame_bad && !maint && prev_index_ok_q && (rx_index == mf_inc(prev_index_q));

  // A frame is decoded with its own received index whenever its multiframe byte can be trusted,
  // and with the flywheel value otherwise. An index that does not follow the flywheel leaves the
  // GMP positions of the interrupted multiframe unknown, so delivery pauses until the next
  // multiframe start.
  assign index_trusted = !frame_bad && !maint && index_in_range;
  assign frame_index = index_trusted ? rx_index : mf_q;
  assign realign = at_mf_byte && index_trusted && (rx_index != mf_q);

  always_comb begin
    if (frame_good && (agree_q != '0) && (mf_byte[7] == cand_q)) begin
      cand_new  = cand_q;
      agree_new = (agree_q == AGREE_FRAMES) ? agree_q : agree_q + 1'b1;
    end else if (frame_good) begin
      cand_new  = mf_byte[7];
      agree_new = 2'd1;
    end else begin
      cand_new  = cand_q;
      agree_new = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mf_q <= '0;
      mf_next_q <= '0;
      prev_index_q <= '0;
      prev_index_ok_q <= 1'b0;
      jc1_q <= '0;
      jc2_q <= '0;
      jc3_q <= '0;
    end else if (in_valid_q) begin
      if (idx == '0) begin
        mf_q <= mf_next_q;
        jc1_q <= cur[199:192];
      end
      if (idx == ROW2_WORD) begin
        jc2_q <= cur[71:64];
      end
      if (idx == ROW3_WORD) begin
        jc3_q <= cur[199:192];
      end
      if (idx == ROW4_WORD) begin
        mf_q <= frame_index;
        prev_index_q <= rx_index;
        prev_index_ok_q <= !frame_bad && !maint && index_in_range;
        mf_next_q <= mf_inc(frame_index);
      end
    end
  end

  // Bank acceptance after 3 agreeing good frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_rx_q <= 1'b0;
      bank_next_q <= 1'b0;
      cand_q <= 1'b0;
      agree_q <= '0;
      locked_q <= 1'b0;
      hold_q <= 1'b1;
    end else if (fail) begin
      bank_rx_q <= gmx_gdm_bank;
      bank_next_q <= gmx_gdm_bank;
      agree_q <= '0;
      locked_q <= 1'b0;
      hold_q <= 1'b1;
    end else if (at_mf_byte) begin
      if (frame_index == '0) begin
        bank_rx_q <= bank_next_q;
        if (locked_q) begin
          hold_q <= 1'b0;
        end
      end else if (realign) begin
        hold_q <= 1'b1;
      end
      cand_q  <= cand_new;
      agree_q <= agree_new;
      if (agree_new == AGREE_FRAMES) begin
        bank_next_q <= cand_new;
        locked_q <= 1'b1;
      end
    end
  end

  // JC STORE
  logic [MF_FRAMES-1:0][23:0] jc_store_q;
  logic [MF_FRAMES-1:0] jc_store_valid_q;
  logic scan_active_q;
  logic [MF_W-1:0] scan_frame_q;

  logic [15:0] fail_cycles_q;
  logic [MF_W-1:0] good_index_q;  // index of the last good frame
  logic [7:0] good_mfas_q;  // and its MFAS
  logic good_store;
  logic [7:0] mfas_step;
  logic [MF_W-1:0] index_step;
  logic stale;
  logic jc_flush;

  // A line that stops for a multiframe, or comes back in another multiframe, gets no scan for the
  // frames it lost, so their JC would reach the next scan as the Cm of a later multiframe. The
  // store is emptied instead. A shorter failure keeps the JC of its own multiframe.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_cycles_q <= '0;
    end else if (!fail) begin
      fail_cycles_q <= '0;
    end else if (fail_cycles_q != STALE_JC_CYCLES) begin
      fail_cycles_q <= fail_cycles_q + 1'b1;
    end
  end

  // A line framer on its old phase passes random words without SF after a short loss, so a
  // trusted index can be noise. Only good frames write the store, and a gap is judged at the
  // first good frame against the last one before it. The far end steps MFAS and the index
  // together, so across a gap inside one multiframe both move by the same amount. A lower index
  // or any other step means the line came back in a later multiframe or from a far end that
  // restarted, and the JC held belong to neither. A frame that follows the last good one is no
  // gap, so an errored MFAS alone never empties the store.
  assign good_store = at_mf_byte && frame_good;
  assign mfas_step = in_mfas_q - good_mfas_q;
  assign index_step = rx_index - good_index_q;
  assign stale = (rx_index != mf_inc(good_index_q))
      && ((rx_index <= good_index_q) || (mfas_step != {1'b0, index_step}));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_index_q <= '0;
      good_mfas_q  <= '0;
    end else if (good_store) begin
      good_index_q <= rx_index;
      good_mfas_q  <= in_mfas_q;
    end
  end

  assign jc_flush = (fail_cycles_q == STALE_JC_CYCLES) || (good_store && stale);

  for (genvar f = 0; f < MF_FRAMES; f++) begin : g_jc
    localparam logic [MF_W-1:0] FRAME = MF_W'(f);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jc_store_q[f] <= '0;
        jc_store_valid_q[f] <= 1'b0;
      end else if (good_store && (rx_index == FRAME)) begin
        jc_store_q[f] <= {jc1_q, jc2_q, jc3_q};
        jc_store_valid_q[f] <= 1'b1;
      end else if (jc_flush || (scan_active_q && (scan_frame_q == FRAME))) begin
        jc_store_valid_q[f] <= 1'b0;
      end
    end
  end

  // JC SCAN
  logic scan_start;
  logic [CONTEXTS-1:0][CM_W-1:0] cm_next_q;
  logic [CONTEXTS-1:0][CM_W-1:0] gap_next_q;
  logic [CONTEXTS-1:0] cm_next_valid_q;

  // A frame that moves the count gets no scan, so a random index 79 after a loss cannot empty
  // the store
  assign scan_start = at_mf_byte && (frame_index == LAST_MF) && !realign;

  am_gdm_scan u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .scan_start       (scan_start),
      .mf_realign       (realign),
      .port_fail        (fail),
      .bank_locked      (locked_q),
      .bank_next        (bank_next_q),
      .jc_store         (jc_store_q),
      .jc_store_valid   (jc_store_valid_q),
      .tbl_slot         (tbl_slot),
      .tbl_ctx          (tbl_ctx),
      .scan_active_q    (scan_active_q),
      .scan_frame_q     (scan_frame_q),
      .cm_next_q        (cm_next_q),
      .gap_next_q       (gap_next_q),
      .cm_next_valid_q  (cm_next_valid_q),
      .gdm_pace_cm_valid(gdm_pace_cm_valid),
      .gdm_pace_cm      (gdm_pace_cm),
      .gdm_csr_evt_valid(gdm_csr_evt_valid),
      .gdm_csr_evt      (gdm_csr_evt)
  );

  // FRAME RECORD
  // Index, bank and delivery of the frame whose multiframe byte was read last. The delayed
  // payload takes it at its first word, and a frame that finds none is not delivered. A far end
  // that restarts inside a frame shows only at the next frame start, so a frame is also dropped
  // when the word 0 after it arrives failed or without FAS and MFAS.
  logic record_valid_q;
  logic [MF_W-1:0] record_index_q;
  logic record_bank_q;
  logic record_deliver_q;
  logic record_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_index_q <= '0;
      record_bank_q <= 1'b0;
      record_deliver_q <= 1'b0;
    end else if (at_mf_byte) begin
      record_valid_q <= 1'b1;
      record_index_q <= frame_index;
      record_bank_q <= (frame_index == '0) ? bank_next_q : bank_rx_q;
      record_deliver_q <= !fail && ((frame_index == '0) ? locked_q : !hold_q && !realign);
    end else if (frame_word0 && fail) begin
      record_deliver_q <= 1'b0;
    end else if (record_take) begin
      record_valid_q <= 1'b0;
    end
  end

  // PAYLOAD DELAY
  // A line that stops sending (LOS) freezes the delay line, and its words would leave long after
  // their time once the line returns. They are dropped when the port has failed for two frames.
  // Words flowing through a failure have left by then, because the line holds 479 of them.
  localparam logic [15:0] DELAY_FLUSH_CYCLES = 16'(2 * ODU_WORDS);

  logic delay_flush;
  logic delay_dec_valid_q;
  logic [WORD_BITS-1:0] delay_dec_data_q;
  logic delay_dec_first_q;
  logic delay_dec_fail_q;

  am_gdm_delay u_delay (
      .clk              (clk),
      .rst_n            (rst_n),
      .pay_delay_valid  (in_valid_q && (idx != '0)),
      .pay_delay_data   (payload),
      .pay_delay_first  (idx == 9'd1),
      .pay_delay_fail   (frame_fail),
      .pay_delay_flush  (delay_flush),
      .delay_dec_valid_q(delay_dec_valid_q),
      .delay_dec_data_q (delay_dec_data_q),
      .delay_dec_first_q(delay_dec_first_q),
      .delay_dec_fail_q (delay_dec_fail_q)
  );

  // DELAYED FRAME POSITION
  logic [SLOT_W-1:0] pay_slot_q;
  logic pay_bank_q;
  logic pay_deliver_q;
  logic [SLOT_W-1:0] pay_slot;
  logic pay_bank;
  logic pay_deliver;
  logic pay_mf_start;

  assign delay_flush = fail && (fail_cycles_q == DELAY_FLUSH_CYCLES);
  assign record_take = delay_dec_valid_q && delay_dec_first_q;

  always_comb begin
    pay_slot = (pay_slot_q == LAST_SLOT) ? '0 : pay_slot_q + 1'b1;
    pay_bank = pay_bank_q;
    pay_deliver = pay_deliver_q;
    pay_mf_start = 1'b0;
    if (record_take) begin
      pay_slot = FRAME_SLOT[record_index_q];
      pay_bank = record_bank_q;
      pay_deliver = record_valid_q && record_deliver_q;
      pay_mf_start = record_valid_q && (record_index_q == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pay_slot_q <= '0;
      pay_bank_q <= 1'b0;
      pay_deliver_q <= 1'b0;
    end else if (delay_dec_valid_q) begin
      pay_slot_q <= pay_slot;
      pay_bank_q <= pay_bank;
      pay_deliver_q <= pay_deliver;
    end
  end

  // PER-CONTEXT DECODE
  // Each word is gated by the port state it was written under, because the port may have failed
  // or recovered in the time it spent in the delay line.
  logic [CONTEXTS-1:0] lo_locked;
  logic pay_fail;

  assign pay_fail = delay_dec_valid_q && delay_dec_fail_q;

  am_gdm_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .pay_valid     (delay_dec_valid_q),
      .pay_data      (delay_dec_data_q),
      .pay_slot      (pay_slot),
      .pay_bank      (pay_bank),
      .pay_mf_start  (pay_mf_start),
      .pay_deliver   (pay_deliver && !pay_fail),
      .pay_fail      (pay_fail),
      .tbl_slot      (tbl_slot),
      .tbl_ctx       (tbl_ctx),
      .cm_next       (cm_next_q),
      .gap_next      (gap_next_q),
      .cm_next_valid (cm_next_valid_q),
      .dec_tbuf_valid(gdm_tbuf_valid),
      .dec_tbuf_word (gdm_tbuf_word),
      .dec_lo_locked (lo_locked)
  );

  // BANK IN USE
  // The status follows the words leaving the decoder rather than the multiframe byte, because
  // the delay line still holds the end of the old multiframe after the flip and software may
  // rewrite that bank as soon as both ports show the new one.
  localparam int unsigned DEC_STAGES = 3;  // decoder stages ahead of its output register

  logic [DEC_STAGES-1:0] dec_valid_q;
  logic [DEC_STAGES-1:0] dec_bank_q;
  logic bank_used_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_valid_q <= '0;
      dec_bank_q  <= '0;
      bank_used_q <= 1'b0;
    end else begin
      dec_valid_q <= {dec_valid_q[DEC_STAGES-2:0], delay_dec_valid_q};
      dec_bank_q  <= {dec_bank_q[DEC_STAGES-2:0], pay_bank};
      if (fail) begin
        bank_used_q <= gmx_gdm_bank;
      end else if (dec_valid_q[DEC_STAGES-1]) begin
        bank_used_q <= dec_bank_q[DEC_STAGES-1];
      end
    end
  end

  // CONTEXT SERVER FAILURE
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_sf
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        gdm_ctx_sf[c] <= 1'b0;
      end else begin
        gdm_ctx_sf[c] <= tbl_ctx[bank_rx_q][c].enable
            && (fail || hold_q || (!tbl_ctx[bank_rx_q][c].sub && !lo_locked[c]));
      end
    end
  end

  assign gdm_csr_status.bank = bank_used_q;
  assign gdm_csr_status.bank_locked = locked_q;
  assign gdm_csr_status.mf_index = mf_q;

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
