// Prepared transmit overhead per context: TTI bytes, BDI and the BEI account of each level.
module am_looh_prep
  import am_pkg::*;
  import am_looh_pkg::*;
#(
    parameter int unsigned LOOKUPS = 2
) (
    input logic clk,
    input logic rst_n,

    input am_looh_ctx_cfg_t [CONTEXTS-1:0] cfg_ctx,
    input logic             [CONTEXTS-1:0] sel_ctx_sf,

    // Engine updates
    input logic                   engine_clear_valid,
    input logic [ CTX_W-1:0]      engine_clear_ctx,
    input logic                   engine_tti_valid,
    input logic [ CTX_W-1:0]      engine_tti_ctx,
    input logic [LEVELS-1:0][7:0] engine_tti,
    input logic                   engine_bdi_valid,
    input logic [ CTX_W-1:0]      engine_bdi_ctx,
    input logic [LEVELS-1:0]      engine_bdi,
    input logic                   engine_bei_valid,
    input logic [ CTX_W-1:0]      engine_bei_ctx,
    input logic [LEVELS-1:0][3:0] engine_bei,

    // Transmit taps
    input  logic          [LOOKUPS-1:0][CTX_W-1:0] tap_lookup_ctx,
    output am_looh_prep_t [LOOKUPS-1:0]            prep_tap,
    input  logic          [LOOKUPS-1:0]            tap_sent_valid,
    input  logic          [LOOKUPS-1:0][CTX_W-1:0] tap_sent_ctx
);

  logic [CONTEXTS-1:0][LEVELS-1:0][7:0] tti_q;
  logic [CONTEXTS-1:0][LEVELS-1:0] bdi_q;
  logic [CONTEXTS-1:0][LEVELS-1:0][BEI_ACC_W-1:0] bei_q;

  // LEVEL MASKS
  function automatic logic [LEVELS-1:0] source_mask(input logic [LEVELS-1:0][1:0] mode);
    logic [LEVELS-1:0] mask;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      mask[l] = mode[l] == MODE_SOURCE || mode[l] == MODE_BOTH;
    end
    return mask;
  endfunction

  function automatic logic [LEVELS-1:0] both_mask(input logic [LEVELS-1:0][1:0] mode);
    logic [LEVELS-1:0] mask;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      mask[l] = mode[l] == MODE_BOTH;
    end
    return mask;
  endfunction

  function automatic logic [3:0] bei_to_send(input logic [BEI_ACC_W-1:0] account);
    return (account > BEI_ACC_W'(BEI_MAX)) ? 4'(BEI_MAX) : 4'(account);
  endfunction

  // LOOKUP
  for (genvar t = 0; t < LOOKUPS; t++) begin : g_lookup
    logic [CTX_W-1:0] ctx;
    logic [LEVELS-1:0][1:0] mode;
    logic [LEVELS-1:0] both;

    assign ctx  = tap_lookup_ctx[t];
    assign mode = cfg_ctx[ctx_index(ctx)].mode;
    assign both = both_mask(mode);

    always_comb begin
      prep_tap[t] = '0;
      prep_tap[t].enable = ctx_valid(ctx) && cfg_ctx[ctx_index(ctx)].enable;
      prep_tap[t].source = source_mask(mode);
      prep_tap[t].maint = cfg_ctx[ctx_index(ctx)].tx_maint;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        prep_tap[t].tti[l] = tti_q[ctx_index(ctx)][l];
        prep_tap[t].status[l] = {
          both[l] ? bei_to_send(bei_q[ctx_index(ctx)][l]) : 4'd0,
          both[l] && (bdi_q[ctx_index(ctx)][l] || sel_ctx_sf[ctx_index(ctx)]),
          STAT_IN_USE
        };
      end
    end
  end

  // UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_q <= '0;
      bdi_q <= '0;
      bei_q <= '0;
    end else begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        for (int unsigned l = 0; l < LEVELS; l++) begin
          logic [BEI_ACC_W:0] account;
          account = {1'b0, bei_q[c][l]};
          for (int unsigned t = 0; t < LOOKUPS; t++) begin
            if (tap_sent_valid[t] && tap_sent_ctx[t] == CTX_W'(c)
                && cfg_ctx[c].mode[l] == MODE_BOTH) begin
              account = account - (BEI_ACC_W + 1)'(bei_to_send(bei_q[c][l]));
            end
          end
          if (engine_bei_valid && engine_bei_ctx == CTX_W'(c)) begin
            account = account + (BEI_ACC_W + 1)'(engine_bei[l]);
          end
          bei_q[c][l] <= account[BEI_ACC_W] ? '1 : account[BEI_ACC_W-1:0];
        end
        if (engine_tti_valid && engine_tti_ctx == CTX_W'(c)) begin
          tti_q[c] <= engine_tti;
        end
        if (engine_bdi_valid && engine_bdi_ctx == CTX_W'(c)) begin
          bdi_q[c] <= engine_bdi;
        end
        if (engine_clear_valid && engine_clear_ctx == CTX_W'(c)) begin
          tti_q[c] <= '0;
          bdi_q[c] <= '0;
          bei_q[c] <= '0;
        end
      end
    end
  end

endmodule
