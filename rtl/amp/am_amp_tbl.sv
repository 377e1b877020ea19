// Context table copy of the AMP unit, with carrier detection and carrier state entries.
module am_amp_tbl
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          csr_tbl_wr_valid,
    input am_tbl_wr_t                    csr_tbl_wr,
    input logic       [AMP_CARRIERS-1:0] car_bank,          // bank in force of each carrier entry

    output am_amp_ctx_t [1:0][CONTEXTS-1:0] tbl_ctx,
    output logic [1:0][CONTEXTS-1:0] tbl_carrier,  // carrier in that bank, with a state entry
    output logic [CONTEXTS-1:0] ctx_has_entry,
    output logic [CONTEXTS-1:0][AMP_CAR_W-1:0] ctx_entry,
    output logic [AMP_CARRIERS-1:0][CTX_W-1:0] entry_ctx,
    output logic [AMP_CARRIERS-1:0] entry_used,
    output logic alloc_valid,  // an entry is taken in this cycle
    output logic [AMP_CAR_W-1:0] alloc_entry,
    output am_amp_status_t tbl_status,
    output logic tbl_full_rise,
    output logic [1:0][CONTEXTS-1:0] tbl_drop,  // by ODU4 bank, ingress words dropped
    output logic [1:0][CONTEXTS-1:0] tbl_leave  // by bank, not carried unchanged into the other
);

  localparam int unsigned COUNT_W = 5;
  localparam logic [CTX_W-1:0] LAST_CTX = CTX_W'(CONTEXTS - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(SLOTS - 1);

  // Fields that the buffers compare at the flip and am_amp_ctx_t does not hold
  typedef struct packed {
    logic [SLOT_W-1:0] slot_count;
    logic [SLOT_W-1:0] first_slot;
  } side_t;

  // CONTEXT TABLE
  logic ctx_wr;
  am_amp_ctx_t old_entry;
  am_amp_ctx_t new_entry;
  logic old_counts;
  logic new_counts;

  assign ctx_wr = csr_tbl_wr_valid && csr_tbl_wr.is_ctx && (32'(csr_tbl_wr.index) < CONTEXTS);
  assign old_entry = tbl_ctx[csr_tbl_wr.bank][ctx_index(csr_tbl_wr.index)];
  assign old_counts = old_entry.enable && old_entry.sub;
  assign new_counts = csr_tbl_wr.cfg.enable && csr_tbl_wr.cfg.sub;

  always_comb begin
    new_entry.enable = csr_tbl_wr.cfg.enable;
    new_entry.sub = csr_tbl_wr.cfg.sub;
    new_entry.placed = 1'b0;
    new_entry.kind = csr_tbl_wr.cfg.kind;
    new_entry.parent = csr_tbl_wr.cfg.parent;
    new_entry.first_slot = csr_tbl_wr.cfg.first_slot[AMP_SLOT_W-1:0];
    new_entry.carrier_slots = csr_tbl_wr.cfg.carrier_slots;
  end

  // Entries per bank, with the sub-tributaries that name each context as parent
  am_amp_ctx_t [1:0][CONTEXTS-1:0] entry_q;
  side_t [1:0][CONTEXTS-1:0] side_q;
  logic [1:0][CONTEXTS-1:0] slot_range_q;  // first slot below CARRIER_SLOTS_MAX
  logic [1:0][CONTEXTS-1:0] placed_q;
  logic [1:0][CONTEXTS-1:0][COUNT_W-1:0] subs_q;
  logic [1:0][CONTEXTS-1:0] wanted_q;  // named by a sub-tributary and fit to carry it

  for (genvar b = 0; b < 2; b++) begin : g_bank
    localparam logic BANK = 1'(b);

    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
      logic wr_here;
      logic leave;
      logic join_here;

      assign wr_here = ctx_wr && (csr_tbl_wr.bank == BANK);
      assign leave = wr_here && old_counts && (old_entry.parent == CTX);
      assign join_here = wr_here && new_counts && (new_entry.parent == CTX);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q[b][c] <= '0;
          side_q[b][c] <= '0;
          slot_range_q[b][c] <= 1'b0;
        end else if (wr_here && (csr_tbl_wr.index == CTX)) begin
          entry_q[b][c] <= new_entry;
          side_q[b][c] <= '{
              slot_count: csr_tbl_wr.cfg.slot_count,
              first_slot: csr_tbl_wr.cfg.first_slot
          };
          slot_range_q[b][c] <= 32'(csr_tbl_wr.cfg.first_slot) < CARRIER_SLOTS_MAX;
        end
      end

      always_comb begin
        tbl_ctx[b][c] = entry_q[b][c];
        tbl_ctx[b][c].placed = placed_q[b][c];
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          subs_q[b][c] <= '0;
        end else if (join_here && !leave) begin
          subs_q[b][c] <= subs_q[b][c] + 1'b1;
        end else if (leave && !join_here) begin
          subs_q[b][c] <= subs_q[b][c] - 1'b1;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wanted_q[b][c] <= 1'b0;
        end else begin
          wanted_q[b][c] <= (subs_q[b][c] != '0) &&
              carrier_kind(entry_q[b][c].enable, entry_q[b][c].sub, entry_q[b][c].kind);
        end
      end

      assign tbl_carrier[b][c] = wanted_q[b][c] && ctx_has_entry[c];
    end
  end

  // SLOT TABLE
  logic slot_wr;
  am_slot_entry_t [1:0][SLOTS-1:0] slot_q;

  assign slot_wr = csr_tbl_wr_valid && !csr_tbl_wr.is_ctx && (32'(csr_tbl_wr.index) < SLOTS);

  for (genvar b = 0; b < 2; b++) begin : g_slot_bank
    localparam logic BANK = 1'(b);

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      localparam logic [CTX_W-1:0] SLOT = CTX_W'(s);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_q[b][s] <= '0;
        end else if (slot_wr && (csr_tbl_wr.bank == BANK) && (csr_tbl_wr.index == SLOT)) begin
          slot_q[b][s] <= csr_tbl_wr.slot;
        end
      end
    end
  end

  // SLOT SET SWEEP
  // One slot per cycle is compared between the banks, as the buffers compare them, and every
  // context named on either side of a difference is marked. The marks of a whole sweep are
  // published at its end, so a slot write shows at most two sweeps later.
  logic [SLOT_W-1:0] slot_sweep_q;
  am_slot_entry_t [1:0] slot_check_q;
  logic slot_check_last_q;
  logic [CONTEXTS-1:0] slot_marks;
  logic [CONTEXTS-1:0] slot_marks_q;  // marks of the sweep in progress
  logic [CONTEXTS-1:0] slots_moved_q;  // slot set differs between the banks

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_sweep_q <= '0;
      slot_check_q <= '0;
      slot_check_last_q <= 1'b0;
    end else begin
      slot_sweep_q <= (slot_sweep_q == LAST_SLOT) ? '0 : slot_sweep_q + 1'b1;
      slot_check_q[0] <= slot_q[0][slot_sweep_q];
      slot_check_q[1] <= slot_q[1][slot_sweep_q];
      slot_check_last_q <= (slot_sweep_q == LAST_SLOT);
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_slot_mark
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    assign slot_marks[c] = (slot_check_q[0] != slot_check_q[1]) &&
        ((slot_check_q[0].valid && (slot_check_q[0].ctx == CTX)) ||
         (slot_check_q[1].valid && (slot_check_q[1].ctx == CTX)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_marks_q  <= '0;
      slots_moved_q <= '0;
    end else if (slot_check_last_q) begin
      slot_marks_q  <= '0;
      slots_moved_q <= slot_marks_q | slot_marks;
    end else begin
      slot_marks_q <= slot_marks_q | slot_marks;
    end
  end

  // SUB-TRIBUTARY CHECK
  // The carrier sweep also checks the swept context against its parent, over two stages so
  // that the parent lookup follows a registered entry. A write clears the result at once, and
  // the next sweep sets it again, at most CONTEXTS + 2 cycles later. Only the idle bank is
  // written, and a carrier takes it into force much later, so the bank in force never sees the
  // gap.
  logic [CTX_W-1:0] sweep_q;
  logic [CTX_W-1:0] check_ctx_q;
  logic [1:0] check_valid_q;
  am_amp_ctx_t [1:0] check_entry_q;
  side_t [1:0] check_side_q;
  logic [1:0] check_range_q;
  logic check_slots_moved_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_ctx_q <= '0;
      check_valid_q <= '0;
      check_entry_q <= '0;
      check_side_q <= '0;
      check_range_q <= '0;
      check_slots_moved_q <= 1'b0;
    end else begin
      check_ctx_q <= sweep_q;
      check_slots_moved_q <= slots_moved_q[ctx_index(sweep_q)];
      for (int unsigned b = 0; b < 2; b++) begin
        check_valid_q[b] <= !(ctx_wr && (csr_tbl_wr.bank == 1'(b)) && (csr_tbl_wr.index == sweep_q));
        check_entry_q[b] <= entry_q[b][ctx_index(sweep_q)];
        check_side_q[b] <= side_q[b][ctx_index(sweep_q)];
        check_range_q[b] <= slot_range_q[b][ctx_index(sweep_q)];
      end
    end
  end

  // Changes between the banks that flush a context in the buffers, kept for its sub-tributaries.
  // The buffers do not compare CARRIER_SLOTS, which counts only for the swept entry itself.
  logic entry_moved;
  logic own_moved;
  logic [CONTEXTS-1:0] entry_moved_q;

  assign entry_moved = (check_entry_q[0].enable != check_entry_q[1].enable) ||
      (check_entry_q[0].kind != check_entry_q[1].kind) ||
      (check_entry_q[0].sub != check_entry_q[1].sub) ||
      (check_entry_q[0].parent != check_entry_q[1].parent) || (check_side_q[0] != check_side_q[1]);
  assign own_moved = entry_moved || check_slots_moved_q ||
      (check_entry_q[0].carrier_slots != check_entry_q[1].carrier_slots);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_moved
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_moved_q[c] <= 1'b0;
      end else if ((&check_valid_q) && (check_ctx_q == CTX)) begin
        entry_moved_q[c] <= entry_moved;
      end
    end
  end

  // INGRESS DROP AND LEAVING SUB-TRIBUTARIES
  // The ingress buffer gives a sub-tributary its ring at the ODU4 flip, and its carrier takes the
  // bank one or two carrier multiframes later. Its ingress words are dropped until its carrier's
  // bank in force carries it, because nothing drains the ring before that. In the same lag the
  // old carrier still holds a sub-tributary that leaves it, so the mux and demux skip one that
  // is flagged as leaving in the carrier's bank while that bank is not the ODU4 bank.
  // A sub-tributary stays only when it is carried unchanged: the same parent, its own entry and
  // its parent's entry and slots alike in both banks. Any other is flushed in the buffers at the
  // flip, so it leaves and joins again like one that changes carrier. A parent's change reaches
  // its sub-tributaries on the sweep after its own, so the flags follow a context write within
  // 2 * CONTEXTS + 2 cycles and a slot write within 2 * SLOTS + CONTEXTS + 2.
  logic [1:0] check_sound;

  for (genvar b = 0; b < 2; b++) begin : g_check
    localparam logic BANK = 1'(b);
    logic [CTX_INDEX_W-1:0] parent_at;
    logic parent_known;
    logic parent_enable;
    logic parent_sub;
    am_odu_kind_e parent_kind;
    logic parent_carries;
    logic [SLOT_W-1:0] first_slot;
    logic fits;
    logic sound;
    logic in_force;  // bank in force of the parent's carrier entry
    logic carried;
    logic stays;
    logic parent_moved;
    logic unchanged;

    assign parent_at = ctx_index(check_entry_q[b].parent);
    assign parent_enable = entry_q[b][parent_at].enable;
    assign parent_sub = entry_q[b][parent_at].sub;
    assign parent_kind = entry_q[b][parent_at].kind;
    assign parent_known = ctx_valid(check_entry_q[b].parent);
    assign parent_carries = carrier_kind(parent_enable, parent_sub, parent_kind);

    // A first slot out of range is checked as slot 16, which fits no carrier
    assign first_slot = check_range_q[b] ? SLOT_W'(check_entry_q[b].first_slot) :
        SLOT_W'(CARRIER_SLOTS_MAX);
    assign fits = sub_fits(parent_kind, check_entry_q[b].kind, first_slot);
    assign sound = check_entry_q[b].enable && check_entry_q[b].sub && parent_known &&
        parent_carries && fits;
    assign check_sound[b] = sound;

    // Leaves its parent when the other bank takes force
    assign stays = check_sound[!BANK] && (check_entry_q[!BANK].parent == check_entry_q[b].parent);
    assign parent_moved = entry_moved_q[parent_at] || slots_moved_q[parent_at];
    assign unchanged = stays && !own_moved && !parent_moved;

    // Carried once the carrier's own bank in force places it under the same parent, and from
    // the other bank only unchanged
    assign in_force = car_bank[ctx_entry[parent_at]];
    assign carried = ctx_has_entry[parent_at] && check_sound[in_force] &&
        (check_entry_q[in_force].parent == check_entry_q[b].parent) &&
        ((in_force == BANK) || unchanged);

    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          placed_q[b][c] <= 1'b0;
        end else if (ctx_wr && (csr_tbl_wr.bank == BANK) && (csr_tbl_wr.index == CTX)) begin
          placed_q[b][c] <= 1'b0;
        end else if (check_valid_q[b] && (check_ctx_q == CTX)) begin
          placed_q[b][c] <= sound;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbl_drop[b][c]  <= 1'b0;
          tbl_leave[b][c] <= 1'b0;
        end else if ((&check_valid_q) && (check_ctx_q == CTX)) begin
          tbl_drop[b][c]  <= sound && !carried;
          tbl_leave[b][c] <= sound && !unchanged;
        end
      end
    end
  end

  // CARRIER ENTRIES
  // A sweep visits one context per cycle and takes or frees its entry. A new entry is taken
  // only once a whole sweep and the check stages have passed without a context write. The mux
  // decides a carrier's first words as soon as it has an entry, and where the tables are
  // loaded into the bank in force at start-up, a sub-tributary not yet checked would lose its
  // first positions.
  localparam int unsigned QUIET = CONTEXTS + 2;
  localparam int unsigned QUIET_W = $clog2(QUIET + 1);
  logic [QUIET_W-1:0] quiet_q;  // cycles since the last context write, saturating
  logic settled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (ctx_wr) begin
      quiet_q <= '0;
    end else if (!settled) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  assign settled = (quiet_q == QUIET_W'(QUIET));

  logic [CTX_INDEX_W-1:0] sweep_at;
  logic sweep_need;
  logic free_found;
  logic [AMP_CAR_W-1:0] free_entry;
  logic take;
  logic release_entry;
  logic full_q;

  assign sweep_at   = ctx_index(sweep_q);
  assign sweep_need = wanted_q[0][sweep_at] || wanted_q[1][sweep_at];

  always_comb begin
    free_found = 1'b0;
    free_entry = '0;
    for (int unsigned e = AMP_CARRIERS; e > 0; e--) begin
      if (!entry_used[e-1]) begin
        free_found = 1'b1;
        free_entry = AMP_CAR_W'(e - 1);
      end
    end
  end

  assign take = sweep_need && !ctx_has_entry[sweep_at] && free_found && settled;
  assign release_entry = !sweep_need && ctx_has_entry[sweep_at];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= '0;
    end else begin
      sweep_q <= (sweep_q == LAST_CTX) ? '0 : sweep_q + 1'b1;
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_map
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ctx_has_entry[c] <= 1'b0;
        ctx_entry[c] <= '0;
      end else if (sweep_q == CTX) begin
        if (take) begin
          ctx_has_entry[c] <= 1'b1;
          ctx_entry[c] <= free_entry;
        end else if (release_entry) begin
          ctx_has_entry[c] <= 1'b0;
        end
      end
    end
  end

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_entry
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry_used[e] <= 1'b0;
        entry_ctx[e]  <= '0;
      end else if (take && (free_entry == ENTRY)) begin
        entry_used[e] <= 1'b1;
        entry_ctx[e]  <= sweep_q;
      end else if (release_entry && (ctx_entry[sweep_at] == ENTRY)) begin
        entry_used[e] <= 1'b0;
      end
    end
  end

  // Full is judged over a whole sweep
  logic starved;
  logic starved_seen_q;

  assign starved = sweep_need && !ctx_has_entry[sweep_at] && !free_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_valid <= 1'b0;
      alloc_entry <= '0;
      starved_seen_q <= 1'b0;
      full_q <= 1'b0;
      tbl_full_rise <= 1'b0;
    end else begin
      alloc_valid   <= take;
      alloc_entry   <= free_entry;
      tbl_full_rise <= 1'b0;
      if (sweep_q == LAST_CTX) begin
        starved_seen_q <= 1'b0;
        full_q <= starved_seen_q || starved;
        tbl_full_rise <= !full_q && (starved_seen_q || starved);
      end else if (starved) begin
        starved_seen_q <= 1'b1;
      end
    end
  end

  // STATUS
  always_comb begin
    tbl_status.used = '0;
    for (int unsigned e = 0; e < AMP_CARRIERS; e++) begin
      tbl_status.used = tbl_status.used + AMP_CAR_W'(entry_used[e]);
    end
    tbl_status.full = full_q;
  end

endmodule
