module am_gmx_formal
  import am_pkg::*;
(
    input logic                                    clk,
    input logic                                    free_rst_n,
    input logic                                    free_tbl_valid,
    input logic                                    free_tbl_bank,
    input logic                                    free_tbl_is_ctx,
    input logic         [     1:0]                 free_tbl_index,
    input logic                                    free_slot_valid,
    input logic         [     1:0]                 free_slot_ctx,
    input am_ctx_cfg_t                             free_cfg_entry,
    input logic                                    free_switch_req,
    input am_gmx_cfg_t                             free_cfg,
    input logic                                    free_rd_valid,
    input am_ctx_word_t                            free_rd_word,
    input logic         [CONTEXTS-1:0][FILL_W-1:0] free_fill,
    input logic         [   PORTS-1:0]             free_pull
);

  localparam int unsigned CTX_COUNT = 4;  // contexts and slots that management can write

  logic first_q = 1'b1;
  logic rst_n;
  am_tbl_wr_t free_tbl;
  am_gmx_status_t status;
  logic tx_bank;
  logic tx_switch;
  logic tbuf_rd_valid;
  logic [CTX_W-1:0] tbuf_rd_ctx;
  logic ltx_valid;
  am_odu_word_t ltx_word;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assign rst_n = !first_q && free_rst_n;

  // FOUR CONTEXTS AND FOUR SLOTS
  // The index and the context of a slot entry are two bits wide, so the table entries above
  // them never change after reset and drop out of the proof.
  always_comb begin
    free_tbl = '0;
    free_tbl.bank = free_tbl_bank;
    free_tbl.is_ctx = free_tbl_is_ctx;
    free_tbl.index = CTX_W'(free_tbl_index);
    free_tbl.slot.valid = free_slot_valid;
    free_tbl.slot.ctx = CTX_W'(free_slot_ctx);
    free_tbl.cfg = free_cfg_entry;
  end

  am_gmx u_gmx (
      .clk               (clk),
      .rst_n             (rst_n),
      .csr_tbl_wr_valid  (free_tbl_valid),
      .csr_tbl_wr        (free_tbl),
      .csr_gmx_switch_req(free_switch_req),
      .csr_gmx_cfg       (free_cfg),
      .gmx_csr_status    (status),
      .gmx_tx_bank       (tx_bank),
      .gmx_tx_switch     (tx_switch),
      .gmx_tbuf_rd_valid (tbuf_rd_valid),
      .gmx_tbuf_rd_ctx   (tbuf_rd_ctx),
      .gmx_amp_rd_carrier(),
      .tbuf_gmx_rd_valid (free_rd_valid),
      .tbuf_gmx_rd_word  (free_rd_word),
      .tbuf_gmx_fill     (free_fill),
      .amp_gmx_carrier   ('0),
      .gmx_amp_idle      (),
      .ltx_gmx_pull      (free_pull),
      .ltx_gmx_sync      ('1),
      .gmx_ltx_valid     (ltx_valid),
      .gmx_ltx_word      (ltx_word)
  );

  // REGISTER BLOCK RULE
  // Table writes go to the bank not in force and are refused while a switch is announced.
  always_comb begin
    if (free_tbl_valid) begin
      assume (free_tbl.bank != status.bank);
      assume (!status.switch_pending);
    end
  end

endmodule
