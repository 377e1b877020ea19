// JC scan of one receive port, turning the stored JC of a multiframe into the next Cm.
module am_gdm_scan
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             scan_start,
    input logic                             mf_realign,
    input logic                             port_fail,
    input logic                             bank_locked,
    input logic                             bank_next,
    input logic [MF_FRAMES-1:0][      23:0] jc_store,
    input logic [MF_FRAMES-1:0]             jc_store_valid,

    input am_slot_entry_t [1:0][SLOTS-1:0]    tbl_slot,
    input am_gmx_ctx_t    [1:0][CONTEXTS-1:0] tbl_ctx,

    output logic                  scan_active_q,
    output logic [      MF_W-1:0] scan_frame_q,

    output logic [CONTEXTS-1:0][CM_W-1:0] cm_next_q,
    output logic [CONTEXTS-1:0][CM_W-1:0] gap_next_q,
    output logic [CONTEXTS-1:0]           cm_next_valid_q,

    output logic        gdm_pace_cm_valid,
    output am_cm_evt_t  gdm_pace_cm,
    output logic        gdm_csr_evt_valid,
    output am_gdm_evt_t gdm_csr_evt
);

  localparam logic [MF_W-1:0] LAST_MF = MF_W'(MF_FRAMES - 1);
  localparam int unsigned JC_BITS = 24;

  // Syndrome of a single-bit error at each bit of {JC1, JC2, JC3}
  function automatic logic [JC_BITS-1:0][7:0] jc_syndrome_table();
    logic [JC_BITS-1:0][7:0] table_out;
    for (int unsigned b = 0; b < JC_BITS; b++) begin
      table_out[b] = (b < 8) ? (8'd1 << b) : jc_crc8(16'd1 << (b - 8));
    end
    return table_out;
  endfunction

  localparam logic [JC_BITS-1:0][7:0] JC_SYNDROME = jc_syndrome_table();

  // SCAN
  // The JC of a frame is read only once the bank of the next multiframe is
  // settled, so all 80 are scanned after the last multiframe byte.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_active_q <= 1'b0;
      scan_frame_q  <= '0;
    end else if (scan_start) begin
      scan_active_q <= 1'b1;
      scan_frame_q  <= '0;
    end else if (scan_active_q) begin
      scan_active_q <= (scan_frame_q != LAST_MF);
      scan_frame_q  <= (scan_frame_q == LAST_MF) ? '0 : scan_frame_q + 1'b1;
    end
  end

  am_slot_entry_t scan_entry;
  logic scan_enable;
  logic scan_sub;
  logic [SLOT_W-1:0] scan_first;
  logic [SLOT_W-1:0] scan_slots;
  logic scan_hit;

  assign scan_entry = tbl_slot[bank_next][scan_frame_q];
  assign scan_enable = ctx_valid(scan_entry.ctx)
      && tbl_ctx[bank_next][ctx_index(scan_entry.ctx)].enable;
  assign scan_sub = tbl_ctx[bank_next][ctx_index(scan_entry.ctx)].sub;
  assign scan_first = tbl_ctx[bank_next][ctx_index(scan_entry.ctx)].first_slot;
  assign scan_slots = tbl_ctx[bank_next][ctx_index(scan_entry.ctx)].slot_count;
  assign scan_hit = scan_entry.valid && scan_enable && !scan_sub && (scan_first == scan_frame_q);

  // STAGE 1 STORE READ
  logic k1_valid_q;
  logic k1_hit_q;
  logic k1_jc_valid_q;
  logic [CTX_W-1:0] k1_ctx_q;
  logic [23:0] k1_jc_q;
  logic [SLOT_W-1:0] k1_slots_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k1_valid_q <= 1'b0;
      k1_hit_q <= 1'b0;
      k1_jc_valid_q <= 1'b0;
      k1_ctx_q <= '0;
      k1_jc_q <= '0;
      k1_slots_q <= '0;
    end else begin
      k1_valid_q <= scan_active_q;
      if (scan_active_q) begin
        k1_hit_q <= scan_hit;
        k1_jc_valid_q <= jc_store_valid[scan_frame_q] && bank_locked;
        k1_ctx_q <= scan_entry.ctx;
        k1_jc_q <= jc_store[scan_frame_q];
        k1_slots_q <= scan_slots;
      end
    end
  end

  // STAGE 2 SYNDROME AND POSITIONS
  logic k2_valid_q;
  logic k2_hit_q;
  logic k2_jc_valid_q;
  logic [CTX_W-1:0] k2_ctx_q;
  logic [CM_W-1:0] k2_cm_q;
  logic [7:0] k2_syndrome_q;
  logic [CM_W-1:0] k2_positions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k2_valid_q <= 1'b0;
      k2_hit_q <= 1'b0;
      k2_jc_valid_q <= 1'b0;
      k2_ctx_q <= '0;
      k2_cm_q <= '0;
      k2_syndrome_q <= '0;
      k2_positions_q <= '0;
    end else begin
      k2_valid_q <= k1_valid_q;
      if (k1_valid_q) begin
        k2_hit_q <= k1_hit_q;
        k2_jc_valid_q <= k1_jc_valid_q;
        k2_ctx_q <= k1_ctx_q;
        k2_cm_q <= k1_jc_q[23:8];
        k2_syndrome_q <= jc_crc8(k1_jc_q[23:8]) ^ k1_jc_q[7:0];
        k2_positions_q <= {k1_slots_q, 9'd0} - CM_W'({k1_slots_q, 5'd0})
            - CM_W'({k1_slots_q, 1'b0}) - CM_W'(k1_slots_q);
      end
    end
  end

  // STAGE 3 SINGLE-BIT CORRECTION
  // Each of the 24 single-bit errors of JC1 to JC3 has its own syndrome, and no two-bit error
  // gives one of them, so a syndrome outside the table is an uncorrectable JC.
  logic [JC_BITS-1:0] k2_flip;
  logic k2_correctable;

  always_comb begin
    k2_flip = '0;
    for (int unsigned b = 0; b < JC_BITS; b++) begin
      k2_flip[b] = (k2_syndrome_q == JC_SYNDROME[b]);
    end
    k2_correctable = (k2_flip != '0);
  end

  logic k3_valid_q;
  logic k3_hit_q;
  logic k3_jc_valid_q;
  logic k3_clean_q;
  logic k3_corrected_q;
  logic [CTX_W-1:0] k3_ctx_q;
  logic [CM_W-1:0] k3_cm_q;
  logic [CM_W-1:0] k3_positions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k3_valid_q <= 1'b0;
      k3_hit_q <= 1'b0;
      k3_jc_valid_q <= 1'b0;
      k3_clean_q <= 1'b0;
      k3_corrected_q <= 1'b0;
      k3_ctx_q <= '0;
      k3_cm_q <= '0;
      k3_positions_q <= '0;
    end else begin
      k3_valid_q <= k2_valid_q;
      if (k2_valid_q) begin
        k3_hit_q <= k2_hit_q;
        k3_jc_valid_q <= k2_jc_valid_q;
        k3_clean_q <= (k2_syndrome_q == '0);
        k3_corrected_q <= k2_correctable;
        k3_ctx_q <= k2_ctx_q;
        k3_cm_q <= k2_cm_q ^ k2_flip[23:8];
        k3_positions_q <= k2_positions_q;
      end
    end
  end

  // STAGE 4 CM UPDATE
  // A context without a good JC has no Cm for the next multiframe, so the previous Cm never
  // decodes it. A realignment drops every Cm too, because the multiframe that it starts may get
  // no scan of its own JC.
  logic k3_checked;
  logic k3_accept;
  logic k3_error;

  assign k3_checked = k3_valid_q && k3_hit_q && k3_jc_valid_q;
  assign k3_accept = k3_checked && (k3_clean_q || k3_corrected_q) && (k3_cm_q <= k3_positions_q);
  assign k3_error = k3_checked && !k3_accept;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_cm
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cm_next_q[c] <= '0;
        gap_next_q[c] <= '1;
        cm_next_valid_q[c] <= 1'b0;
      end else if (port_fail || scan_start || mf_realign) begin
        cm_next_valid_q[c] <= 1'b0;
      end else if (k3_accept && (k3_ctx_q == CTX)) begin
        cm_next_q[c] <= k3_cm_q;
        gap_next_q[c] <= k3_positions_q - k3_cm_q;
        cm_next_valid_q[c] <= 1'b1;
      end
    end
  end

  // REPORTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gdm_pace_cm_valid <= 1'b0;
      gdm_pace_cm <= '0;
      gdm_csr_evt_valid <= 1'b0;
      gdm_csr_evt <= '0;
    end else begin
      gdm_pace_cm_valid <= k3_accept && !port_fail;
      gdm_csr_evt_valid <= (k3_error || (k3_accept && !k3_clean_q)) && !port_fail;
      if (k3_valid_q) begin
        gdm_pace_cm.ctx <= k3_ctx_q;
        gdm_pace_cm.cm <= k3_cm_q;
        gdm_csr_evt.jc_error <= k3_error;
        gdm_csr_evt.jc_corrected <= k3_accept && !k3_clean_q;
        gdm_csr_evt.ctx <= k3_ctx_q;
      end
    end
  end

endmodule
