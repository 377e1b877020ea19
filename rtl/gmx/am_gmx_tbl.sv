// Double-buffered slot and context table copy for the GMP mapper and demapper.
module am_gmx_tbl
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       csr_tbl_wr_valid,
    input am_tbl_wr_t csr_tbl_wr,

    output am_slot_entry_t [1:0][SLOTS-1:0]    tbl_slot,
    output am_gmx_ctx_t    [1:0][CONTEXTS-1:0] tbl_ctx
);

  // SLOT TABLE
  for (genvar b = 0; b < 2; b++) begin : g_bank
    localparam logic BANK = 1'(b);

    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      localparam logic [SLOT_W-1:0] SLOT = SLOT_W'(s);
      logic slot_wr_en;

      assign slot_wr_en = csr_tbl_wr_valid && !csr_tbl_wr.is_ctx && (csr_tbl_wr.bank == BANK)
          && (csr_tbl_wr.index == SLOT);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbl_slot[b][s] <= '0;
        end else if (slot_wr_en) begin
          tbl_slot[b][s] <= csr_tbl_wr.slot;
        end
      end
    end

    // CONTEXT TABLE
    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
      logic ctx_wr_en;

      assign ctx_wr_en = csr_tbl_wr_valid && csr_tbl_wr.is_ctx && (csr_tbl_wr.bank == BANK)
          && (csr_tbl_wr.index == CTX);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbl_ctx[b][c] <= '0;
        end else if (ctx_wr_en) begin
          tbl_ctx[b][c].enable     <= csr_tbl_wr.cfg.enable;
          tbl_ctx[b][c].sub        <= csr_tbl_wr.cfg.sub;
          tbl_ctx[b][c].slot_count <= csr_tbl_wr.cfg.slot_count;
          tbl_ctx[b][c].first_slot <= csr_tbl_wr.cfg.first_slot;
          tbl_ctx[b][c].cm_nominal <= csr_tbl_wr.cfg.cm_nominal;
        end
      end
    end
  end

endmodule
