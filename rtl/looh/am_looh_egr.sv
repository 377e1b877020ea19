// Egress rewrite stage in front of the AXI output: TCM sink clearing and maintenance signals.
module am_looh_egr
  import am_pkg::*;
  import am_looh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input am_looh_ctx_cfg_t [CONTEXTS-1:0] cfg_ctx,
    input logic             [CONTEXTS-1:0] egr_ctx_ais,

    // From the pacer
    input  logic [WORD_BITS-1:0] pace_egr_tdata,
    input  logic                 pace_egr_tvalid,
    output logic                 pace_egr_tready,
    input  logic [    CTX_W-1:0] pace_egr_tdest,
    input  logic                 pace_egr_tuser,

    // AXI output
    output logic [WORD_BITS-1:0] egr_tdata,
    output logic                 egr_tvalid,
    input  logic                 egr_tready,
    output logic [    CTX_W-1:0] egr_tdest,
    output logic                 egr_tuser
);

  localparam int unsigned OH_BYTES = LANE_BITS / 8;
  localparam logic [LANE_BITS-1:0] OH_KEEP = {{(OH_BYTES - 1) {8'h00}}, 8'hFF};

  // WORD INDEX
  logic [CONTEXTS-1:0][FRAME_WORD_W-1:0] index_q;
  logic [CONTEXTS-1:0] synced_q;
  logic [CTX_W-1:0] ctx;
  logic accept;
  logic enabled;
  logic synced;
  logic [FRAME_WORD_W-1:0] word_index;
  logic [LEVELS-1:0][1:0] mode;
  am_maint_e egr_maint;
  logic [CONTEXTS-1:0] ctx_enable;

  always_comb begin
    for (int unsigned c = 0; c < CONTEXTS; c++) begin
      ctx_enable[c] = cfg_ctx[c].enable;
    end
  end

  assign ctx = pace_egr_tdest;
  assign mode = cfg_ctx[ctx].mode;
  assign egr_maint = cfg_ctx[ctx].egr_maint;
  assign accept = pace_egr_tvalid && pace_egr_tready;
  assign enabled = ctx < CTX_W'(CONTEXTS) && ctx_enable[ctx];
  assign synced = enabled && (pace_egr_tuser || synced_q[ctx]);
  assign word_index = pace_egr_tuser ? '0 : index_q[ctx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q  <= '0;
      synced_q <= '0;
    end else begin
      synced_q <= synced_q & ctx_enable;
      if (accept && enabled) begin
        index_q[ctx]  <= (word_index >= WORD_DONE) ? WORD_OVER : word_index + 1'b1;
        synced_q[ctx] <= synced;
      end
    end
  end

  // REWRITE
  am_maint_e maint;
  logic [WORD_BITS-1:0] data;

  always_comb begin
    maint = MAINT_NONE;
    if (enabled) begin
      maint = egr_ctx_ais[ctx] ? MAINT_AIS : egr_maint;
    end
  end

  always_comb begin
    data = pace_egr_tdata;
    if (maint != MAINT_NONE) begin
      data = maint_word(maint);
      if (pace_egr_tuser) begin
        data[WORD_BITS-1-:LANE_BITS] = (pace_egr_tdata[WORD_BITS-1-:LANE_BITS] & ~OH_KEEP)
            | (data[WORD_BITS-1-:LANE_BITS] & OH_KEEP);
      end
    end else if (synced) begin
      for (int unsigned l = 1; l < LEVELS; l++) begin
        if (mode[l] == MODE_SINK || mode[l] == MODE_BOTH) begin
          if (word_index == WORD_ROW2 || word_index == WORD_ROW4) begin
            data[WORD_BITS-1-2*LANE_BITS-8*l-:8] = 8'h00;
          end
          if (word_index == WORD_ROW3) begin
            data[WORD_BITS-1-8*l-:8] = 8'h00;
          end
        end
      end
    end
  end

  // OUTPUT REGISTER
  assign pace_egr_tready = !egr_tvalid || egr_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_tvalid <= 1'b0;
      egr_tdata  <= '0;
      egr_tdest  <= '0;
      egr_tuser  <= 1'b0;
    end else if (pace_egr_tready) begin
      egr_tvalid <= pace_egr_tvalid;
      if (pace_egr_tvalid) begin
        egr_tdata <= data;
        egr_tdest <= pace_egr_tdest;
        egr_tuser <= pace_egr_tuser;
      end
    end
  end

endmodule
