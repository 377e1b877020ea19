// Owner search of a carrier position: the sub-tributary of its slot and of its JC.
module am_amp_owner
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input am_amp_ctx_t [1:0][CONTEXTS-1:0] tbl_ctx,
    input logic        [1:0][CONTEXTS-1:0] tbl_leave,

    input logic                  in_valid,
    input logic [     CTX_W-1:0] carrier_ctx,
    input logic                  slot_valid,
    input logic                  slot_bank,
    input logic [AMP_SLOT_W-1:0] slot,
    input logic                  slot_lag,    // slot_bank is not the ODU4 bank
    input logic                  jc_valid,
    input logic                  jc_bank,
    input logic                  jc_lag,      // jc_bank is not the ODU4 bank
    input logic [AMP_SLOT_W-1:0] f,

    // One cycle after the input
    output logic             sub_hit,
    output logic [CTX_W-1:0] sub,
    output logic             sub_leave,  // sub is flagged in tbl_leave of slot_bank
    output logic             jc_any,
    output logic [CTX_W-1:0] jc_sub
);

  // SEARCH
  // A sub-tributary that leaves the carrier in the ODU4 bank is no longer its owner there
  logic [CONTEXTS-1:0] slot_hit;
  logic [CONTEXTS-1:0] jc_hit;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_search
    assign slot_hit[c] = slot_valid && tbl_ctx[slot_bank][c].placed
        && (tbl_ctx[slot_bank][c].parent == carrier_ctx)
        && tbl_ctx[slot_bank][c].carrier_slots[slot] && !(slot_lag && tbl_leave[slot_bank][c]);
    assign jc_hit[c] = jc_valid && tbl_ctx[jc_bank][c].placed
        && (tbl_ctx[jc_bank][c].parent == carrier_ctx) && (tbl_ctx[jc_bank][c].first_slot == f)
        && !(jc_lag && tbl_leave[jc_bank][c]);
  end

  // ENCODE
  logic [CONTEXTS-1:0] slot_hit_q;
  logic [CONTEXTS-1:0] jc_hit_q;
  logic [CONTEXTS-1:0] leave_hit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_hit_q  <= '0;
      jc_hit_q    <= '0;
      leave_hit_q <= '0;
    end else if (in_valid) begin
      slot_hit_q  <= slot_hit;
      jc_hit_q    <= jc_hit;
      leave_hit_q <= slot_hit & tbl_leave[slot_bank];
    end
  end

  always_comb begin
    sub = '0;
    jc_sub = '0;
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      sub = sub | (slot_hit_q[c] ? CTX_W'(c) : '0);
      jc_sub = jc_sub | (jc_hit_q[c] ? CTX_W'(c) : '0);
    end
    sub_hit = |slot_hit_q;
    sub_leave = |leave_hit_q;
    jc_any  = |jc_hit_q;
  end

endmodule
