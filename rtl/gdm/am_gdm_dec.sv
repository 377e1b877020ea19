// Per-context GMP decode and LO ODU frame delineation for one port.
module am_gdm_dec
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 pay_valid,
    input logic [WORD_BITS-1:0] pay_data,
    input logic [   SLOT_W-1:0] pay_slot,
    input logic                 pay_bank,
    input logic                 pay_mf_start,  // first payload word of a multiframe
    input logic                 pay_deliver,
    input logic                 pay_fail,  // pay word written while its port had failed

    input am_slot_entry_t [1:0][SLOTS-1:0]    tbl_slot,
    input am_gmx_ctx_t    [1:0][CONTEXTS-1:0] tbl_ctx,

    input logic [CONTEXTS-1:0][CM_W-1:0] cm_next,
    input logic [CONTEXTS-1:0][CM_W-1:0] gap_next,
    input logic [CONTEXTS-1:0]           cm_next_valid,

    output logic                        dec_tbuf_valid,
    output am_ctx_word_t                dec_tbuf_word,
    output logic         [CONTEXTS-1:0] dec_lo_locked
);

  // LO frame over lost words, locked but waiting for a FAS
  function automatic am_lo_frame_t lo_held(input am_lo_frame_t frame);
    am_lo_frame_t held;
    held = frame;
    held.cand = 1'b0;
    held.rephase = 1'b1;
    return held;
  endfunction

  // STAGE 1 SLOT LOOKUP
  logic d1_valid_q;
  logic [WORD_BITS-1:0] d1_data_q;
  logic [SLOT_W-1:0] d1_slot_q;
  logic d1_bank_q;
  logic d1_mf_start_q;
  logic d1_deliver_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_data_q <= '0;
      d1_slot_q <= '0;
      d1_bank_q <= 1'b0;
      d1_mf_start_q <= 1'b0;
      d1_deliver_q <= 1'b0;
    end else begin
      d1_valid_q <= pay_valid;
      if (pay_valid) begin
        d1_data_q <= pay_data;
        d1_slot_q <= pay_slot;
        d1_bank_q <= pay_bank;
        d1_mf_start_q <= pay_mf_start;
        d1_deliver_q <= pay_deliver;
      end
    end
  end

  am_slot_entry_t d1_entry;
  logic d1_is_ctx;

  assign d1_entry = tbl_slot[d1_bank_q][d1_slot_q];
  assign d1_is_ctx = d1_entry.valid && ctx_valid(d1_entry.ctx)
      && tbl_ctx[d1_bank_q][ctx_index(d1_entry.ctx)].enable
      && !tbl_ctx[d1_bank_q][ctx_index(d1_entry.ctx)].sub;

  // Cm in force, loaded as the first word of a multiframe leaves stage 1
  logic [CONTEXTS-1:0][CM_W-1:0] cm_cur_q;
  logic [CONTEXTS-1:0][CM_W-1:0] gap_cur_q;
  logic [CONTEXTS-1:0] cm_cur_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_cur_q <= '0;
      gap_cur_q <= '1;
      cm_cur_valid_q <= '0;
    end else if (pay_fail) begin
      cm_cur_valid_q <= '0;
    end else if (d1_valid_q && d1_mf_start_q) begin
      cm_cur_q <= cm_next;
      gap_cur_q <= gap_next;
      cm_cur_valid_q <= cm_next_valid;
    end
  end

  // STAGE 2 CONTEXT STATE READ
  logic d2_valid_q;
  logic [WORD_BITS-1:0] d2_data_q;
  logic [CTX_W-1:0] d2_ctx_q;
  logic d2_is_ctx_q;
  logic d2_mf_start_q;
  logic d2_deliver_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d2_valid_q <= 1'b0;
      d2_data_q <= '0;
      d2_ctx_q <= '0;
      d2_is_ctx_q <= 1'b0;
      d2_mf_start_q <= 1'b0;
      d2_deliver_q <= 1'b0;
    end else begin
      d2_valid_q <= d1_valid_q;
      if (d1_valid_q) begin
        d2_data_q <= d1_data_q;
        d2_ctx_q <= d1_entry.ctx;
        d2_is_ctx_q <= d1_is_ctx;
        d2_mf_start_q <= d1_mf_start_q;
        d2_deliver_q <= d1_deliver_q;
      end
    end
  end

  logic [CONTEXTS-1:0][CM_W-1:0] acc_q;
  logic [CONTEXTS-1:0] stale_q;
  am_lo_frame_t [CONTEXTS-1:0] lo_q;

  logic d3_write;
  logic [CTX_W-1:0] d3_ctx_q;
  logic [CM_W-1:0] acc_new;
  am_lo_frame_t lo_new;
  logic forward;
  logic [CM_W-1:0] acc_op;
  am_lo_frame_t lo_op;

  assign forward = d3_write && (d3_ctx_q == d2_ctx_q);

  always_comb begin
    if (d2_mf_start_q) begin
      acc_op = '0;
    end else if (forward) begin
      acc_op = acc_new;
    end else if (stale_q[ctx_index(d2_ctx_q)]) begin
      acc_op = '0;
    end else begin
      acc_op = acc_q[ctx_index(d2_ctx_q)];
    end
    if (forward) begin
      lo_op = lo_new;
    end else begin
      lo_op = lo_q[ctx_index(d2_ctx_q)];
    end
  end

  // STAGE 3 DATA OR STUFF
  logic d3_valid_q;
  logic [WORD_BITS-1:0] d3_data_q;
  logic d3_is_ctx_q;
  logic d3_deliver_q;
  logic [CM_W-1:0] d3_acc_q;
  logic [CM_W-1:0] d3_cm_q;
  logic [CM_W-1:0] d3_gap_q;
  logic d3_cm_valid_q;
  am_lo_frame_t d3_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d3_valid_q <= 1'b0;
      d3_data_q <= '0;
      d3_ctx_q <= '0;
      d3_is_ctx_q <= 1'b0;
      d3_deliver_q <= 1'b0;
      d3_acc_q <= '0;
      d3_cm_q <= '0;
      d3_gap_q <= '0;
      d3_cm_valid_q <= 1'b0;
      d3_lo_q <= '0;
    end else begin
      d3_valid_q <= d2_valid_q;
      if (d2_valid_q) begin
        d3_data_q <= d2_data_q;
        d3_ctx_q <= d2_ctx_q;
        d3_is_ctx_q <= d2_is_ctx_q;
        d3_deliver_q <= d2_deliver_q;
        d3_acc_q <= acc_op;
        d3_cm_q <= cm_cur_q[ctx_index(d2_ctx_q)];
        d3_gap_q <= gap_cur_q[ctx_index(d2_ctx_q)];
        d3_cm_valid_q <= cm_cur_valid_q[ctx_index(d2_ctx_q)];
        d3_lo_q <= lo_op;
      end
    end
  end

  logic wrap;
  logic data_word;
  logic positions_known;
  am_lo_frame_t lo_delin;
  logic sof;

  assign d3_write = d3_valid_q && d3_is_ctx_q;
  assign wrap = (d3_acc_q >= d3_gap_q);
  assign acc_new = wrap ? (d3_acc_q - d3_gap_q) : (d3_acc_q + d3_cm_q);
  assign data_word = d3_is_ctx_q && wrap;

  // LO DELINEATION
  // Until a multiframe starts with a fresh Cm after a failure, a realignment or a lost JC, the
  // data and stuff positions are unknown. The framer skips those words and keeps its
  // lock, marked for a re-phase at the next FAS, because the words lost in between leave its
  // flywheel position wrong. A frame found on them would slip once the true positions return.
  assign positions_known = d3_deliver_q && d3_cm_valid_q;

  am_lo_delin u_delin (
      .data_word(data_word && positions_known),
      .word     (d3_data_q),
      .frame    (d3_lo_q),
      .frame_new(lo_delin),
      .sof      (sof)
  );

  assign lo_new = positions_known ? lo_delin : lo_held(d3_lo_q);

  // Context state write
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_state
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic state_wr_en;

    assign state_wr_en = d3_write && (d3_ctx_q == CTX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        acc_q[c] <= '0;
      end else if (state_wr_en) begin
        acc_q[c] <= acc_new;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stale_q[c] <= 1'b1;
      end else if (d2_valid_q && d2_mf_start_q) begin
        stale_q[c] <= 1'b1;
      end else if (state_wr_en) begin
        stale_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lo_q[c] <= '0;
      end else if (state_wr_en) begin
        lo_q[c] <= lo_new;
      end else if (pay_fail) begin
        lo_q[c] <= lo_held(lo_q[c]);
      end
    end

    // A lock held over a failure counts only once the context has a fresh Cm again, so its server
    // failure ends when its words flow
    assign dec_lo_locked[c] = lo_q[c].locked && cm_cur_valid_q[c];
  end

  // OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_tbuf_valid <= 1'b0;
      dec_tbuf_word  <= '0;
    end else begin
      dec_tbuf_valid <= d3_valid_q && data_word && d3_deliver_q && d3_cm_valid_q;
      if (d3_valid_q && data_word) begin
        dec_tbuf_word.ctx  <= d3_ctx_q;
        dec_tbuf_word.sof  <= sof;
        dec_tbuf_word.data <= d3_data_q;
      end
    end
  end

endmodule
