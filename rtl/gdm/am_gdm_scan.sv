// JC scan of one receive port, turning the stored JC of a multiframe into the next Cm.
module am_gdm_scan
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                             scan_start,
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

  // STAGE 2 CRC AND RANGE
  logic k2_valid_q;
  logic k2_hit_q;
  logic k2_jc_valid_q;
  logic k2_crc_ok_q;
  logic [CTX_W-1:0] k2_ctx_q;
  logic [CM_W-1:0] k2_cm_q;
  logic [CM_W-1:0] k2_positions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k2_valid_q <= 1'b0;
      k2_hit_q <= 1'b0;
      k2_jc_valid_q <= 1'b0;
      k2_crc_ok_q <= 1'b0;
      k2_ctx_q <= '0;
      k2_cm_q <= '0;
      k2_positions_q <= '0;
    end else begin
      k2_valid_q <= k1_valid_q;
      if (k1_valid_q) begin
        k2_hit_q <= k1_hit_q;
        k2_jc_valid_q <= k1_jc_valid_q;
        k2_crc_ok_q <= (jc_crc8(k1_jc_q[23:8]) == k1_jc_q[7:0]);
        k2_ctx_q <= k1_ctx_q;
        k2_cm_q <= k1_jc_q[23:8];
        k2_positions_q <= {k1_slots_q, 9'd0} - CM_W'({k1_slots_q, 5'd0})
            - CM_W'({k1_slots_q, 1'b0}) - CM_W'(k1_slots_q);
      end
    end
  end

  // Bad CRC or Cm above P keeps the Cm in hand
  logic k2_accept;
  logic k2_error;

  assign k2_accept = k2_valid_q && k2_hit_q && k2_jc_valid_q && k2_crc_ok_q
      && (k2_cm_q <= k2_positions_q);
  assign k2_error = k2_valid_q && k2_hit_q && k2_jc_valid_q && !k2_accept;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_cm
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cm_next_q[c] <= '0;
        gap_next_q[c] <= '1;
        cm_next_valid_q[c] <= 1'b0;
      end else if (port_fail) begin
        cm_next_valid_q[c] <= 1'b0;
      end else if (k2_accept && (k2_ctx_q == CTX)) begin
        cm_next_q[c] <= k2_cm_q;
        gap_next_q[c] <= k2_positions_q - k2_cm_q;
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
      gdm_pace_cm_valid <= k2_valid_q && k2_hit_q && !port_fail
          && (k2_accept || cm_next_valid_q[ctx_index(k2_ctx_q)]);
      gdm_csr_evt_valid <= k2_error && !port_fail;
      if (k2_valid_q) begin
        gdm_pace_cm.ctx <= k2_ctx_q;
        gdm_pace_cm.cm <= k2_accept ? k2_cm_q : cm_next_q[ctx_index(k2_ctx_q)];
        gdm_csr_evt.jc_error <= k2_error;
        gdm_csr_evt.ctx <= k2_ctx_q;
      end
    end
  end

endmodule
