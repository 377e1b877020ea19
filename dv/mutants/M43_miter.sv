// Equivalence miter of the carrier word assembly against its M43 copy, both reset first.
module am_amp_asm_miter
  import am_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input am_amp_late_t                         back,
    input logic         [    CONTEXTS-1:0]      found,
    input logic         [AMP_CARRIERS-1:0][1:0] entry_jc,
    input logic                                 tbuf_amp_rd_valid,
    input am_ctx_word_t                         tbuf_amp_rd_word,
    input logic                                 looh_amp_tap_valid,
    input logic         [   WORD_BITS-1:0]      looh_amp_tap_data
);

  // GOLD
  logic found_set;
  logic [CTX_W-1:0] found_set_ctx;
  logic amp_looh_tap_valid;
  am_ctx_word_t amp_looh_tap_word;
  logic [CTX_W-1:0] amp_looh_tap_carrier;
  logic amp_gmx_rd_valid;
  am_ctx_word_t amp_gmx_rd_word;

  am_amp_asm u_gold (.*);

  // MUTANT
  logic mutant_found_set;
  logic [CTX_W-1:0] mutant_found_set_ctx;
  logic mutant_tap_valid;
  am_ctx_word_t mutant_tap_word;
  logic [CTX_W-1:0] mutant_tap_carrier;
  logic mutant_rd_valid;
  am_ctx_word_t mutant_rd_word;

  am_amp_asm_mutant u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .back                (back),
      .found               (found),
      .entry_jc            (entry_jc),
      .tbuf_amp_rd_valid   (tbuf_amp_rd_valid),
      .tbuf_amp_rd_word    (tbuf_amp_rd_word),
      .found_set           (mutant_found_set),
      .found_set_ctx       (mutant_found_set_ctx),
      .amp_looh_tap_valid  (mutant_tap_valid),
      .amp_looh_tap_word   (mutant_tap_word),
      .amp_looh_tap_carrier(mutant_tap_carrier),
      .looh_amp_tap_valid  (looh_amp_tap_valid),
      .looh_amp_tap_data   (looh_amp_tap_data),
      .amp_gmx_rd_valid    (mutant_rd_valid),
      .amp_gmx_rd_word     (mutant_rd_word)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Entries past the carrier table read as X, which the solver would pick apart in the two copies
  always_comb assume (back.entry < AMP_CARRIERS);

  // OUTPUTS
  always_comb begin
    assert (mutant_found_set == found_set);
    assert (mutant_found_set_ctx == found_set_ctx);
    assert (mutant_tap_valid == amp_looh_tap_valid);
    assert (mutant_tap_word == amp_looh_tap_word);
    assert (mutant_tap_carrier == amp_looh_tap_carrier);
    assert (mutant_rd_valid == amp_gmx_rd_valid);
    assert (mutant_rd_word == amp_gmx_rd_word);
  end

  // STATE, so that one step of induction closes
  always_comb begin
    assert (u_mutant.r_q == u_gold.r_q);
    assert (u_mutant.r_payload_q == u_gold.r_payload_q);
    assert (u_mutant.r_sof_q == u_gold.r_sof_q);
    assert (!u_gold.r_q.valid || u_mutant.r_tap_q == u_gold.r_tap_q);
    assert (u_mutant.s_q == u_gold.s_q);
    assert (u_mutant.s_payload_q == u_gold.s_payload_q);
    assert (u_mutant.s_sof_q == u_gold.s_sof_q);
    assert (u_mutant.s_tap_q == u_gold.s_tap_q);
    assert (u_mutant.prev_q == u_gold.prev_q);
    assert (u_gold.r_q.entry < AMP_CARRIERS);
    assert (u_gold.s_q.entry < AMP_CARRIERS);
  end

endmodule
