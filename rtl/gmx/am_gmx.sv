// GMP mapper of the ODU4 payload and transmit frame timebase.
module am_gmx
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TABLES AND CONTROL
    input  logic           csr_tbl_wr_valid,
    input  am_tbl_wr_t     csr_tbl_wr,
    input  logic           csr_gmx_switch_req,
    input  am_gmx_cfg_t    csr_gmx_cfg,
    output am_gmx_status_t gmx_csr_status,
    output logic           gmx_tx_bank,
    output logic           gmx_tx_switch,

    // INGRESS BUFFER, READ THROUGH THE AMP MUX
    output logic                                    gmx_tbuf_rd_valid,
    output logic         [   CTX_W-1:0]             gmx_tbuf_rd_ctx,
    output logic                                    gmx_amp_rd_carrier,
    input  logic                                    tbuf_gmx_rd_valid,
    input  am_ctx_word_t                            tbuf_gmx_rd_word,
    input  logic         [CONTEXTS-1:0][FILL_W-1:0] tbuf_gmx_fill,

    // AMP CARRIERS
    input  logic [         1:0][CONTEXTS-1:0] amp_gmx_carrier,
    output logic [CONTEXTS-1:0]               gmx_amp_idle,

    // LINE TRANSMIT
    input  logic         [PORTS-1:0] ltx_gmx_pull,
    input  logic         [PORTS-1:0] ltx_gmx_sync,
    output logic                     gmx_ltx_valid,
    output am_odu_word_t             gmx_ltx_word
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);
  localparam logic [MF_W-1:0] LAST_MF = MF_W'(MF_FRAMES - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);
  localparam logic [WORD_W-1:0] ROW2_WORD = ODU_ROW_WORD[1];
  localparam logic [WORD_W-1:0] ROW3_WORD = ODU_ROW_WORD[2];
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam int unsigned DELAY = AMP_MUX_LATENCY;  // stages from the read request to its data
  localparam int unsigned FILL_LAG = 3;  // reads not yet seen in the fill

  typedef struct packed {
    logic valid;
    logic [WORD_W-1:0] index;
    logic [7:0] mfas;
    logic [MF_W-1:0] mf;
    logic bank;
    logic announce;
    logic consume;
    logic mf_start;
    logic [SLOT_W-1:0] slot;
  } token_t;

  typedef struct packed {
    logic valid;
    logic [WORD_W-1:0] index;
    logic [7:0] mfas;
    logic [MF_W-1:0] mf;
    logic announce;
    logic consume;
  } place_t;

  typedef struct packed {
    logic valid;
    logic [WORD_W-1:0] index;
    logic [7:0] mfas;
    logic [MF_W-1:0] mf;
    logic announce;
    logic consume;
    am_place_kind_e kind;
    logic read;
    logic [CTX_W-1:0] ctx;
    logic [WORD_W-1:0] lo_word;
    logic [7:0] lo_mfas;
  } late_t;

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

  // TIMEBASE
  logic issue;
  logic [WORD_W-1:0] tb_word_q;
  logic [MF_W-1:0] tb_mf_q;
  logic [7:0] tb_mfas_q;
  logic [SLOT_W-1:0] tb_slot_q;
  logic tb_consume;
  logic tb_last_word;
  logic mf_end;
  logic bank_q;
  logic announce_q;
  logic announcing_q;  // announce_q differs from bank_q
  logic pending_q;
  logic switch_q;

  // CARRIER VIRTUAL FILL
  // A carrier holds no buffer, so its fill is a count that rises by its nominal Cm at each
  // multiframe start and falls by one for each carrier word taken. The Cm loop sees the count
  // left just before each rise, which settles at the target, because the count inside a
  // multiframe swings by a whole Cm. The count rests at the target until the carrier has carried
  // data from one multiframe start, because reads inside a first partial multiframe would
  // otherwise drain the count and hold the carrier below its rate for many multiframes.
  // A carrier of the announced bank whose slot count or nominal Cm changes at the flip starts its
  // count afresh in the first cycle of the new bank, and in the announce multiframe its Cm loop
  // takes no fill error, so the first Cm of the new bank is the new nominal. The entry compare is
  // registered in renew_q to keep it off the paths of the bank flag.
  localparam int unsigned VFILL_W = FILL_W + 2 + CM_FRAC_W;
  logic [CONTEXTS-1:0] carrier_now;
  logic [CONTEXTS-1:0] renew_q;
  logic [CONTEXTS-1:0] cm_at_nominal;  // Cm loop takes no fill error
  logic [CONTEXTS-1:0][VFILL_W-1:0] vfill_q;
  logic [CONTEXTS-1:0][FILL_W-1:0] vfill_left_q;
  logic [CONTEXTS-1:0][FILL_W-1:0] ctx_fill;
  logic [CONTEXTS-1:0] ctx_ais;
  logic [CONTEXTS-1:0] ctx_data;
  logic [CONTEXTS-1:0] vfill_settled_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_vfill
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic [FILL_W-1:0] target;
    logic taken;
    logic [VFILL_W-1:0] risen;
    logic [VFILL_W:0] fallen;
    logic [FILL_W-1:0] left;
    logic entry_changes;
    logic restart;
    logic count_start;

    assign carrier_now[c] = amp_gmx_carrier[bank_q][c];
    assign entry_changes = (tbl_ctx[0][c].slot_count != tbl_ctx[1][c].slot_count)
        || (tbl_ctx[0][c].cm_nominal != tbl_ctx[1][c].cm_nominal);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        renew_q[c] <= 1'b0;
      end else begin
        renew_q[c] <= announcing_q && amp_gmx_carrier[announce_q][c] && entry_changes;
      end
    end

    // The flip clears announcing_q one cycle ahead of renew_q, so this is the first cycle of the
    // new bank, with bank_q already selecting its entry.
    assign restart = renew_q[c] && !announcing_q;
    assign count_start = carrier_now[c] && ctx_data[c] && (mf_end || restart);
    assign target = FILL_W'({tbl_ctx[bank_q][c].slot_count, 3'b000})
        + FILL_W'({tbl_ctx[bank_q][c].slot_count, 1'b0});
    assign taken = gmx_tbuf_rd_valid && gmx_amp_rd_carrier && (gmx_tbuf_rd_ctx == CTX);
    assign risen = mf_end ? vfill_q[c] + VFILL_W'(tbl_ctx[bank_q][c].cm_nominal) : vfill_q[c];
    assign fallen = {1'b0, risen} - {{VFILL_W - CM_FRAC_W{1'b0}}, taken, {CM_FRAC_W{1'b0}}};
    assign left = (vfill_q[c][VFILL_W-1-:2] != 2'b00) ? '1 : vfill_q[c][CM_FRAC_W+:FILL_W];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        vfill_q[c] <= '0;
        vfill_left_q[c] <= '0;
        vfill_settled_q[c] <= 1'b0;
      end else if (!carrier_now[c] || !ctx_data[c] || !vfill_settled_q[c] || restart) begin
        vfill_q[c] <= {2'b00, target, {CM_FRAC_W{1'b0}}};
        vfill_left_q[c] <= target;
        vfill_settled_q[c] <= count_start;
        if (count_start) begin
          vfill_q[c] <= {2'b00, target, {CM_FRAC_W{1'b0}}}
              + VFILL_W'(tbl_ctx[bank_q][c].cm_nominal);
        end
      end else begin
        vfill_q[c] <= fallen[VFILL_W] ? '0 : fallen[VFILL_W-1:0];
        if (mf_end) begin
          vfill_left_q[c] <= left;
        end
      end
    end

    assign ctx_fill[c] = carrier_now[c] ? vfill_left_q[c] : tbuf_gmx_fill[c];
    assign cm_at_nominal[c] = ctx_ais[c] || renew_q[c];
  end

  // PULL RULE
  // Only ports in frame sync set the pace. A port that is resynchronizing after a recenter
  // takes the words the others ask for, so it never overfills a healthy port's FIFO.
  assign issue = (|ltx_gmx_sync) ? |(ltx_gmx_pull & ltx_gmx_sync) : |ltx_gmx_pull;
  assign tb_consume = (tb_word_q != ROW4_WORD);
  assign tb_last_word = (tb_word_q == LAST_WORD);
  assign mf_end = issue && tb_last_word && (tb_mf_q == LAST_MF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_word_q <= '0;
      tb_mf_q   <= '0;
      tb_mfas_q <= '0;
      tb_slot_q <= '0;
    end else if (issue) begin
      tb_word_q <= tb_last_word ? '0 : tb_word_q + 1'b1;
      if (tb_last_word) begin
        tb_mf_q   <= (tb_mf_q == LAST_MF) ? '0 : tb_mf_q + 1'b1;
        tb_mfas_q <= tb_mfas_q + 1'b1;
      end
      if (tb_consume) begin
        tb_slot_q <= (tb_slot_q == LAST_SLOT) ? '0 : tb_slot_q + 1'b1;
      end
    end
  end

  // BANK SWITCH
  // A request is announced for one whole multiframe before the flip, so that
  // every receiver can confirm the new bank in time.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q <= 1'b0;
      announce_q <= 1'b0;
      announcing_q <= 1'b0;
      pending_q <= 1'b0;
      switch_q <= 1'b0;
    end else begin
      switch_q <= mf_end && (announce_q != bank_q);
      if (mf_end) begin
        bank_q <= announce_q;
        announce_q <= pending_q ? !announce_q : announce_q;
        announcing_q <= pending_q;
      end
      pending_q <= (pending_q && !mf_end)
          || (csr_gmx_switch_req && !pending_q && (announce_q == bank_q));
    end
  end

  assign gmx_tx_bank = bank_q;
  assign gmx_tx_switch = switch_q;
  assign gmx_csr_status.bank = bank_q;
  assign gmx_csr_status.switch_pending = pending_q || (announce_q != bank_q);
  assign gmx_csr_status.mf_index = tb_mf_q;

  // STAGE 1 SLOT LOOKUP
  token_t s1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q.valid <= issue;
      if (issue) begin
        s1_q.index <= tb_word_q;
        s1_q.mfas <= tb_mfas_q;
        s1_q.mf <= tb_mf_q;
        s1_q.bank <= bank_q;
        s1_q.announce <= announce_q;
        s1_q.consume <= tb_consume;
        s1_q.mf_start <= (tb_word_q == '0) && (tb_mf_q == '0);
        s1_q.slot <= tb_slot_q;
      end
    end
  end

  am_slot_entry_t s1_entry;
  logic s1_enable;
  logic s1_sub;
  logic [SLOT_W-1:0] s1_slots;
  logic s1_is_ctx;
  logic s1_carrier;
  logic s1_known;

  assign s1_entry = tbl_slot[s1_q.bank][s1_q.slot];
  // A slot that names a context above the table is empty
  assign s1_known = ctx_valid(s1_entry.ctx);
  assign s1_enable = s1_known && tbl_ctx[s1_q.bank][ctx_index(s1_entry.ctx)].enable;
  assign s1_sub = tbl_ctx[s1_q.bank][ctx_index(s1_entry.ctx)].sub;
  assign s1_slots = tbl_ctx[s1_q.bank][ctx_index(s1_entry.ctx)].slot_count;
  assign s1_is_ctx = s1_q.consume && s1_entry.valid && s1_enable && !s1_sub;
  assign s1_carrier = s1_known && amp_gmx_carrier[s1_q.bank][ctx_index(s1_entry.ctx)];

  // CM FOR THE NEXT MULTIFRAME
  logic cm_wr_valid;
  logic [CTX_W-1:0] cm_wr_ctx;
  logic [CM_W-1:0] cm_wr_cm;
  logic [CM_W-1:0] cm_wr_gap;
  logic [7:0] cm_jc1;
  logic [7:0] cm_jc2;
  logic [7:0] cm_jc3;

  am_gmx_cm u_cm (
      .clk           (clk),
      .rst_n         (rst_n),
      .cm_start_valid(issue && (tb_word_q == '0)),
      .cm_start_mf   (tb_mf_q),
      .cm_start_bank (announce_q),
      .tbl_slot      (tbl_slot),
      .tbl_ctx       (tbl_ctx),
      .tbuf_gmx_fill (ctx_fill),
      .ctx_ais       (cm_at_nominal),
      .cm_wr_valid   (cm_wr_valid),
      .cm_wr_ctx     (cm_wr_ctx),
      .cm_wr_cm      (cm_wr_cm),
      .cm_wr_gap     (cm_wr_gap),
      .cm_jc1        (cm_jc1),
      .cm_jc2        (cm_jc2),
      .cm_jc3        (cm_jc3)
  );

  // Cm and gap in force, loaded from the next set as the first word of a
  // multiframe leaves stage 1
  logic [CONTEXTS-1:0][CM_W-1:0] cm_next_q;
  logic [CONTEXTS-1:0][CM_W-1:0] gap_next_q;
  logic [CONTEXTS-1:0][CM_W-1:0] cm_cur_q;
  logic [CONTEXTS-1:0][CM_W-1:0] gap_cur_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_cm
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cm_next_q[c]  <= '0;
        gap_next_q[c] <= '1;
      end else if (cm_wr_valid && (cm_wr_ctx == CTX)) begin
        cm_next_q[c]  <= cm_wr_cm;
        gap_next_q[c] <= cm_wr_gap;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cm_cur_q[c]  <= '0;
        gap_cur_q[c] <= '1;
      end else if (s1_q.valid && s1_q.mf_start) begin
        cm_cur_q[c]  <= cm_next_q[c];
        gap_cur_q[c] <= gap_next_q[c];
      end
    end
  end

  // STAGE 2 CONTEXT STATE READ
  place_t s2_q;
  logic s2_mf_start_q;
  logic s2_is_ctx_q;
  logic s2_carrier_q;
  logic [CTX_W-1:0] s2_ctx_q;
  logic [SLOT_W-1:0] s2_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q <= '0;
      s2_mf_start_q <= 1'b0;
      s2_is_ctx_q <= 1'b0;
      s2_carrier_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_slots_q <= '0;
    end else begin
      s2_q.valid <= s1_q.valid;
      if (s1_q.valid) begin
        s2_q.index <= s1_q.index;
        s2_q.mfas <= s1_q.mfas;
        s2_q.mf <= s1_q.mf;
        s2_q.announce <= s1_q.announce;
        s2_q.consume <= s1_q.consume;
        s2_mf_start_q <= s1_q.mf_start;
        s2_is_ctx_q <= s1_is_ctx;
        s2_carrier_q <= s1_carrier;
        s2_ctx_q <= s1_entry.ctx;
        s2_slots_q <= s1_slots;
      end
    end
  end

  // Per-context state
  logic [CONTEXTS-1:0][CM_W-1:0] acc_q;
  logic [CONTEXTS-1:0] stale_q;
  am_place_mode_e [CONTEXTS-1:0] mode_q;
  logic [CONTEXTS-1:0][WORD_W-1:0] lo_word_q;
  logic [CONTEXTS-1:0][7:0] lo_mfas_q;
  logic [CONTEXTS-1:0] found_q;
  logic [CONTEXTS-1:0] ais_req_q;

  // Stage 3 results, forwarded to stage 2
  logic s3_write;
  logic [CM_W-1:0] acc_new;
  am_place_mode_e mode_new;
  logic [WORD_W-1:0] lo_word_new;
  logic [7:0] lo_mfas_new;
  logic found_clear;
  logic found_set;
  logic [CTX_W-1:0] found_set_ctx;

  logic [CTX_W-1:0] s3_ctx_q;
  logic forward;
  logic [CM_W-1:0] acc_op;
  am_place_mode_e mode_op;
  logic [WORD_W-1:0] lo_word_op;
  logic [7:0] lo_mfas_op;
  logic found_op;

  assign forward = s3_write && (s3_ctx_q == s2_ctx_q);

  always_comb begin
    if (s2_mf_start_q) begin
      acc_op = '0;
    end else if (forward) begin
      acc_op = acc_new;
    end else if (stale_q[ctx_index(s2_ctx_q)]) begin
      acc_op = '0;
    end else begin
      acc_op = acc_q[ctx_index(s2_ctx_q)];
    end
    mode_op = forward ? mode_new : mode_q[ctx_index(s2_ctx_q)];
    lo_word_op = forward ? lo_word_new : lo_word_q[ctx_index(s2_ctx_q)];
    lo_mfas_op = forward ? lo_mfas_new : lo_mfas_q[ctx_index(s2_ctx_q)];
    found_op = (found_q[ctx_index(s2_ctx_q)] && !(forward && found_clear)) ||
        (found_set && (found_set_ctx == s2_ctx_q));
  end

  // STAGE 3 DATA OR STUFF
  place_t s3_q;
  logic s3_is_ctx_q;
  logic s3_carrier_q;
  logic [CM_W-1:0] s3_acc_q;
  logic [CM_W-1:0] s3_cm_q;
  logic [CM_W-1:0] s3_gap_q;
  am_place_mode_e s3_mode_q;
  logic [WORD_W-1:0] s3_lo_word_q;
  logic [7:0] s3_lo_mfas_q;
  logic [FILL_W-1:0] s3_fill_q;
  logic [FILL_W-1:0] s3_target_q;
  logic s3_found_q;
  logic s3_ais_req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_q <= '0;
      s3_is_ctx_q <= 1'b0;
      s3_carrier_q <= 1'b0;
      s3_ctx_q <= '0;
      s3_acc_q <= '0;
      s3_cm_q <= '0;
      s3_gap_q <= '0;
      s3_mode_q <= MODE_AIS;
      s3_lo_word_q <= '0;
      s3_lo_mfas_q <= '0;
      s3_fill_q <= '0;
      s3_target_q <= '0;
      s3_found_q <= 1'b0;
      s3_ais_req_q <= 1'b0;
    end else begin
      s3_q.valid  <= s2_q.valid;
      s3_is_ctx_q <= s2_q.valid && s2_is_ctx_q;
      if (s2_q.valid) begin
        s3_q.index <= s2_q.index;
        s3_q.mfas <= s2_q.mfas;
        s3_q.mf <= s2_q.mf;
        s3_q.announce <= s2_q.announce;
        s3_q.consume <= s2_q.consume;
        s3_ctx_q <= s2_ctx_q;
        s3_carrier_q <= s2_carrier_q;
        s3_acc_q <= acc_op;
        s3_cm_q <= cm_cur_q[ctx_index(s2_ctx_q)];
        s3_gap_q <= gap_cur_q[ctx_index(s2_ctx_q)];
        s3_mode_q <= mode_op;
        s3_lo_word_q <= lo_word_op;
        s3_lo_mfas_q <= lo_mfas_op;
        s3_fill_q <= ctx_fill[ctx_index(s2_ctx_q)];
        s3_target_q <= FILL_W'({s2_slots_q, 3'b000}) + FILL_W'({s2_slots_q, 1'b0});
        s3_found_q <= found_op;
        s3_ais_req_q <= ais_req_q[ctx_index(s2_ctx_q)];
      end
    end
  end

  // Position j of a context carries data when (j * Cm) mod P < Cm. The
  // accumulator holds (j * Cm) mod P and the gap is P - Cm, so a wrap is data.
  late_t [DELAY:0] late_q;
  logic wrap;
  logic data_position;
  logic [1:0] in_flight;
  am_place_kind_e kind;
  logic read;
  logic [WORD_W-1:0] lo_word_use;

  assign s3_write = s3_q.valid && s3_is_ctx_q;
  assign wrap = (s3_acc_q >= s3_gap_q);
  assign acc_new = wrap ? (s3_acc_q - s3_gap_q) : (s3_acc_q + s3_cm_q);
  assign data_position = s3_is_ctx_q && wrap;

  // Reads issued in the last few cycles are not yet in the fill
  always_comb begin
    in_flight = '0;
    for (int unsigned k = 0; k < FILL_LAG; k++) begin
      if (late_q[k].valid && late_q[k].read && (late_q[k].ctx == s3_ctx_q)) begin
        in_flight = in_flight + 1'b1;
      end
    end
  end

  // A context waiting as ODU-AIS drains only while its Cm in force is zero. With data positions
  // ahead, a drain at a stuff position would discard word 0 of the first frame after a burst.
  am_place u_place (
      .data_position(data_position),
      .owned        (s3_is_ctx_q),
      .drain        (s3_cm_q == '0),
      .mode         (s3_mode_q),
      .ais_req      (s3_ais_req_q),
      .found        (s3_found_q),
      .fill         (s3_fill_q),
      .target       (s3_target_q),
      .in_flight    (FILL_W'(in_flight)),
      .lo_word      (s3_lo_word_q),
      .lo_mfas      (s3_lo_mfas_q),
      .mode_new     (mode_new),
      .kind         (kind),
      .read         (read),
      .found_clear  (found_clear),
      .lo_word_use  (lo_word_use),
      .lo_word_new  (lo_word_new),
      .lo_mfas_new  (lo_mfas_new)
  );

  // Context state write
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_state
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic state_wr_en;

    assign state_wr_en = s3_write && (s3_ctx_q == CTX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_q[c] <= '0;
        mode_q[c] <= MODE_AIS;
        lo_word_q[c] <= '0;
        lo_mfas_q[c] <= '0;
      end else if (state_wr_en) begin
        acc_q[c] <= acc_new;
        mode_q[c] <= mode_new;
        lo_word_q[c] <= lo_word_new;
        lo_mfas_q[c] <= lo_mfas_new;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[c] <= 1'b1;
      end else if (s2_q.valid && s2_mf_start_q) begin
        stale_q[c] <= 1'b1;
      end else if (state_wr_en) begin
        stale_q[c] <= 1'b0;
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

  // IDLE INGRESS
  logic [CONTEXTS-1:0][16:0] idle_q;  // stops at 65536, above every idle time

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_idle
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q[c] <= '0;
        ais_req_q[c] <= 1'b0;
      end else begin
        if (ctx_fill[c] != '0) begin
          idle_q[c] <= '0;
        end else if (!idle_q[c][16]) begin
          idle_q[c] <= idle_q[c] + 1'b1;
        end
        ais_req_q[c] <= (idle_q[c] > 17'(csr_gmx_cfg.ais_idle_cycles));
      end
    end
    assign ctx_ais[c]  = (mode_q[c] == MODE_AIS);
    assign ctx_data[c] = (mode_q[c] == MODE_DATA);
  end

  assign gmx_amp_idle = ais_req_q;

  // STAGES 4 TO 8 BUFFER READ
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
      gmx_tbuf_rd_valid <= 1'b0;
      gmx_tbuf_rd_ctx <= '0;
      gmx_amp_rd_carrier <= 1'b0;
    end else begin
      late_q[0].valid <= s3_q.valid;
      if (s3_q.valid) begin
        late_q[0].index <= s3_q.index;
        late_q[0].mfas <= s3_q.mfas;
        late_q[0].mf <= s3_q.mf;
        late_q[0].announce <= s3_q.announce;
        late_q[0].consume <= s3_q.consume;
        late_q[0].kind <= kind;
        late_q[0].read <= read;
        late_q[0].ctx <= s3_ctx_q;
        late_q[0].lo_word <= lo_word_use;
        late_q[0].lo_mfas <= s3_lo_mfas_q;
      end
      for (int unsigned k = 1; k <= DELAY; k++) begin
        late_q[k].valid <= late_q[k-1].valid;
        if (late_q[k-1].valid) begin
          late_q[k] <= late_q[k-1];
        end
      end
      gmx_tbuf_rd_valid <= s3_q.valid && read;
      gmx_tbuf_rd_ctx <= s3_ctx_q;
      gmx_amp_rd_carrier <= s3_carrier_q;
    end
  end

  // STAGE 9 ASSEMBLY
  // The read word arrives here from the output register of the LO overhead tap, one cycle after
  // the buffer side returns it, so this stage takes it without a capture register of its own.
  late_t s9_q;
  logic s9_found_q;
  logic [WORD_BITS-1:0] rd_data;
  logic rd_sof;
  logic [CTX_INDEX_W-1:0] late_at;

  assign late_at = ctx_index(late_q[DELAY].ctx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s9_q <= '0;
      s9_found_q <= 1'b0;
    end else begin
      s9_q.valid <= late_q[DELAY].valid;
      if (late_q[DELAY].valid) begin
        s9_q <= late_q[DELAY];
        s9_found_q <= found_q[late_at] || (found_set && (found_set_ctx == late_q[DELAY].ctx));
      end
    end
  end

  assign rd_data = tbuf_gmx_rd_word.data;
  assign rd_sof  = tbuf_gmx_rd_valid && tbuf_gmx_rd_word.sof;

  // A probe turns into data at the first frame start read back
  logic probe_hit;
  logic [WORD_BITS-1:0] ais_word;
  logic [WORD_BITS-1:0] payload;

  assign probe_hit = s9_q.read && (s9_q.kind == KIND_PROBE) && (rd_sof || s9_found_q);
  assign found_set = s9_q.valid && probe_hit;
  assign found_set_ctx = s9_q.ctx;

  always_comb begin
    ais_word = '1;
    if (s9_q.lo_word == '0) begin
      ais_word[WORD_BITS-1-:LANE_BITS] = {FAS_PATTERN, s9_q.lo_mfas, 24'h000000, AIS_BYTE};
    end
  end

  always_comb begin
    case (s9_q.kind)
      KIND_STUFF: payload = '0;
      KIND_DATA: payload = rd_data;
      KIND_FILL: payload = '1;
      KIND_AIS: payload = ais_word;
      KIND_PROBE: payload = probe_hit ? rd_data : ais_word;
      default: payload = '0;
    endcase
  end

  // Overhead lane, zero but column 8
  logic [LANE_BITS-1:0] oh_lane;
  logic [WORD_BITS-LANE_BITS-1:0] prev_q;  // last three lanes of the previous payload word
  logic [WORD_BITS-1:0] line_data;
  logic [WORD_W-1:0] idx;

  assign idx = s9_q.index;

  always_comb begin
    oh_lane = '0;
    if (idx == '0) begin
      oh_lane[7:0] = cm_jc1;
    end else if (idx == ROW2_WORD) begin
      oh_lane[7:0] = cm_jc2;
    end else if (idx == ROW3_WORD) begin
      oh_lane[7:0] = cm_jc3;
    end else begin
      oh_lane[7:0] = {s9_q.announce, s9_q.mf};
    end
  end

  // Lane shift around the four overhead lanes
  always_comb begin
    if (idx == '0) begin
      line_data = {oh_lane, payload[255:64]};
    end else if (idx < ROW2_WORD) begin
      line_data = {prev_q[63:0], payload[255:64]};
    end else if (idx == ROW2_WORD) begin
      line_data = {prev_q[63:0], payload[255:192], oh_lane, payload[191:128]};
    end else if (idx < ROW3_WORD) begin
      line_data = {prev_q[127:0], payload[255:128]};
    end else if (idx == ROW3_WORD) begin
      line_data = {oh_lane, prev_q[127:0], payload[255:192]};
    end else if (idx < ROW4_WORD) begin
      line_data = {prev_q[191:0], payload[255:192]};
    end else if (idx == ROW4_WORD) begin
      line_data = {prev_q[191:64], oh_lane, prev_q[63:0]};
    end else begin
      line_data = payload;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_q <= '0;
      gmx_ltx_valid <= 1'b0;
      gmx_ltx_word <= '0;
    end else begin
      gmx_ltx_valid <= s9_q.valid;
      if (s9_q.valid) begin
        gmx_ltx_word.fec_fail <= 1'b0;
        gmx_ltx_word.sf <= 1'b0;
        gmx_ltx_word.skip <= 1'b0;
        gmx_ltx_word.unaligned <= 1'b0;
        gmx_ltx_word.mfas <= s9_q.mfas;
        gmx_ltx_word.index <= s9_q.index;
        gmx_ltx_word.data <= line_data;
        if (s9_q.consume) begin
          prev_q <= payload[WORD_BITS-LANE_BITS-1:0];
        end
      end
    end
  end

endmodule
