// Transmit AMP mux, building carrier words on the mapper's buffer reads.
module am_amp_mux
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
    input logic                                          gmx_tx_bank,

    // MAPPER READS
    input  logic                        gmx_amp_rd_valid,
    input  am_amp_rd_t                  gmx_amp_rd,
    input  logic         [CONTEXTS-1:0] gmx_amp_idle,
    output logic                        amp_gmx_rd_valid,
    output am_ctx_word_t                amp_gmx_rd_word,

    // INGRESS BUFFER
    output logic                                    amp_tbuf_rd_valid,
    output logic         [   CTX_W-1:0]             amp_tbuf_rd_ctx,
    input  logic                                    tbuf_amp_rd_valid,
    input  am_ctx_word_t                            tbuf_amp_rd_word,
    input  logic         [CONTEXTS-1:0][FILL_W-1:0] tbuf_amp_fill,

    // TRANSMIT INNER TAP
    output logic                         amp_looh_tap_valid,
    output am_ctx_word_t                 amp_looh_tap_word,
    output logic         [    CTX_W-1:0] amp_looh_tap_carrier,
    input  logic                         looh_amp_tap_valid,
    input  logic         [WORD_BITS-1:0] looh_amp_tap_data,

    // STATUS
    output logic [AMP_CARRIERS-1:0] mux_bank,
    output logic [AMP_CARRIERS-1:0] mux_announce,
    output logic [CONTEXTS-1:0][1:0] mux_jc,
    output logic mux_empty  // a carrier word was taken before it was decided
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam int unsigned FILL_LAG = 3;  // cycles from a buffer read to d_fill_q
  localparam int unsigned QUEUE = 8;  // decided carrier words kept per entry
  localparam int unsigned QUEUE_W = 3;
  localparam int unsigned QUEUE_LIMIT = 6;  // queued plus in generation
  localparam logic [FILL_W-1:0] MARGIN = FILL_W'(2);

  typedef struct packed {
    logic carrier;
    logic [CTX_W-1:0] ctx;
    logic [AMP_CAR_W-1:0] entry;
    logic odu3;
    logic [WORD_W-1:0] k;
    logic [7:0] mfas;
    logic [AMP_SLOT_W-1:0] f;
    logic bank;
    logic announce;
    logic lag;  // bank is not the ODU4 bank
    logic jc_lag;  // announce is not the ODU4 bank
    logic flip;  // multiframe start that takes another bank
    logic widen;  // flip from the ODU2 to the ODU3 frame format
    logic consume;
    logic [AMP_SLOT_W-1:0] slot;
    logic word0;
    logic mf_start;
  } car_t;

  // Target fill, half the page share, and fixed stuff per multiframe
  function automatic logic [FILL_W-1:0] sub_target(input logic odu3, input am_odu_kind_e sub_kind);
    if (!odu3) begin
      return FILL_W'(32'd20);
    end
    return (sub_kind == ODU2) ? FILL_W'(32'd76) : FILL_W'(32'd18);
  endfunction

  function automatic logic [AMP_POS_W-1:0] sub_fixed(input logic odu3,
                                                     input am_odu_kind_e sub_kind);
    if (!odu3) begin
      return '0;
    end
    return (sub_kind == ODU2) ? AMP_POS_W'(32'd3) : AMP_POS_W'(32'd2);
  endfunction

  // STAGE A CARRIER COUNTERS
  // Each carrier entry decides its words a few positions ahead of the mapper and queues them,
  // so a carrier word costs the mapper no more time than a buffer read. The entry with room
  // is picked round robin, one per cycle.
  logic a_valid_q;
  logic [AMP_CAR_W-1:0] a_entry_q;
  logic b_valid_q;
  logic c_valid_q;
  logic d_valid_q;
  logic [AMP_CARRIERS-1:0][QUEUE_W:0] count_q;
  logic [AMP_CAR_W-1:0] rr_q;
  logic [AMP_CARRIERS-1:0] room;
  logic pick_valid;
  logic [AMP_CAR_W-1:0] pick;
  logic [AMP_CAR_W-1:0] b_entry;
  logic [AMP_CAR_W-1:0] c_entry;
  logic [AMP_CAR_W-1:0] d_entry;

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_room
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);
    logic [2:0] deciding;

    assign deciding = 3'(a_valid_q && (a_entry_q == ENTRY)) + 3'(b_valid_q && (b_entry == ENTRY))
        + 3'(c_valid_q && (c_entry == ENTRY)) + 3'(d_valid_q && (d_entry == ENTRY));
    assign room[e] = entry_used[e] && (32'(count_q[e]) + 32'(deciding) < QUEUE_LIMIT);
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int unsigned i = AMP_CARRIERS; i > 0; i--) begin
      logic [AMP_CAR_W:0] e;
      e = {1'b0, rr_q} + (AMP_CAR_W + 1)'(i - 1);
      if (e >= (AMP_CAR_W + 1)'(AMP_CARRIERS)) begin
        e = e - (AMP_CAR_W + 1)'(AMP_CARRIERS);
      end
      if (room[e[AMP_CAR_W-1:0]]) begin
        pick_valid = 1'b1;
        pick = e[AMP_CAR_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      a_entry_q <= '0;
      rr_q <= '0;
    end else begin
      a_valid_q <= pick_valid;
      if (pick_valid) begin
        a_entry_q <= pick;
        rr_q <= (pick == AMP_CAR_W'(AMP_CARRIERS - 1)) ? '0 : pick + 1'b1;
      end
    end
  end

  logic [AMP_CARRIERS-1:0][WORD_W-1:0] k_q;
  logic [AMP_CARRIERS-1:0][7:0] mfas_q;
  logic [AMP_CARRIERS-1:0] bank_q;
  logic [AMP_CARRIERS-1:0] announce_q;
  car_t a_car;
  logic [AMP_SLOT_W-1:0] a_mask;
  logic [AMP_SLOT_W-1:0] a_payload_word;  // low bits of the payload word index
  logic [1:0] a_kind_odu3;
  logic [1:0] a_odu3;  // frame format of the carrier in each bank
  logic a_take;
  logic a_announce_ok;

  // A carrier added in the idle bank is not enabled in the bank still in force, so its kind
  // is taken from the other bank. Its multiframe then has the right length from the first frame.
  always_comb begin
    a_car.carrier = 1'b1;
    a_car.ctx = entry_ctx[a_entry_q];
    a_car.entry = a_entry_q;
    for (int unsigned b = 0; b < 2; b++) begin
      a_kind_odu3[b] = (tbl_ctx[b][a_car.ctx].kind == ODU3);
    end
    a_odu3[0] = tbl_ctx[0][a_car.ctx].enable ? a_kind_odu3[0] : a_kind_odu3[1];
    a_odu3[1] = tbl_ctx[1][a_car.ctx].enable ? a_kind_odu3[1] : a_kind_odu3[0];
    a_car.odu3 = a_odu3[bank_q[a_entry_q]];
    a_mask = a_car.odu3 ? 4'hF : 4'h3;
    a_car.k = k_q[a_entry_q];
    a_car.mfas = mfas_q[a_entry_q];
    a_car.f = a_car.mfas[AMP_SLOT_W-1:0] & a_mask;
    a_car.word0 = (a_car.k == '0);
    a_car.mf_start = a_car.word0 && (a_car.f == '0);

    // A change of frame format takes force only at MFAS mod 16 = 0, which starts a multiframe in
    // both formats. An ODU2 multiframe start in between keeps both banks as they are.
    a_take = a_car.mf_start && ((a_car.mfas[AMP_SLOT_W-1:0] == '0)
        || !(a_odu3[bank_q[a_entry_q]] || a_odu3[announce_q[a_entry_q]]));
    a_car.bank = a_take ? announce_q[a_entry_q] : bank_q[a_entry_q];
    a_car.flip = a_take && (announce_q[a_entry_q] != bank_q[a_entry_q]);
    a_car.widen = a_car.flip && !a_car.odu3 && a_odu3[announce_q[a_entry_q]];

    // An ODU2 announces an ODU3 bank only in its multiframe that ends at MFAS mod 16 = 15. Every
    // announced bank then takes force at the next multiframe start, so the JC sent with it
    // belongs to the multiframe that it governs.
    a_announce_ok = a_odu3[a_car.bank] || !a_odu3[gmx_tx_bank]
        || (a_car.mfas[AMP_SLOT_W-1:AMP_SLOT_W-2] == 2'b11);
    a_car.announce = (a_car.mf_start && a_announce_ok) ? gmx_tx_bank : announce_q[a_entry_q];
    a_car.lag = (a_car.bank != gmx_tx_bank);
    a_car.jc_lag = (a_car.announce != gmx_tx_bank);
    a_car.consume = (a_car.k != ROW4_WORD);
    a_payload_word = (a_car.k > ROW4_WORD) ? a_car.k[AMP_SLOT_W-1:0] - 1'b1
        : a_car.k[AMP_SLOT_W-1:0];
    a_car.slot = carrier_slot(a_payload_word, a_car.f, a_mask);
  end

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_carrier
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        k_q[e] <= '0;
        mfas_q[e] <= '0;
        bank_q[e] <= 1'b0;
        announce_q[e] <= 1'b0;
      end else if (alloc_valid && (alloc_entry == ENTRY)) begin
        k_q[e] <= '0;
        mfas_q[e] <= '0;
        bank_q[e] <= gmx_tx_bank;
        announce_q[e] <= gmx_tx_bank;
      end else if (a_valid_q && (a_entry_q == ENTRY)) begin
        k_q[e] <= (a_car.k == LAST_WORD) ? '0 : a_car.k + 1'b1;
        if (a_car.k == LAST_WORD) begin
          mfas_q[e] <= a_car.mfas + 1'b1;
        end
        bank_q[e] <= a_car.bank;
        announce_q[e] <= a_car.announce;
      end
    end
  end

  assign mux_bank = bank_q;
  assign mux_announce = announce_q;

  // STAGE B SLOT OWNER SEARCH
  car_t b_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_q <= '0;
    end else begin
      b_valid_q <= a_valid_q;
      if (a_valid_q) begin
        b_q <= a_car;
      end
    end
  end

  assign b_entry = b_q.entry;

  // STAGE C SUB-TRIBUTARY STATE READ
  car_t c_q;
  logic c_sub_hit;
  logic [CTX_W-1:0] c_sub;
  logic c_sub_leave;
  logic c_jc_any;
  logic [CTX_W-1:0] c_jc_sub;

  am_amp_owner u_owner (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_ctx    (tbl_ctx),
      .tbl_leave  (tbl_leave),
      .in_valid   (b_valid_q),
      .carrier_ctx(b_q.ctx),
      .slot_valid (b_q.carrier && b_q.consume),
      .slot_bank  (b_q.bank),
      .slot       (b_q.slot),
      .slot_lag   (b_q.lag),
      .jc_valid   (b_q.carrier && b_q.word0),
      .jc_bank    (b_q.announce),
      .jc_lag     (b_q.jc_lag),
      .f          (b_q.f),
      .sub_hit    (c_sub_hit),
      .sub        (c_sub),
      .sub_leave  (c_sub_leave),
      .jc_any     (c_jc_any),
      .jc_sub     (c_jc_sub)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
      c_q <= '0;
    end else begin
      c_valid_q <= b_valid_q;
      if (b_valid_q) begin
        c_q <= b_q;
      end
    end
  end

  // Per sub-tributary state
  logic [CONTEXTS-1:0][AMP_POS_W-1:0] pos_q;
  logic [CONTEXTS-1:0] stale_q;
  logic [CONTEXTS-1:0][1:0] jc_cur_q;
  logic [CONTEXTS-1:0][1:0] jc_next_q;
  am_place_mode_e [CONTEXTS-1:0] mode_q;
  logic [CONTEXTS-1:0][WORD_W-1:0] lo_word_q;
  logic [CONTEXTS-1:0][7:0] lo_mfas_q;
  logic [CONTEXTS-1:0] found_q;

  assign c_entry = c_q.entry;

  // Stage D results, forwarded to stage C
  car_t d_q;
  am_place_kind_e kind;
  logic read;
  logic d_sub_hit_q;
  logic [CTX_W-1:0] d_sub_q;
  logic d_write;
  logic [AMP_POS_W-1:0] pos_new;
  am_place_mode_e mode_new;
  logic [WORD_W-1:0] lo_word_new;
  logic [7:0] lo_mfas_new;
  logic found_clear;
  logic found_set;
  logic [CTX_W-1:0] found_set_ctx;

  logic forward;
  logic d_mf_same;
  logic [AMP_POS_W-1:0] pos_op;
  logic [1:0] jc_op;
  am_place_mode_e mode_op;
  logic [WORD_W-1:0] lo_word_op;
  logic [7:0] lo_mfas_op;
  logic found_op;

  assign forward   = d_write && (d_sub_q == c_sub);

  // A multiframe start one stage ahead has not yet marked this carrier's positions stale
  assign d_mf_same = d_valid_q && d_q.carrier && d_q.mf_start && (d_q.ctx == c_q.ctx);

  // A sub-tributary that joins the carrier at its flip starts over as ODU-AIS, whatever mode it
  // had in its earlier life
  logic c_join;

  assign c_join = c_sub_leave && !c_q.lag
      && ((c_q.mf_start && c_q.flip) || (d_mf_same && d_q.flip));

  always_comb begin
    if (c_q.mf_start) begin
      pos_op = '0;
    end else if (forward) begin
      pos_op = pos_new;
    end else if (d_mf_same || stale_q[ctx_index(c_sub)]) begin
      pos_op = '0;
    end else begin
      pos_op = pos_q[ctx_index(c_sub)];
    end
    jc_op = (c_q.mf_start || d_mf_same) ? jc_next_q[ctx_index(c_sub)] : jc_cur_q[ctx_index(c_sub)];
    if (forward) begin
      mode_op = mode_new;
    end else if (c_join) begin
      mode_op = MODE_AIS;
    end else begin
      mode_op = mode_q[ctx_index(c_sub)];
    end
    lo_word_op = forward ? lo_word_new : lo_word_q[ctx_index(c_sub)];
    lo_mfas_op = forward ? lo_mfas_new : lo_mfas_q[ctx_index(c_sub)];
    found_op = (found_q[ctx_index(c_sub)] && !(forward && found_clear)) ||
        (found_set && (found_set_ctx == c_sub));
  end

  // Reads already decided for the same sub-tributary, queued or in stage D
  logic d_push;
  logic [3:0] c_queued;

  // STAGE D POSITION AND JUSTIFICATION
  logic [3:0] d_queued_q;
  logic [AMP_POS_W-1:0] d_pos_q;
  logic [1:0] d_jc_q;
  am_place_mode_e d_mode_q;
  logic [WORD_W-1:0] d_lo_word_q;
  logic [7:0] d_lo_mfas_q;
  logic d_found_q;
  logic d_ais_req_q;
  logic [FILL_W-1:0] d_fill_q;
  logic [FILL_W-1:0] d_target_q;
  logic [AMP_POS_W-1:0] d_fixed_q;
  logic d_jc_any_q;
  logic [CTX_W-1:0] d_jc_sub_q;
  logic d_jc_ais_q;
  logic [FILL_W-1:0] d_jc_fill_q;
  logic [FILL_W-1:0] d_jc_target_q;
  logic d_leave_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
      d_q <= '0;
      d_queued_q <= '0;
      d_sub_hit_q <= 1'b0;
      d_sub_q <= '0;
      d_pos_q <= '0;
      d_jc_q <= '0;
      d_mode_q <= MODE_AIS;
      d_lo_word_q <= '0;
      d_lo_mfas_q <= '0;
      d_found_q <= 1'b0;
      d_ais_req_q <= 1'b0;
      d_fill_q <= '0;
      d_target_q <= '0;
      d_fixed_q <= '0;
      d_jc_any_q <= 1'b0;
      d_jc_sub_q <= '0;
      d_jc_ais_q <= 1'b0;
      d_jc_fill_q <= '0;
      d_jc_target_q <= '0;
      d_leave_q <= 1'b0;
    end else begin
      d_valid_q <= c_valid_q;
      if (c_valid_q) begin
        d_q <= c_q;
        d_queued_q <= c_queued;
        d_sub_hit_q <= c_sub_hit;
        d_sub_q <= c_sub;
        d_pos_q <= pos_op;
        d_jc_q <= jc_op;
        d_mode_q <= mode_op;
        d_lo_word_q <= lo_word_op;
        d_lo_mfas_q <= lo_mfas_op;
        d_found_q <= found_op;
        d_ais_req_q <= gmx_amp_idle[ctx_index(c_sub)];
        d_fill_q <= tbuf_amp_fill[ctx_index(c_sub)];
        d_target_q <= sub_target(c_q.odu3, tbl_ctx[c_q.bank][ctx_index(c_sub)].kind);
        d_fixed_q <= sub_fixed(c_q.odu3, tbl_ctx[c_q.bank][ctx_index(c_sub)].kind);
        d_jc_any_q <= c_jc_any;
        d_jc_sub_q <= c_jc_sub;
        d_jc_ais_q <= (mode_q[ctx_index(c_jc_sub)] == MODE_AIS);
        d_jc_fill_q <= tbuf_amp_fill[ctx_index(c_jc_sub)];
        d_jc_target_q <= sub_target(c_q.odu3, tbl_ctx[c_q.announce][ctx_index(c_jc_sub)].kind);
        d_leave_q <= c_sub_leave;
      end
    end
  end

  logic [FILL_LAG-3:0] issued_valid;
  logic [FILL_LAG-3:0][CTX_W-1:0] issued_sub;
  logic data_position;
  logic [3:0] in_flight;
  logic [WORD_W-1:0] lo_word_use;

  assign d_entry = d_q.entry;
  assign d_write = d_valid_q && d_sub_hit_q;
  assign d_push  = d_valid_q;

  // Positions 0 to F-1 are fixed stuff, F is NJO and F+1 is PJO
  always_comb begin
    data_position = d_sub_hit_q;
    if (d_pos_q < d_fixed_q) begin
      data_position = 1'b0;
    end else if (d_pos_q == d_fixed_q) begin
      data_position = d_sub_hit_q && (d_jc_q == JC_NJO_DATA);
    end else if (d_pos_q == d_fixed_q + 1'b1) begin
      data_position = d_sub_hit_q && (d_jc_q != JC_PJO_STUFF);
    end
  end

  assign pos_new = d_pos_q + 1'b1;

  // The buffer counts a read in its fill from the second cycle after it, so d_fill_q already
  // holds every read FILL_LAG or more cycles old, and d_queued_q still holds the read of the
  // cycle before. Only the reads in between are added, because a read counted twice sends a fill
  // word while the buffer holds a word.
  always_comb begin
    in_flight = d_queued_q;
    for (int unsigned k = 0; k < FILL_LAG - 2; k++) begin
      if (issued_valid[k] && (issued_sub[k] == d_sub_q)) begin
        in_flight = in_flight + 1'b1;
      end
    end
  end

  // A sub-tributary has data positions in every carrier frame, so it never drains, like a mapper
  // context with a Cm above zero. A drain at a fixed stuff or justification position after a
  // burst that lifts the fill past the target would discard word 0 of its first frame.
  am_place u_place (
      .data_position(data_position),
      .owned        (d_sub_hit_q),
      .drain        (1'b0),
      .mode         (d_mode_q),
      .ais_req      (d_ais_req_q),
      .found        (d_found_q),
      .fill         (d_fill_q),
      .target       (d_target_q),
      .in_flight    (FILL_W'(in_flight)),
      .lo_word      (d_lo_word_q),
      .lo_mfas      (d_lo_mfas_q),
      .mode_new     (mode_new),
      .kind         (kind),
      .read         (read),
      .found_clear  (found_clear),
      .lo_word_use  (lo_word_use),
      .lo_word_new  (lo_word_new),
      .lo_mfas_new  (lo_mfas_new)
  );

  // JC for the next multiframe, nominal while the sub-tributary is in AIS
  logic [1:0] jc_decided;

  always_comb begin
    jc_decided = JC_NOMINAL;
    if (d_jc_any_q && !d_jc_ais_q) begin
      if (d_jc_fill_q >= d_jc_target_q + MARGIN) begin
        jc_decided = JC_NJO_DATA;
      end else if (d_jc_fill_q + MARGIN <= d_jc_target_q) begin
        jc_decided = JC_PJO_STUFF;
      end
    end
  end

  logic d_jc_write;
  logic d_mf_event;

  assign d_jc_write = d_valid_q && d_q.carrier && d_q.word0 && d_jc_any_q;
  assign d_mf_event = d_valid_q && d_q.carrier && d_q.mf_start;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_state
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic state_wr_en;
    logic mf_here;
    logic join_here;
    logic jc_default;

    assign state_wr_en = d_write && (d_sub_q == CTX);
    assign mf_here = d_mf_event && tbl_ctx[d_q.bank][c].sub
        && (tbl_ctx[d_q.bank][c].parent == d_q.ctx) && !(d_q.lag && tbl_leave[d_q.bank][c]);
    assign join_here = mf_here && d_q.flip && !d_q.lag && tbl_leave[d_q.bank][c];

    // The last ODU2 multiframe has no frame for carrier slots 4 to 15, so a sub-tributary that
    // starts there takes JC 00 for the first ODU3 multiframe, as each demux does
    assign jc_default = d_q.widen && (tbl_ctx[d_q.bank][c].first_slot[AMP_SLOT_W-1:2] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pos_q[c] <= '0;
        mode_q[c] <= MODE_AIS;
        lo_word_q[c] <= '0;
        lo_mfas_q[c] <= '0;
      end else if (state_wr_en) begin
        pos_q[c] <= pos_new;
        mode_q[c] <= mode_new;
        lo_word_q[c] <= lo_word_new;
        lo_mfas_q[c] <= lo_mfas_new;
      end else if (join_here) begin
        mode_q[c] <= MODE_AIS;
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
        jc_cur_q[c] <= JC_NOMINAL;
      end else if (mf_here) begin
        jc_cur_q[c] <= jc_default ? JC_NOMINAL : jc_next_q[c];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jc_next_q[c] <= JC_NOMINAL;
      end else if (d_jc_write && (d_jc_sub_q == CTX)) begin
        jc_next_q[c] <= jc_decided;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        found_q[c] <= 1'b0;
      end else if (state_wr_en && found_clear) begin
        found_q[c] <= 1'b0;
      end else if (found_set && (found_set_ctx == CTX)) begin
        found_q[c] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_jc_out
    assign mux_jc[c] = jc_cur_q[c];
  end

  // JC of each carrier's current frame
  logic [AMP_CARRIERS-1:0][1:0] jc_frame_q;

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_jc_frame
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        jc_frame_q[e] <= JC_NOMINAL;
      end else if (d_valid_q && d_q.carrier && d_q.word0 && (d_q.entry == ENTRY)) begin
        jc_frame_q[e] <= d_jc_any_q ? jc_decided : JC_NOMINAL;
      end
    end
  end

  // DESCRIPTOR QUEUES
  // A read decided for a leaving sub-tributary before the ODU4 flip is not made after it, because
  // the ingress buffer then holds the sub-tributary's new ring. The ODU4 bank is taken one cycle
  // late here, so the read path to the buffer starts at a flop of this unit.
  am_amp_desc_t push_desc;
  am_amp_late_t back;
  logic tx_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_bank_q <= 1'b0;
    end else begin
      tx_bank_q <= gmx_tx_bank;
    end
  end

  assign push_desc = '{
          kind: kind,
          read: read,
          sub: d_sub_q,
          lo_word: lo_word_use,
          lo_mfas: d_lo_mfas_q,
          announce: d_q.announce,
          odu3: d_q.odu3
      };

  am_amp_queue #(
      .QUEUE   (QUEUE),
      .QUEUE_W (QUEUE_W),
      .FILL_LAG(FILL_LAG)
  ) u_queue (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctx_entry        (ctx_entry),
      .entry_ctx        (entry_ctx),
      .alloc_valid      (alloc_valid),
      .alloc_entry      (alloc_entry),
      .push_valid       (d_push),
      .push_entry       (d_q.entry),
      .push_desc        (push_desc),
      .push_leave       (d_leave_q),
      .push_bank        (d_q.bank),
      .tx_bank          (tx_bank_q),
      .query_entry      (c_q.entry),
      .query_sub        (c_sub),
      .query_reads      (c_queued),
      .count            (count_q),
      .issued_valid     (issued_valid),
      .issued_sub       (issued_sub),
      .gmx_amp_rd_valid (gmx_amp_rd_valid),
      .gmx_amp_rd       (gmx_amp_rd),
      .back             (back),
      .empty            (mux_empty),
      .amp_tbuf_rd_valid(amp_tbuf_rd_valid),
      .amp_tbuf_rd_ctx  (amp_tbuf_rd_ctx)
  );

  // CARRIER WORD ASSEMBLY
  am_amp_asm u_asm (
      .clk                 (clk),
      .rst_n               (rst_n),
      .back                (back),
      .found               (found_q),
      .entry_jc            (jc_frame_q),
      .tbuf_amp_rd_valid   (tbuf_amp_rd_valid),
      .tbuf_amp_rd_word    (tbuf_amp_rd_word),
      .found_set           (found_set),
      .found_set_ctx       (found_set_ctx),
      .amp_looh_tap_valid  (amp_looh_tap_valid),
      .amp_looh_tap_word   (amp_looh_tap_word),
      .amp_looh_tap_carrier(amp_looh_tap_carrier),
      .looh_amp_tap_valid  (looh_amp_tap_valid),
      .looh_amp_tap_data   (looh_amp_tap_data),
      .amp_gmx_rd_valid    (amp_gmx_rd_valid),
      .amp_gmx_rd_word     (amp_gmx_rd_word)
  );

endmodule
