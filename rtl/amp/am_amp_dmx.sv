// Receive AMP demux of one port, from carrier words to sub-tributary words.
module am_amp_dmx
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TABLES
    input am_amp_ctx_t [             1:0][ CONTEXTS-1:0] tbl_ctx,
    input logic        [             1:0][ CONTEXTS-1:0] tbl_leave,
    input logic        [    CONTEXTS-1:0][AMP_CAR_W-1:0] ctx_entry,
    input logic        [AMP_CARRIERS-1:0][    CTX_W-1:0] entry_ctx,
    input logic        [AMP_CARRIERS-1:0]                entry_used,
    input logic                                          alloc_valid,
    input logic        [   AMP_CAR_W-1:0]                alloc_entry,

    // CARRIER WORDS FROM THE DEMAPPER
    input logic                        gdm_amp_valid,
    input am_ctx_word_t                gdm_amp_word,
    input logic                        gdm_amp_bank,     // ODU4 bank of the word
    input logic         [CONTEXTS-1:0] gdm_amp_sf,
    input logic                        gdm_amp_mf_tick,  // end of an ODU4 multiframe
    input logic                        gdm_amp_cm_busy,  // the demapper reports a Cm

    // SUB-TRIBUTARIES
    output logic                        dmx_valid,
    output am_ctx_word_t                dmx_word,
    output logic                        dmx_cm_valid,
    output am_cm_evt_t                  dmx_cm,
    output logic         [CONTEXTS-1:0] dmx_ctx_sf,

    // STATUS
    output am_amp_rx_status_t [AMP_CARRIERS-1:0]      dmx_status,
    output logic              [    CONTEXTS-1:0][1:0] dmx_jc,
    output logic                                      dmx_evt
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);
  localparam logic [WORD_W-1:0] ROW2_WORD = ODU_ROW_WORD[1];
  localparam logic [WORD_W-1:0] ROW3_WORD = ODU_ROW_WORD[2];
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam logic [WORD_W-1:0] ONE_WORD = 1;
  localparam logic [WORD_W-1:0] REPLAY_OLD_WORD = ROW4_WORD + ONE_WORD;
  localparam logic [WORD_W-1:0] REPLAY_NEW_WORD = REPLAY_OLD_WORD + ONE_WORD;
  localparam logic [AMP_SLOT_W-1:0] ONE_FRAME = 1;
  localparam logic [AMP_SLOT_W-1:0] TWO_FRAMES = 2;
  localparam logic [CTX_W-1:0] LAST_CTX = CTX_W'(CONTEXTS - 1);
  localparam logic [2:0] MISS_LIMIT = 3'd5;
  localparam logic [1:0] MF_HITS = 2'd2;
  localparam logic [1:0] AGREE_FRAMES = 2'd3;

  typedef struct packed {
    logic [WORD_W-1:0] k;
    logic [7:0] mfas;
    logic [AMP_SLOT_W-1:0] f;
    logic [1:0] hits;
    logic [2:0] misses;
    logic in_mf;
    logic maint;  // AIS, OCI or LCK in the carrier's PM STAT
    logic bank;  // bank in force
    logic locked;  // an accepted bank is in force
    logic accepted;
    logic accepted_bank;
    logic cand;
    logic [1:0] agree;
    logic [1:0] jc1;
    logic [1:0] jc2;
    logic [1:0] jc;  // voted in row 3, used in row 4
    logic jc_differ;
    logic [1:0] hunt_good;  // the last two frames before multiframe, newest in bit 0
    logic [1:0][1:0] hunt_jc;
    logic [1:0] hunt_bank;
    logic [1:0] replay;  // JC of those frames still to be taken in this frame
  } car_state_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [AMP_CAR_W-1:0] entry;
    logic odu3;
    logic has_word;  // a payload word completes here
    logic [WORD_BITS-1:0] word;
    logic [AMP_SLOT_W-1:0] slot;
    logic [AMP_SLOT_W-1:0] f;
    logic bank;
    logic jc_bank;  // bank announced in this frame, valid in row 4
    logic lag;  // bank is not the ODU4 bank of the word
    logic jc_lag;  // jc_bank is not the ODU4 bank of the word
    logic flip;  // multiframe start that takes another bank
    logic widen;  // flip from the ODU2 to the ODU3 frame format
    logic deliver;
    logic mf_start;
    logic jc_valid;
    logic [1:0] jc;
  } car_t;

  function automatic logic [AMP_POS_W-1:0] sub_fixed(input logic odu3,
                                                     input am_odu_kind_e sub_kind);
    if (!odu3) begin
      return '0;
    end
    return (sub_kind == ODU2) ? AMP_POS_W'(32'd3) : AMP_POS_W'(32'd2);
  endfunction

  // STAGE X1 CARRIER STATE
  logic x1_valid_q;
  am_ctx_word_t x1_q;
  logic [AMP_CAR_W-1:0] x1_entry_q;
  logic x1_fail_q;
  logic x1_odu4_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
      x1_q <= '0;
      x1_entry_q <= '0;
      x1_fail_q <= 1'b0;
      x1_odu4_bank_q <= 1'b0;
    end else begin
      x1_valid_q <= gdm_amp_valid && ctx_valid(gdm_amp_word.ctx);
      if (gdm_amp_valid) begin
        x1_q <= gdm_amp_word;
        x1_odu4_bank_q <= gdm_amp_bank;
        x1_entry_q <= ctx_entry[ctx_index(gdm_amp_word.ctx)];
        x1_fail_q <= gdm_amp_sf[ctx_index(gdm_amp_word.ctx)];
      end
    end
  end

  car_state_t [AMP_CARRIERS-1:0] car_q;
  logic [AMP_CARRIERS-1:0][WORD_BITS-LANE_BITS-1:0] prev_q;
  car_state_t st;
  car_state_t st_new;
  logic [WORD_BITS-LANE_BITS-1:0] prev;
  logic [WORD_BITS-LANE_BITS-1:0] prev_new;
  logic [WORD_BITS-1:0] data;
  logic [LANE_BITS-1:0] oh_lane;
  logic [AMP_SLOT_W-1:0] mask;
  logic [WORD_W-1:0] k;
  logic [AMP_SLOT_W-1:0] payload_index;  // low bits of the payload word index
  logic [7:0] expected_mfas;
  logic [7:0] rx_mfas;
  logic [7:0] mf_byte;
  logic [2:0] pm_stat;
  logic good_frame;
  logic [1:0] jc3;
  logic [1:0] jc_vote;
  logic jc_differ;
  car_t x1_car;
  logic [1:0] kind_odu3;
  logic [1:0] bank_odu3;  // frame format of the carrier in each bank
  logic take;

  assign st   = car_q[x1_entry_q];
  assign prev = prev_q[x1_entry_q];
  assign data = x1_q.data;

  // A carrier added in the idle bank is not enabled in the bank its entry starts in, so its
  // kind is taken from the other bank, as in the mux. Its first multiframe then has 16 frames.
  always_comb begin
    x1_car = '0;
    x1_car.ctx = x1_q.ctx;
    x1_car.entry = x1_entry_q;
    for (int unsigned b = 0; b < 2; b++) begin
      kind_odu3[b] = (tbl_ctx[b][x1_q.ctx].kind == ODU3);
    end
    bank_odu3[0] = tbl_ctx[0][x1_q.ctx].enable ? kind_odu3[0] : kind_odu3[1];
    bank_odu3[1] = tbl_ctx[1][x1_q.ctx].enable ? kind_odu3[1] : kind_odu3[0];
    x1_car.odu3 = bank_odu3[st.bank];
    take = 1'b0;
    mask = x1_car.odu3 ? 4'hF : 4'h3;
    k = x1_q.sof ? '0 : ((st.k == LAST_WORD) ? '0 : st.k + 1'b1);
    st_new = st;
    st_new.k = k;
    prev_new = prev;
    x1_car.word = '0;
    oh_lane = '0;
    jc3 = '0;
    jc_vote = '0;
    jc_differ = 1'b0;
    good_frame = 1'b0;

    // Lane shift back around the four overhead lanes
    if (k == '0) begin
      oh_lane  = data[255:192];
      prev_new = data[191:0];
    end else if (k < ROW2_WORD) begin
      x1_car.word = {prev[191:0], data[255:192]};
      prev_new = data[191:0];
    end else if (k == ROW2_WORD) begin
      x1_car.word = {prev[191:0], data[255:192]};
      oh_lane = data[127:64];
      prev_new = {64'h0, data[191:128], data[63:0]};
    end else if (k < ROW3_WORD) begin
      x1_car.word = {prev[127:0], data[255:128]};
      prev_new = {64'h0, data[127:0]};
    end else if (k == ROW3_WORD) begin
      x1_car.word = {prev[127:0], data[191:64]};
      oh_lane = data[255:192];
      prev_new = {128'h0, data[63:0]};
    end else if (k < ROW4_WORD) begin
      x1_car.word = {prev[63:0], data[255:64]};
      prev_new = {128'h0, data[63:0]};
    end else if (k == ROW4_WORD) begin
      x1_car.word = {prev[63:0], data[255:128], data[63:0]};
      oh_lane = data[127:64];
    end else begin
      x1_car.word = data;
    end

    rx_mfas = oh_lane[39:32];
    mf_byte = oh_lane[7:0];
    pm_stat = oh_lane[58:56];
    expected_mfas = st.mfas + 1'b1;

    // Multiframe alignment at each frame start
    if (k == '0) begin
      if (st.in_mf) begin
        st_new.mfas = expected_mfas;
        if (rx_mfas == expected_mfas) begin
          st_new.misses = '0;
        end else if (st.misses == MISS_LIMIT - 1'b1) begin
          st_new.in_mf  = 1'b0;
          st_new.hits   = '0;
          st_new.misses = '0;
        end else begin
          st_new.misses = st.misses + 1'b1;
        end
      end else begin
        st_new.mfas = rx_mfas;
        if (rx_mfas == expected_mfas) begin
          st_new.hits = st.hits + 1'b1;
          if (st.hits == MF_HITS - 1'b1) begin
            st_new.in_mf  = 1'b1;
            st_new.hits   = '0;
            st_new.misses = '0;
          end
        end else begin
          st_new.hits = '0;
        end
      end
      st_new.f = st_new.mfas[AMP_SLOT_W-1:0] & mask;
      st_new.jc1 = oh_lane[1:0];

      // The two frames that brought the carrier into multiframe give their JC now, when they
      // belong to this carrier multiframe, so the first multiframe in force misses no JC
      st_new.replay = '0;
      if (!st.in_mf && st_new.in_mf) begin
        st_new.replay[1] = st.hunt_good[1] && (st_new.f >= TWO_FRAMES);
        st_new.replay[0] = st.hunt_good[0] && (st_new.f >= ONE_FRAME);
      end else if (!st_new.in_mf) begin
        st_new.hunt_good = {st.hunt_good[0], 1'b0};
        st_new.hunt_jc   = {st.hunt_jc[0], 2'b00};
        st_new.hunt_bank = {st.hunt_bank[0], 1'b0};
      end else begin
        st_new.hunt_good = '0;
      end
      x1_car.mf_start = (st_new.f == '0);

      // A change of frame format takes force only at MFAS mod 16 = 0, as in the mux
      take = x1_car.mf_start && st.accepted && ((st_new.mfas[AMP_SLOT_W-1:0] == '0)
          || !(bank_odu3[st.bank] || bank_odu3[st.accepted_bank]));
      if (take) begin
        st_new.bank   = st.accepted_bank;
        st_new.locked = 1'b1;
      end
      x1_car.flip  = x1_car.mf_start && (st_new.bank != st.bank);
      x1_car.widen = x1_car.flip && !x1_car.odu3 && bank_odu3[st_new.bank];
    end

    if (k == ROW2_WORD) begin
      st_new.jc2 = oh_lane[1:0];
    end

    // JC by bitwise majority, 10 read as 00
    if (k == ROW3_WORD) begin
      jc3 = oh_lane[1:0];
      jc_vote = (st.jc1 & st.jc2) | (st.jc1 & jc3) | (st.jc2 & jc3);
      if (jc_vote == JC_UNUSED) begin
        jc_vote = JC_NOMINAL;
      end
      st_new.jc = jc_vote;
      st_new.jc_differ = (st.jc1 != st.jc2) || (st.jc1 != jc3);
    end

    // Bank announce from good frames only
    if (k == ROW4_WORD) begin
      st_new.maint = (pm_stat == STAT_AIS) || (pm_stat == STAT_OCI) || (pm_stat == STAT_LCK);
      good_frame = !x1_fail_q && st.in_mf && (mf_byte[6:0] == {3'b000, st.f}) && !st_new.maint;
      if (!st.in_mf) begin
        st_new.hunt_good[0] = !x1_fail_q && (mf_byte[6:0] == {3'b000, st.f}) && !st_new.maint;
        st_new.hunt_jc[0]   = st.jc;
        st_new.hunt_bank[0] = mf_byte[7];
      end

      // The JC of this frame counts only once row 4 shows no maintenance signal
      x1_car.jc_valid = good_frame;
      jc_differ = good_frame && st.jc_differ;
      if (!good_frame) begin
        st_new.agree = '0;
      end else if ((st.agree != '0) && (mf_byte[7] == st.cand)) begin
        st_new.agree = (st.agree == AGREE_FRAMES) ? AGREE_FRAMES : st.agree + 1'b1;
      end else begin
        st_new.cand  = mf_byte[7];
        st_new.agree = 2'd1;
      end
      if (st_new.agree == AGREE_FRAMES) begin
        st_new.accepted = 1'b1;
        st_new.accepted_bank = st_new.cand;
      end
    end

    if (x1_fail_q) begin
      st_new.in_mf  = 1'b0;
      st_new.hits   = '0;
      st_new.misses = '0;

      st_new.hunt_good = '0;
      st_new.replay = '0;
    end

    // A maintenance signal withdraws the bank too, because the transmitter may switch meanwhile
    if (x1_fail_q || st_new.maint) begin
      st_new.agree = '0;
      st_new.accepted = 1'b0;
      st_new.locked = 1'b0;
    end

    payload_index = k[AMP_SLOT_W-1:0] - 1'b1;
    x1_car.has_word = (k != '0);
    x1_car.f = st_new.f;
    x1_car.slot = carrier_slot(payload_index, st_new.f, mask);
    x1_car.bank = st_new.bank;
    // The JC of a frame belongs to the bank that the same frame announces. The announce is
    // accepted only at the third agreeing frame, so frames 0 and 1 of the multiframe before a
    // flip would otherwise look their JC up in the old bank.
    x1_car.jc_bank = mf_byte[7];
    x1_car.deliver = st_new.locked && !st_new.maint && !x1_fail_q;
    x1_car.jc = st.jc;

    // JC replay of the hunt frames
    if (st.in_mf && !x1_fail_q && !st.maint) begin
      if ((k == REPLAY_OLD_WORD) && st.replay[1]) begin
        x1_car.jc_valid = 1'b1;
        x1_car.jc = st.hunt_jc[1];
        x1_car.jc_bank = st.hunt_bank[1];
        x1_car.f = st.f - TWO_FRAMES;
      end
      if ((k == REPLAY_NEW_WORD) && st.replay[0]) begin
        x1_car.jc_valid = 1'b1;
        x1_car.jc = st.hunt_jc[0];
        x1_car.jc_bank = st.hunt_bank[0];
        x1_car.f = st.f - ONE_FRAME;
      end
    end

    // A sub-tributary that leaves the carrier in the ODU4 bank of the word is skipped
    x1_car.lag = (x1_car.bank != x1_odu4_bank_q);
    x1_car.jc_lag = (x1_car.jc_bank != x1_odu4_bank_q);
  end

  // Carrier state, cleared while its carrier has failed
  logic [AMP_CARRIERS-1:0] car_fail;

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_carrier
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    assign car_fail[e] = entry_used[e] && gdm_amp_sf[ctx_index(entry_ctx[e])];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        car_q[e]  <= '0;
        prev_q[e] <= '0;
      end else if (alloc_valid && (alloc_entry == ENTRY)) begin
        car_q[e]  <= '0;
        prev_q[e] <= '0;
      end else if (x1_valid_q && (x1_entry_q == ENTRY)) begin
        car_q[e]  <= st_new;
        prev_q[e] <= prev_new;
      end else if (car_fail[e]) begin
        car_q[e].in_mf <= 1'b0;
        car_q[e].hits <= '0;
        car_q[e].misses <= '0;
        car_q[e].hunt_good <= '0;
        car_q[e].replay <= '0;
        car_q[e].agree <= '0;
        car_q[e].accepted <= 1'b0;
        car_q[e].locked <= 1'b0;
      end
    end

    assign dmx_status[e].bank   = car_q[e].bank;
    assign dmx_status[e].locked = car_q[e].locked;
    assign dmx_status[e].in_mf  = car_q[e].in_mf;
    assign dmx_status[e].fail   = car_fail[e] || !car_q[e].in_mf || car_q[e].maint;
  end

  // STAGE X2 SLOT OWNER SEARCH
  logic x2_valid_q;
  car_t x2_q;
  logic jc_differ_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x2_valid_q <= 1'b0;
      x2_q <= '0;
      jc_differ_q <= 1'b0;
    end else begin
      x2_valid_q  <= x1_valid_q;
      jc_differ_q <= x1_valid_q && jc_differ;
      if (x1_valid_q) begin
        x2_q <= x1_car;
      end
    end
  end

  // STAGE X3 SUB-TRIBUTARY STATE READ
  logic x3_valid_q;
  car_t x3_q;
  logic x3_sub_hit;
  logic [CTX_W-1:0] x3_sub;
  logic x3_sub_leave;
  logic x3_jc_any;
  logic [CTX_W-1:0] x3_jc_sub;

  am_amp_owner u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_ctx    (tbl_ctx),
      .tbl_leave  (tbl_leave),
      .in_valid   (x2_valid_q),
      .carrier_ctx(x2_q.ctx),
      .slot_valid (x2_q.has_word),
      .slot_bank  (x2_q.bank),
      .slot       (x2_q.slot),
      .slot_lag   (x2_q.lag),
      .jc_valid   (x2_q.jc_valid),
      .jc_bank    (x2_q.jc_bank),
      .jc_lag     (x2_q.jc_lag),
      .f          (x2_q.f),
      .sub_hit    (x3_sub_hit),
      .sub        (x3_sub),
      .sub_leave  (x3_sub_leave),
      .jc_any     (x3_jc_any),
      .jc_sub     (x3_jc_sub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x3_valid_q <= 1'b0;
      x3_q <= '0;
    end else begin
      x3_valid_q <= x2_valid_q;
      if (x2_valid_q) begin
        x3_q <= x2_q;
      end
    end
  end

  // Per sub-tributary state
  logic [CONTEXTS-1:0][AMP_POS_W-1:0] pos_q;
  logic [CONTEXTS-1:0] stale_q;
  // JC with a valid bit on top, so a sub-tributary whose JC was lost is held back
  logic [CONTEXTS-1:0][2:0] jc_cur_q;
  logic [CONTEXTS-1:0][2:0] jc_next_q;
  am_lo_frame_t [CONTEXTS-1:0] lo_q;

  logic x4_valid_q;
  car_t x4_q;
  logic x4_sub_hit_q;
  logic [CTX_W-1:0] x4_sub_q;
  logic x4_write;
  logic [AMP_POS_W-1:0] pos_new;
  am_lo_frame_t lo_new;

  logic forward;
  logic x4_mf_same;
  logic [AMP_POS_W-1:0] pos_op;
  logic [2:0] jc_op;
  am_lo_frame_t lo_op;

  assign forward = x4_write && (x4_sub_q == x3_sub);

  // A multiframe start one stage ahead has not yet marked this carrier's positions stale
  assign x4_mf_same = x4_valid_q && x4_q.mf_start && (x4_q.ctx == x3_q.ctx);

  always_comb begin
    if (forward) begin
      pos_op = pos_new;
    end else if (x4_mf_same || stale_q[ctx_index(x3_sub)]) begin
      pos_op = '0;
    end else begin
      pos_op = pos_q[ctx_index(x3_sub)];
    end
    jc_op = x4_mf_same ? jc_next_q[ctx_index(x3_sub)] : jc_cur_q[ctx_index(x3_sub)];

    // A sub-tributary that joins the carrier at its flip hunts its LO frame afresh
    if (forward) begin
      lo_op = lo_new;
    end else if (x4_mf_same && x4_q.flip && x3_sub_leave && !x3_q.lag) begin
      lo_op = '0;
    end else begin
      lo_op = lo_q[ctx_index(x3_sub)];
    end
  end

  // STAGE X4 POSITION AND LO FRAME
  logic [AMP_POS_W-1:0] x4_pos_q;
  logic [2:0] x4_jc_q;
  am_lo_frame_t x4_lo_q;
  logic [AMP_POS_W-1:0] x4_fixed_q;
  logic x4_jc_any_q;
  logic [CTX_W-1:0] x4_jc_sub_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x4_valid_q <= 1'b0;
      x4_q <= '0;
      x4_sub_hit_q <= 1'b0;
      x4_sub_q <= '0;
      x4_pos_q <= '0;
      x4_jc_q <= '0;
      x4_lo_q <= '0;
      x4_fixed_q <= '0;
      x4_jc_any_q <= 1'b0;
      x4_jc_sub_q <= '0;
    end else begin
      x4_valid_q <= x3_valid_q;
      if (x3_valid_q) begin
        x4_q <= x3_q;
        x4_sub_hit_q <= x3_sub_hit;
        x4_sub_q <= x3_sub;
        x4_pos_q <= pos_op;
        x4_jc_q <= jc_op;
        x4_lo_q <= lo_op;
        x4_fixed_q <= sub_fixed(x3_q.odu3, tbl_ctx[x3_q.bank][ctx_index(x3_sub)].kind);
        x4_jc_any_q <= x3_jc_any;
        x4_jc_sub_q <= x3_jc_sub;
      end
    end
  end

  logic data_position;
  am_lo_frame_t delin_new;
  logic delin_sof;
  logic sof;

  assign x4_write = x4_valid_q && x4_sub_hit_q;
  assign pos_new  = x4_pos_q + 1'b1;

  always_comb begin
    data_position = x4_sub_hit_q;
    if (x4_pos_q < x4_fixed_q) begin
      data_position = 1'b0;
    end else if (x4_pos_q == x4_fixed_q) begin
      data_position = x4_sub_hit_q && (x4_jc_q[1:0] == JC_NJO_DATA);
    end else if (x4_pos_q == x4_fixed_q + 1'b1) begin
      data_position = x4_sub_hit_q && (x4_jc_q[1:0] != JC_PJO_STUFF);
    end
  end

  // LO frame of the sub-tributary, restarted while the carrier does not deliver
  am_lo_delin u_delin (
      .data_word(data_position),
      .word     (x4_q.word),
      .frame    (x4_lo_q),
      .frame_new(delin_new),
      .sof      (delin_sof)
  );

  assign lo_new = x4_q.deliver ? delin_new : '0;
  assign sof = x4_q.deliver && delin_sof;

  logic emit;
  logic x4_mf_event;
  logic x4_jc_write;

  assign emit = x4_write && data_position && x4_q.deliver && x4_jc_q[2];
  assign x4_mf_event = x4_valid_q && x4_q.mf_start;
  assign x4_jc_write = x4_valid_q && x4_q.jc_valid && x4_jc_any_q;

  // Sub-tributary state write
  logic [CONTEXTS-1:0] live_q;
  logic [CONTEXTS-1:0][AMP_CAR_W-1:0] parent_entry_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_state
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic state_wr_en;
    logic mf_here;
    logic join_here;
    logic jc_default;

    assign state_wr_en = x4_write && (x4_sub_q == CTX);
    assign mf_here = x4_mf_event && tbl_ctx[x4_q.bank][c].sub
        && (tbl_ctx[x4_q.bank][c].parent == x4_q.ctx) && !(x4_q.lag && tbl_leave[x4_q.bank][c]);
    assign join_here = mf_here && x4_q.flip && !x4_q.lag && tbl_leave[x4_q.bank][c];

    // No JC is sent for carrier slots 4 to 15 before the first ODU3 multiframe, and the mux
    // takes JC 00 there. A JC lost in any other multiframe still holds the sub-tributary back.
    assign jc_default = x4_q.widen && (tbl_ctx[x4_q.bank][c].first_slot[AMP_SLOT_W-1:2] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_q[c] <= '0;
        lo_q[c] <= '0;
        live_q[c] <= 1'b0;
        parent_entry_q[c] <= '0;
      end else if (state_wr_en) begin
        pos_q[c] <= pos_new;
        lo_q[c] <= lo_new;
        live_q[c] <= 1'b1;
        parent_entry_q[c] <= x4_q.entry;
      end else if (join_here) begin
        lo_q[c] <= '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[c] <= 1'b1;
      end else if (state_wr_en) begin
        stale_q[c] <= 1'b0;
      end else if (mf_here) begin
        stale_q[c] <= 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jc_cur_q[c]  <= '0;
        jc_next_q[c] <= '0;
      end else if (x4_jc_write && (x4_jc_sub_q == CTX)) begin
        jc_next_q[c] <= {1'b1, x4_q.jc};
      end else if (mf_here) begin
        jc_cur_q[c]  <= jc_default ? {1'b1, JC_NOMINAL} : jc_next_q[c];
        jc_next_q[c] <= '0;
      end
    end

    assign dmx_jc[c] = jc_cur_q[c][1:0];
  end

  // SUB-TRIBUTARY FAILURE
  // Only a sub-tributary of the port's ODU4 bank follows its carrier, because a context made
  // direct is a GMP tributary of that port from the flip on.
  logic odu4_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odu4_bank_q <= 1'b0;
    end else begin
      odu4_bank_q <= gdm_amp_bank;
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_sf
    logic listed;
    logic [AMP_CAR_W-1:0] entry;

    assign listed = tbl_ctx[odu4_bank_q][c].enable && tbl_ctx[odu4_bank_q][c].sub;
    assign entry = parent_entry_q[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dmx_ctx_sf[c] <= 1'b0;
      end else begin
        dmx_ctx_sf[c] <= listed && live_q[c]
            && (dmx_status[entry].fail || !car_q[entry].locked || !lo_q[c].locked);
      end
    end
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dmx_valid <= 1'b0;
      dmx_word  <= '0;
    end else begin
      dmx_valid <= emit;
      if (emit) begin
        dmx_word.ctx  <= x4_sub_q;
        dmx_word.sof  <= sof;
        dmx_word.data <= x4_q.word;
      end
    end
  end

  // WORD COUNTS FOR THE PACER
  // Each count is read once per ODU4 multiframe at the same offset from the tick, so the
  // spacing of the reports stays exact. Only sub-tributaries of the ended multiframe's bank
  // report, so that a context made direct at a flip keeps the demapper's Cm alone.
  logic [CONTEXTS-1:0][CM_W-1:0] count_q;
  logic sweep_q;
  logic sweep_bank_q;
  logic [CTX_W-1:0] sweep_ctx_q;
  logic [CTX_INDEX_W-1:0] sweep_at;
  logic sweep_step;
  logic sweep_report;

  assign sweep_step = sweep_q && !gdm_amp_cm_busy;
  assign sweep_at = ctx_index(sweep_ctx_q);
  assign sweep_report = sweep_step && live_q[sweep_at] && tbl_ctx[sweep_bank_q][sweep_at].enable
      && tbl_ctx[sweep_bank_q][sweep_at].sub;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
      sweep_bank_q <= 1'b0;
      sweep_ctx_q <= '0;
    end else if (gdm_amp_mf_tick) begin
      sweep_q <= 1'b1;
      sweep_bank_q <= odu4_bank_q;
      sweep_ctx_q <= '0;
    end else if (sweep_step) begin
      sweep_q <= (sweep_ctx_q != LAST_CTX);
      sweep_ctx_q <= sweep_ctx_q + 1'b1;
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_count
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic word_here;
    logic read_here;

    assign word_here = emit && (x4_sub_q == CTX);
    assign read_here = sweep_step && (sweep_ctx_q == CTX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[c] <= '0;
      end else if (read_here) begin
        count_q[c] <= CM_W'(word_here);
      end else if (word_here) begin
        count_q[c] <= count_q[c] + 1'b1;
      end
    end
  end

  // Reported in the cycle the demapper leaves free, so the two reports share the pacer's input
  assign dmx_cm_valid = sweep_report;
  assign dmx_cm.ctx = sweep_ctx_q;
  assign dmx_cm.cm = count_q[sweep_at];

  // EVENTS
  logic [AMP_CARRIERS-1:0] fail_now;
  logic [AMP_CARRIERS-1:0] fail_q;

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_fail
    assign fail_now[e] = entry_used[e] && dmx_status[e].fail;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_q  <= '0;
      dmx_evt <= 1'b0;
    end else begin
      fail_q  <= fail_now;
      dmx_evt <= jc_differ_q || (fail_q != fail_now);
    end
  end

endmodule
