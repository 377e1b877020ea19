// Equivalence miter of the demapper decode stage against its M20 copy, both reset first.
module am_gdm_dec_miter
  import am_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         pay_valid,
    input logic           [WORD_BITS-1:0]               pay_data,
    input logic           [   SLOT_W-1:0]               pay_slot,
    input logic                                         pay_bank,
    input logic                                         pay_mf_start,
    input logic                                         pay_deliver,
    input logic                                         pay_fail,
    input am_slot_entry_t [          1:0][   SLOTS-1:0] tbl_slot,
    input am_gmx_ctx_t    [          1:0][CONTEXTS-1:0] tbl_ctx,
    input logic           [ CONTEXTS-1:0][    CM_W-1:0] cm_next,
    input logic           [ CONTEXTS-1:0][    CM_W-1:0] gap_next,
    input logic           [ CONTEXTS-1:0]               cm_next_valid
);

  // GOLD
  logic                        dec_tbuf_valid;
  am_ctx_word_t                dec_tbuf_word;
  logic         [CONTEXTS-1:0] dec_lo_locked;

  am_gdm_dec u_gold (.*);

  // MUTANT
  logic                        mutant_valid;
  am_ctx_word_t                mutant_word;
  logic         [CONTEXTS-1:0] mutant_locked;

  am_gdm_dec_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .pay_valid     (pay_valid),
      .pay_data      (pay_data),
      .pay_slot      (pay_slot),
      .pay_bank      (pay_bank),
      .pay_mf_start  (pay_mf_start),
      .pay_deliver   (pay_deliver),
      .pay_fail     (pay_fail),
      .tbl_slot      (tbl_slot),
      .tbl_ctx       (tbl_ctx),
      .cm_next       (cm_next),
      .gap_next      (gap_next),
      .cm_next_valid (cm_next_valid),
      .dec_tbuf_valid(mutant_valid),
      .dec_tbuf_word (mutant_word),
      .dec_lo_locked (mutant_locked)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // LEGAL INDEXES
  // An index past the end of a table reads as undefined, which the solver may fill differently
  // in the two copies. Payload words carry slots 0 to 79 and the tables name contexts 0 to 79,
  // so both are assumed.
  always_comb begin
    assume (32'(pay_slot) < SLOTS);
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assume (32'(tbl_slot[b][s].ctx) < CONTEXTS);
      end
    end
  end

  // OUTPUTS
  always_comb begin
    assert (mutant_valid == dec_tbuf_valid);
    assert (mutant_word == dec_tbuf_word);
    assert (mutant_locked == dec_lo_locked);
  end

  // STATE, so that one step of induction closes
  // The stage 3 context flags may differ only while stage 3 holds no word.
  always_comb begin
    assert (32'(u_gold.d1_slot_q) < SLOTS);
    assert (32'(u_gold.d2_ctx_q) < CONTEXTS);
    assert (u_mutant.d1_valid_q == u_gold.d1_valid_q);
    assert (u_mutant.d1_data_q == u_gold.d1_data_q);
    assert (u_mutant.d1_slot_q == u_gold.d1_slot_q);
    assert (u_mutant.d1_bank_q == u_gold.d1_bank_q);
    assert (u_mutant.d1_mf_start_q == u_gold.d1_mf_start_q);
    assert (u_mutant.d1_deliver_q == u_gold.d1_deliver_q);
    assert (u_mutant.cm_cur_q == u_gold.cm_cur_q);
    assert (u_mutant.gap_cur_q == u_gold.gap_cur_q);
    assert (u_mutant.cm_cur_valid_q == u_gold.cm_cur_valid_q);
    assert (u_mutant.d2_valid_q == u_gold.d2_valid_q);
    assert (u_mutant.d2_data_q == u_gold.d2_data_q);
    assert (u_mutant.d2_ctx_q == u_gold.d2_ctx_q);
    assert (u_mutant.d2_is_ctx_q == u_gold.d2_is_ctx_q);
    assert (u_mutant.d2_mf_start_q == u_gold.d2_mf_start_q);
    assert (u_mutant.d2_deliver_q == u_gold.d2_deliver_q);
    assert (u_mutant.acc_q == u_gold.acc_q);
    assert (u_mutant.stale_q == u_gold.stale_q);
    assert (u_mutant.lo_q == u_gold.lo_q);
    assert (u_mutant.d3_valid_q == u_gold.d3_valid_q);
    assert (u_mutant.d3_data_q == u_gold.d3_data_q);
    assert (u_mutant.d3_ctx_q == u_gold.d3_ctx_q);
    assert (!u_gold.d3_valid_q || u_mutant.d3_is_ctx_q == u_gold.d3_is_ctx_q);
    assert (u_mutant.d3_deliver_q == u_gold.d3_deliver_q);
    assert (u_mutant.d3_acc_q == u_gold.d3_acc_q);
    assert (u_mutant.d3_cm_q == u_gold.d3_cm_q);
    assert (u_mutant.d3_gap_q == u_gold.d3_gap_q);
    assert (u_mutant.d3_cm_valid_q == u_gold.d3_cm_valid_q);
    assert (u_mutant.d3_lo_q == u_gold.d3_lo_q);
  end

endmodule
