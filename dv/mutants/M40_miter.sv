// Equivalence miter of the LO register block against its M40 copy, both reset first.
module am_looh_regs_miter
  import am_pkg::*;
  import am_looh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             csr_looh_req_valid,
    input am_looh_reg_req_t                 csr_looh_req,
    input logic                             reg_op_ack,
    input logic                             reg_op_done,
    input logic             [         31:0] reg_op_rdata,
    input logic                             cap_wr_valid,
    input logic             [          5:0] cap_wr_index,
    input logic             [          7:0] cap_wr_byte,
    input logic             [LOOH_TAPS-1:0] queue_overflow,
    input logic                             engine_live_bank
);

  // GOLD
  logic                                  looh_csr_rsp_valid;
  logic             [              31:0] looh_csr_rsp_rdata;
  logic                                  reg_op_valid;
  reg_op_t                               reg_op;
  am_looh_ctx_cfg_t [      CONTEXTS-1:0] cfg_ctx;
  logic             [LOOH_PERSIST_W-1:0] cfg_persist;
  logic                                  cfg_clear_valid;
  logic             [         CTX_W-1:0] cfg_clear_ctx;
  logic             [         CTX_W-1:0] cap_ctx;
  logic                                  cap_port;
  logic             [               2:0] cap_level;
  logic                                  looh_csr_overflow;

  am_looh_regs u_gold (.*);

  // MUTANT
  logic                                  mutant_rsp_valid;
  logic             [              31:0] mutant_rsp_rdata;
  logic                                  mutant_op_valid;
  reg_op_t                               mutant_op;
  am_looh_ctx_cfg_t [      CONTEXTS-1:0] mutant_cfg_ctx;
  logic             [LOOH_PERSIST_W-1:0] mutant_cfg_persist;
  logic                                  mutant_clear_valid;
  logic             [         CTX_W-1:0] mutant_clear_ctx;
  logic             [         CTX_W-1:0] mutant_cap_ctx;
  logic                                  mutant_cap_port;
  logic             [               2:0] mutant_cap_level;
  logic                                  mutant_overflow;

  am_looh_regs_mutant u_mutant (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_looh_req_valid(csr_looh_req_valid),
      .csr_looh_req      (csr_looh_req),
      .looh_csr_rsp_valid(mutant_rsp_valid),
      .looh_csr_rsp_rdata(mutant_rsp_rdata),
      .reg_op_valid      (mutant_op_valid),
      .reg_op            (mutant_op),
      .reg_op_ack        (reg_op_ack),
      .reg_op_done       (reg_op_done),
      .reg_op_rdata      (reg_op_rdata),
      .cfg_ctx           (mutant_cfg_ctx),
      .cfg_persist       (mutant_cfg_persist),
      .cfg_clear_valid   (mutant_clear_valid),
      .cfg_clear_ctx     (mutant_clear_ctx),
      .cap_ctx           (mutant_cap_ctx),
      .cap_port          (mutant_cap_port),
      .cap_level         (mutant_cap_level),
      .cap_wr_valid      (cap_wr_valid),
      .cap_wr_index      (cap_wr_index),
      .cap_wr_byte       (cap_wr_byte),
      .queue_overflow    (queue_overflow),
      .engine_live_bank  (engine_live_bank),
      .looh_csr_overflow (mutant_overflow)
  );

  // RESET FIRST
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // OUTPUTS
  always_comb begin
    assert (mutant_rsp_valid == looh_csr_rsp_valid);
    assert (mutant_rsp_rdata == looh_csr_rsp_rdata);
    assert (mutant_op_valid == reg_op_valid);
    assert (mutant_op == reg_op);
    assert (mutant_cfg_ctx == cfg_ctx);
    assert (mutant_cfg_persist == cfg_persist);
    assert (mutant_clear_valid == cfg_clear_valid);
    assert (mutant_clear_ctx == cfg_clear_ctx);
    assert (mutant_cap_ctx == cap_ctx);
    assert (mutant_cap_port == cap_port);
    assert (mutant_cap_level == cap_level);
    assert (mutant_overflow == looh_csr_overflow);
  end

  // STATE, so that one step of induction closes
  always_comb begin
    assert (u_mutant.state_q == u_gold.state_q);
    assert (u_gold.state_q == 2'd0 || u_mutant.op_is_tti_q == u_gold.op_is_tti_q);
    assert (u_mutant.op_q == u_gold.op_q);
    assert (u_mutant.rsp_rdata_q == u_gold.rsp_rdata_q);
    assert (u_mutant.err_q == u_gold.err_q);
    assert (u_mutant.tti_ctx_q == u_gold.tti_ctx_q);
    assert (u_mutant.tti_level_q == u_gold.tti_level_q);
    assert (u_mutant.tti_expected_q == u_gold.tti_expected_q);
    assert (u_mutant.tti_word_q == u_gold.tti_word_q);
    assert (u_mutant.cap_bytes_q == u_gold.cap_bytes_q);
    assert (u_mutant.cap_stored_q == u_gold.cap_stored_q);
  end

endmodule
