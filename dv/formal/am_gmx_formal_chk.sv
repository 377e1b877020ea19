module am_gmx_formal_chk
  import am_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      issue,
    input logic                                      mf_end,
    input logic                                      bank_q,
    input logic                                      switch_q,
    input logic           [WORD_W-1:0]               tb_word_q,
    input logic           [  MF_W-1:0]               tb_mf_q,
    input am_slot_entry_t [       1:0][   SLOTS-1:0] tbl_slot,
    input am_gmx_ctx_t    [       1:0][CONTEXTS-1:0] tbl_ctx
);

  // TABLE IN FORCE
  am_slot_entry_t [SLOTS-1:0] live_slot;
  am_gmx_ctx_t [CONTEXTS-1:0] live_ctx;
  am_slot_entry_t [SLOTS-1:0] shadow_slot;
  am_gmx_ctx_t [CONTEXTS-1:0] shadow_ctx;

  assign live_slot = tbl_slot[bank_q];
  assign live_ctx = tbl_ctx[bank_q];
  assign shadow_slot = tbl_slot[!bank_q];
  assign shadow_ctx = tbl_ctx[!bank_q];

  // HISTORY
  logic past_valid_q = 1'b0;
  logic mf_end_q;
  logic bank_past_q;
  logic issued_q = 1'b0;
  logic issue_bank_q;
  am_slot_entry_t [SLOTS-1:0] live_slot_q;
  am_gmx_ctx_t [CONTEXTS-1:0] live_ctx_q;
  am_slot_entry_t [SLOTS-1:0] shadow_slot_q;
  am_gmx_ctx_t [CONTEXTS-1:0] shadow_ctx_q;

  always_ff @(posedge clk) begin
    past_valid_q <= rst_n;
    mf_end_q <= mf_end;
    bank_past_q <= bank_q;
    live_slot_q <= live_slot;
    live_ctx_q <= live_ctx;
    shadow_slot_q <= shadow_slot;
    shadow_ctx_q <= shadow_ctx;
    if (!rst_n) begin
      issued_q <= 1'b0;
    end else if (issue) begin
      issued_q <= 1'b1;
      issue_bank_q <= bank_q;
    end
  end

  // ATOMIC SWITCH
  always_comb begin
    if (past_valid_q && rst_n) begin
      // The bank flips only at the end of a multiframe, and the switch pulse marks exactly that
      if (bank_q != bank_past_q) begin
        assert (mf_end_q);
      end
      assert (switch_q == (bank_q != bank_past_q));

      // The table in force moves only at the flip, and then as a whole to the shadow copy
      if (bank_q == bank_past_q) begin
        assert (live_slot == live_slot_q);
        assert (live_ctx == live_ctx_q);
      end else begin
        assert (live_slot == shadow_slot_q);
        assert (live_ctx == shadow_ctx_q);
      end
    end

    // Every word of a multiframe after its first sees the bank of the word before
    if (rst_n && issued_q && bank_q != issue_bank_q) begin
      assert (tb_word_q == '0 && tb_mf_q == '0);
    end
  end

endmodule
