// Per-context Cm choice from ingress buffer fill, with the JC bytes it is sent in.
module am_gmx_cm
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            cm_start_valid,  // word 0 of a frame issued
    input logic [MF_W-1:0] cm_start_mf,
    input logic            cm_start_bank,   // bank that governs the next multiframe

    input am_slot_entry_t [         1:0][   SLOTS-1:0] tbl_slot,
    input am_gmx_ctx_t    [         1:0][CONTEXTS-1:0] tbl_ctx,
    input logic           [CONTEXTS-1:0][  FILL_W-1:0] tbuf_gmx_fill,
    input logic           [CONTEXTS-1:0]               ctx_ais,

    output logic             cm_wr_valid,
    output logic [CTX_W-1:0] cm_wr_ctx,
    output logic [ CM_W-1:0] cm_wr_cm,
    output logic [ CM_W-1:0] cm_wr_gap,    // P - Cm
    output logic [      7:0] cm_jc1,
    output logic [      7:0] cm_jc2,
    output logic [      7:0] cm_jc3
);

  localparam int unsigned SUM_W = CM_W + CM_FRAC_W + 3;
  localparam int unsigned ERR_W = FILL_W + 2;
  // Fill error enters at a gain of a quarter word per word
  localparam int unsigned GAIN_SHIFT = CM_FRAC_W - 2;

  logic [CONTEXTS-1:0][CM_FRAC_W-1:0] frac_q;

  // STAGE 1 SLOT OWNER
  logic s1_valid_q;
  logic [MF_W-1:0] s1_mf_q;
  logic s1_bank_q;
  am_slot_entry_t owner;
  am_gmx_ctx_t owner_cfg;
  logic owner_known;
  logic owner_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_mf_q <= '0;
      s1_bank_q <= 1'b0;
    end else begin
      s1_valid_q <= cm_start_valid;
      if (cm_start_valid) begin
        s1_mf_q   <= cm_start_mf;
        s1_bank_q <= cm_start_bank;
      end
    end
  end

  assign owner = tbl_slot[s1_bank_q][s1_mf_q];
  assign owner_cfg = tbl_ctx[s1_bank_q][ctx_index(owner.ctx)];
  assign owner_known = owner.valid && ctx_valid(owner.ctx);
  assign owner_hit = owner_known && owner_cfg.enable && !owner_cfg.sub
      && (owner_cfg.first_slot == s1_mf_q);

  // STAGE 2 CONTEXT STATE
  logic s2_valid_q;
  logic s2_hit_q;
  logic [CTX_W-1:0] s2_ctx_q;
  logic [SLOT_W-1:0] s2_slots_q;
  logic [CM_W+CM_FRAC_W-1:0] s2_nominal_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_hit_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_slots_q <= '0;
      s2_nominal_q <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_hit_q <= owner_hit;
        s2_ctx_q <= owner.ctx;
        s2_slots_q <= owner_cfg.slot_count;
        s2_nominal_q <= owner_cfg.cm_nominal;
      end
    end
  end

  // STAGE 3 TARGET AND BASE
  logic s3_valid_q;
  logic s3_hit_q;
  logic s3_ais_q;
  logic [CTX_W-1:0] s3_ctx_q;
  logic [FILL_W-1:0] s3_fill_q;
  logic [CM_W+CM_FRAC_W-1:0] s3_nominal_q;
  logic [CM_FRAC_W-1:0] s3_frac_q;
  logic [FILL_W-1:0] s3_target_q;
  logic [CM_W-1:0] s3_positions_q;
  logic [FILL_W-1:0] target;
  logic [CM_W-1:0] positions;

  // Half the 20n-word reservation, and P = 477n by shifts and adds
  assign target = FILL_W'({s2_slots_q, 3'b000}) + FILL_W'({s2_slots_q, 1'b0});
  assign positions = {s2_slots_q, 9'd0} - CM_W'({s2_slots_q, 5'd0})
      - CM_W'({s2_slots_q, 1'b0}) - CM_W'(s2_slots_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_hit_q <= 1'b0;
      s3_ais_q <= 1'b0;
      s3_ctx_q <= '0;
      s3_fill_q <= '0;
      s3_nominal_q <= '0;
      s3_frac_q <= '0;
      s3_target_q <= '0;
      s3_positions_q <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_hit_q <= s2_hit_q;
        s3_ais_q <= ctx_ais[ctx_index(s2_ctx_q)];
        s3_ctx_q <= s2_ctx_q;
        s3_fill_q <= tbuf_gmx_fill[ctx_index(s2_ctx_q)];
        s3_nominal_q <= s2_nominal_q;
        s3_frac_q <= frac_q[ctx_index(s2_ctx_q)];
        s3_target_q <= target;
        s3_positions_q <= positions;
      end
    end
  end

  // STAGE 4 ERROR
  logic s4_valid_q;
  logic s4_hit_q;
  logic [CTX_W-1:0] s4_ctx_q;
  logic [SUM_W-1:0] s4_base_q;
  logic signed [ERR_W-1:0] s4_error_q;
  logic [CM_W-1:0] s4_positions_q;
  logic signed [ERR_W-1:0] fill_error;

  always_comb begin
    fill_error = $signed({2'b00, s3_fill_q}) - $signed({2'b00, s3_target_q});
    if (s3_ais_q) begin
      fill_error = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
      s4_hit_q <= 1'b0;
      s4_ctx_q <= '0;
      s4_base_q <= '0;
      s4_error_q <= '0;
      s4_positions_q <= '0;
    end else begin
      s4_valid_q <= s3_valid_q;
      if (s3_valid_q) begin
        s4_hit_q <= s3_hit_q;
        s4_ctx_q <= s3_ctx_q;
        s4_base_q <= SUM_W'(s3_nominal_q) + SUM_W'(s3_frac_q);
        s4_error_q <= fill_error;
        s4_positions_q <= s3_positions_q;
      end
    end
  end

  // STAGE 5 SUM
  logic s5_valid_q;
  logic s5_hit_q;
  logic [CTX_W-1:0] s5_ctx_q;
  logic signed [SUM_W-1:0] s5_sum_q;
  logic [CM_W-1:0] s5_positions_q;
  logic signed [SUM_W-1:0] error_term;

  assign error_term = SUM_W'(s4_error_q) <<< GAIN_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      s5_hit_q <= 1'b0;
      s5_ctx_q <= '0;
      s5_sum_q <= '0;
      s5_positions_q <= '0;
    end else begin
      s5_valid_q <= s4_valid_q;
      if (s4_valid_q) begin
        s5_hit_q <= s4_hit_q;
        s5_ctx_q <= s4_ctx_q;
        s5_sum_q <= signed'(s4_base_q) + error_term;
        s5_positions_q <= s4_positions_q;
      end
    end
  end

  // Clamp to [0, P]
  logic signed [SUM_W-CM_FRAC_W-1:0] sum_words;
  logic [CM_W-1:0] cm_clamped;
  logic [CM_FRAC_W-1:0] frac_next;

  assign sum_words = $signed(s5_sum_q[SUM_W-1:CM_FRAC_W]);

  always_comb begin
    if (sum_words < 0) begin
      cm_clamped = '0;
      frac_next  = '0;
    end else if (sum_words > signed'({3'b000, s5_positions_q})) begin
      cm_clamped = s5_positions_q;
      frac_next  = '0;
    end else begin
      cm_clamped = sum_words[CM_W-1:0];
      frac_next  = s5_sum_q[CM_FRAC_W-1:0];
    end
  end

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_frac
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        frac_q[c] <= '0;
      end else if (s5_valid_q && s5_hit_q && (s5_ctx_q == CTX)) begin
        frac_q[c] <= frac_next;
      end
    end
  end

  // STAGE 6 JC BYTES
  logic s6_valid_q;
  logic s6_hit_q;
  logic [CTX_W-1:0] s6_ctx_q;
  logic [CM_W-1:0] s6_cm_q;
  logic [CM_W-1:0] s6_positions_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid_q <= 1'b0;
      s6_hit_q <= 1'b0;
      s6_ctx_q <= '0;
      s6_cm_q <= '0;
      s6_positions_q <= '0;
    end else begin
      s6_valid_q <= s5_valid_q;
      if (s5_valid_q) begin
        s6_hit_q <= s5_hit_q;
        s6_ctx_q <= s5_ctx_q;
        s6_cm_q <= cm_clamped;
        s6_positions_q <= s5_positions_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_wr_valid <= 1'b0;
      cm_wr_ctx <= '0;
      cm_wr_cm <= '0;
      cm_wr_gap <= '0;
      cm_jc1 <= '0;
      cm_jc2 <= '0;
      cm_jc3 <= '0;
    end else begin
      cm_wr_valid <= s6_valid_q && s6_hit_q;
      if (s6_valid_q) begin
        cm_wr_ctx <= s6_ctx_q;
        cm_wr_cm <= s6_cm_q;
        cm_wr_gap <= s6_positions_q - s6_cm_q;
        cm_jc1 <= s6_hit_q ? s6_cm_q[15:8] : 8'h00;
        cm_jc2 <= s6_hit_q ? s6_cm_q[7:0] : 8'h00;
        cm_jc3 <= s6_hit_q ? jc_crc8(s6_cm_q) : 8'h00;
      end
    end
  end

endmodule
