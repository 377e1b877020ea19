// Equivalence miter of the Cm generator against its M16 copy, both reset first.
module am_gmx_cm_miter
  import am_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        cm_start_valid,
    input logic           [    MF_W-1:0]               cm_start_mf,
    input logic                                        cm_start_bank,
    input am_slot_entry_t [         1:0][   SLOTS-1:0] tbl_slot,
    input am_gmx_ctx_t    [         1:0][CONTEXTS-1:0] tbl_ctx,
    input logic           [CONTEXTS-1:0][  FILL_W-1:0] tbuf_gmx_fill,
    input logic           [CONTEXTS-1:0]               ctx_ais
);

  // GOLD
  logic             cm_wr_valid;
  logic [CTX_W-1:0] cm_wr_ctx;
  logic [ CM_W-1:0] cm_wr_cm;
  logic [ CM_W-1:0] cm_wr_gap;
  logic [      7:0] cm_jc1;
  logic [      7:0] cm_jc2;
  logic [      7:0] cm_jc3;

  am_gmx_cm u_gold (.*);

  // MUTANT
  logic             mutant_wr_valid;
  logic [CTX_W-1:0] mutant_wr_ctx;
  logic [ CM_W-1:0] mutant_wr_cm;
  logic [ CM_W-1:0] mutant_wr_gap;
  logic [      7:0] mutant_jc1;
  logic [      7:0] mutant_jc2;
  logic [      7:0] mutant_jc3;

  am_gmx_cm_mutant u_mutant (
      .clk           (clk),
      .rst_n         (rst_n),
      .cm_start_valid(cm_start_valid),
      .cm_start_mf   (cm_start_mf),
      .cm_start_bank (cm_start_bank),
      .tbl_slot      (tbl_slot),
      .tbl_ctx       (tbl_ctx),
      .tbuf_gmx_fill (tbuf_gmx_fill),
      .ctx_ais       (ctx_ais),
      .cm_wr_valid   (mutant_wr_valid),
      .cm_wr_ctx     (mutant_wr_ctx),
      .cm_wr_cm      (mutant_wr_cm),
      .cm_wr_gap     (mutant_wr_gap),
      .cm_jc1        (mutant_jc1),
      .cm_jc2        (mutant_jc2),
      .cm_jc3        (mutant_jc3)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // LEGAL INDEXES
  // An index past the end of a table reads as undefined, which the solver may fill differently
  // in the two copies. The mapper issues multiframe frames 0 to 79 and the tables name contexts
  // 0 to 79, so both are assumed.
  always_comb begin
    assume (32'(cm_start_mf) < MF_FRAMES);
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        assume (32'(tbl_slot[b][s].ctx) < CONTEXTS);
      end
    end
  end

  // OUTPUTS
  always_comb begin
    assert (mutant_wr_valid == cm_wr_valid);
    assert (mutant_wr_ctx == cm_wr_ctx);
    assert (mutant_wr_cm == cm_wr_cm);
    assert (mutant_wr_gap == cm_wr_gap);
    assert (mutant_jc1 == cm_jc1);
    assert (mutant_jc2 == cm_jc2);
    assert (mutant_jc3 == cm_jc3);
  end

  // STATE, so that one step of induction closes
  // The stage 6 hit flags may differ only while stage 6 holds no word.
  always_comb begin
    assert (32'(u_gold.s1_mf_q) < MF_FRAMES);
    assert (32'(u_gold.s2_ctx_q) < CONTEXTS);
    assert (u_mutant.frac_q == u_gold.frac_q);
    assert (u_mutant.s1_valid_q == u_gold.s1_valid_q);
    assert (u_mutant.s1_mf_q == u_gold.s1_mf_q);
    assert (u_mutant.s1_bank_q == u_gold.s1_bank_q);
    assert (u_mutant.s2_valid_q == u_gold.s2_valid_q);
    assert (u_mutant.s2_hit_q == u_gold.s2_hit_q);
    assert (u_mutant.s2_ctx_q == u_gold.s2_ctx_q);
    assert (u_mutant.s2_slots_q == u_gold.s2_slots_q);
    assert (u_mutant.s2_nominal_q == u_gold.s2_nominal_q);
    assert (u_mutant.s3_valid_q == u_gold.s3_valid_q);
    assert (u_mutant.s3_hit_q == u_gold.s3_hit_q);
    assert (u_mutant.s3_ais_q == u_gold.s3_ais_q);
    assert (u_mutant.s3_ctx_q == u_gold.s3_ctx_q);
    assert (u_mutant.s3_fill_q == u_gold.s3_fill_q);
    assert (u_mutant.s3_nominal_q == u_gold.s3_nominal_q);
    assert (u_mutant.s3_frac_q == u_gold.s3_frac_q);
    assert (u_mutant.s3_target_q == u_gold.s3_target_q);
    assert (u_mutant.s3_positions_q == u_gold.s3_positions_q);
    assert (u_mutant.s4_valid_q == u_gold.s4_valid_q);
    assert (u_mutant.s4_hit_q == u_gold.s4_hit_q);
    assert (u_mutant.s4_ctx_q == u_gold.s4_ctx_q);
    assert (u_mutant.s4_base_q == u_gold.s4_base_q);
    assert (u_mutant.s4_error_q == u_gold.s4_error_q);
    assert (u_mutant.s4_positions_q == u_gold.s4_positions_q);
    assert (u_mutant.s5_valid_q == u_gold.s5_valid_q);
    assert (u_mutant.s5_hit_q == u_gold.s5_hit_q);
    assert (u_mutant.s5_ctx_q == u_gold.s5_ctx_q);
    assert (u_mutant.s5_sum_q == u_gold.s5_sum_q);
    assert (u_mutant.s5_positions_q == u_gold.s5_positions_q);
    assert (u_mutant.s6_valid_q == u_gold.s6_valid_q);
    assert (!u_gold.s6_valid_q || u_mutant.s6_hit_q == u_gold.s6_hit_q);
    assert (u_mutant.s6_ctx_q == u_gold.s6_ctx_q);
    assert (u_mutant.s6_cm_q == u_gold.s6_cm_q);
    assert (u_mutant.s6_positions_q == u_gold.s6_positions_q);
  end

endmodule
