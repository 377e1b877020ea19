// Chien search, Forney values and correction list for one codeword at a time.
module am_fecd_chien
  import am_pkg::*;
  import am_fecd_pkg::*;
#(
    parameter int unsigned ENGINE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic        kes_chien_valid,
    input kes_result_t kes_chien_result,

    output logic       chien_apply_valid,
    output fix_write_t chien_apply_write,
    output logic       chien_apply_uncorrectable_q  // one pulse per failed codeword
);

  typedef struct packed {
    logic [ROW_TAG_W-1:0]  tag;
    logic [CODEWORD_W-1:0] codeword;
    logic [LENGTH_W-1:0]   length;
    logic [LENGTH_W-1:0]   degree;
  } meta_t;

  typedef struct packed {
    logic used;
    logic [POSITION_W-1:0] position;
    gf_t numerator;
    gf_t denominator;
  } root_entry_t;

  typedef root_entry_t [FIX_ENTRIES-1:0] root_list_t;
  typedef logic [CHIEN_LANES-1:0][SYMBOL_W-1:0] lane_symbols_t;
  typedef gf_matrix_t [LOCATOR_TERMS-1:0][CHIEN_LANES-1:0] locator_lanes_t;
  typedef gf_matrix_t [EVALUATOR_TERMS-1:0][CHIEN_LANES-1:0] evaluator_lanes_t;
  typedef gf_matrix_t [LOCATOR_TERMS-1:0] locator_matrices_t;
  typedef gf_matrix_t [EVALUATOR_TERMS-1:0] evaluator_matrices_t;
  typedef logic [LOCATOR_TERMS-1:0][SYMBOL_W-1:0] locator_t;
  typedef logic [EVALUATOR_TERMS-1:0][SYMBOL_W-1:0] evaluator_t;

  // SWEEP CONSTANTS
  // Position j is tested at x = alpha^(j+1), and the numerator carries the x^16 of the riBM form.
  function automatic locator_matrices_t locator_powers(input int unsigned scale);
    locator_matrices_t powers;
    for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
      powers[j] = gf_matrix(gf_alpha(scale * j));
    end
    return powers;
  endfunction

  function automatic evaluator_matrices_t evaluator_powers(input int unsigned scale);
    evaluator_matrices_t powers;
    for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
      powers[i] = gf_matrix(gf_alpha(scale * (i + FORNEY_SHIFT)));
    end
    return powers;
  endfunction

  function automatic locator_lanes_t locator_lane_powers();
    locator_lanes_t powers;
    for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
      for (int unsigned q = 0; q < CHIEN_LANES; q++) begin
        powers[j][q] = gf_matrix(gf_alpha(j * q));
      end
    end
    return powers;
  endfunction

  function automatic evaluator_lanes_t evaluator_lane_powers();
    evaluator_lanes_t powers;
    for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
      for (int unsigned q = 0; q < CHIEN_LANES; q++) begin
        powers[i][q] = gf_matrix(gf_alpha((i + FORNEY_SHIFT) * q));
      end
    end
    return powers;
  endfunction

  localparam locator_matrices_t LOCATOR_LOAD = locator_powers(1);
  localparam locator_matrices_t LOCATOR_STEP = locator_powers(CHIEN_LANES);
  localparam evaluator_matrices_t EVALUATOR_LOAD = evaluator_powers(1);
  localparam evaluator_matrices_t EVALUATOR_STEP = evaluator_powers(CHIEN_LANES);
  localparam locator_lanes_t LOCATOR_LANE = locator_lane_powers();
  localparam evaluator_lanes_t EVALUATOR_LANE = evaluator_lane_powers();

  // Balanced count of set bits
  function automatic logic [ROOT_COUNT_W-1:0] count_ones(input logic [CHIEN_LANES-1:0] bits);
    logic [7:0][1:0] pairs;
    logic [3:0][2:0] quads;
    logic [1:0][3:0] octets;
    for (int unsigned i = 0; i < 8; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int unsigned i = 0; i < 4; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    return ROOT_COUNT_W'(octets[0]) + ROOT_COUNT_W'(octets[1]);
  endfunction

  // SWEEP REGISTERS
  logic take;
  logic sweep_valid_q;
  logic [STEP_W-1:0] sweep_step_q;
  locator_t locator_q;
  evaluator_t evaluator_q;
  meta_t sweep_meta_q;
  logic [LENGTH_W-1:0] degree;

  assign take = kes_chien_valid && kes_chien_result.codeword[STAGE_W-1:0] == STAGE_W'(ENGINE);

  always_comb begin
    degree = '0;
    for (int unsigned j = 1; j < LOCATOR_TERMS; j++) begin
      if (kes_chien_result.locator[j] != '0) begin
        degree = LENGTH_W'(j);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_valid_q <= 1'b0;
      sweep_step_q  <= '0;
    end else if (take) begin
      sweep_valid_q <= 1'b1;
      sweep_step_q  <= '0;
    end else if (sweep_valid_q) begin
      sweep_valid_q <= sweep_step_q != STEP_W'(CHIEN_STEPS - 1);
      sweep_step_q  <= sweep_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
        locator_q[j] <= gf_scale(kes_chien_result.locator[j], LOCATOR_LOAD[j]);
      end
      for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
        evaluator_q[i] <= gf_scale(kes_chien_result.evaluator[i], EVALUATOR_LOAD[i]);
      end
      sweep_meta_q <= '{
          tag: kes_chien_result.tag,
          codeword: kes_chien_result.codeword,
          length: kes_chien_result.length,
          degree: degree
      };
    end else if (sweep_valid_q) begin
      for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
        locator_q[j] <= gf_scale(locator_q[j], LOCATOR_STEP[j]);
      end
      for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
        evaluator_q[i] <= gf_scale(evaluator_q[i], EVALUATOR_STEP[i]);
      end
    end
  end

  // LANE EVALUATION
  logic [CHIEN_LANES-1:0] lane_root;
  lane_symbols_t lane_numerator;
  lane_symbols_t lane_denominator;

  for (genvar q = 0; q < CHIEN_LANES; q++) begin : g_lane
    gf_t even;
    gf_t odd;
    gf_t numerator;

    always_comb begin
      even = '0;
      odd  = '0;
      for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
        if (j % 2 == 0) begin
          even ^= gf_scale(locator_q[j], LOCATOR_LANE[j][q]);
        end else begin
          odd ^= gf_scale(locator_q[j], LOCATOR_LANE[j][q]);
        end
      end
    end

    always_comb begin
      numerator = '0;
      for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
        numerator ^= gf_scale(evaluator_q[i], EVALUATOR_LANE[i][q]);
      end
    end

    // The last lane of the last step wraps back to position 0, so it never counts.
    if (q == CHIEN_LANES - 1) begin : g_wrap
      assign lane_root[q] = even == odd && sweep_step_q != STEP_W'(CHIEN_STEPS - 1);
    end else begin : g_plain
      assign lane_root[q] = even == odd;
    end

    assign lane_numerator[q]   = numerator;
    assign lane_denominator[q] = odd;
  end

  logic eval_valid_q;
  logic [STEP_W-1:0] eval_step_q;
  logic [CHIEN_LANES-1:0] eval_root_q;
  lane_symbols_t eval_numerator_q;
  lane_symbols_t eval_denominator_q;
  meta_t eval_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_valid_q <= 1'b0;
    end else begin
      eval_valid_q <= sweep_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sweep_valid_q) begin
      eval_step_q <= sweep_step_q;
      eval_root_q <= lane_root;
      eval_numerator_q <= lane_numerator;
      eval_denominator_q <= lane_denominator;
      eval_meta_q <= sweep_meta_q;
    end
  end

  // ROOT RANKS
  logic prefix_valid_q;
  logic [STEP_W-1:0] prefix_step_q;
  logic [CHIEN_LANES-1:0] prefix_root_q;
  logic [CHIEN_LANES-1:0][ROOT_COUNT_W-1:0] prefix_rank_q;
  logic [ROOT_COUNT_W-1:0] prefix_total_q;
  lane_symbols_t prefix_numerator_q;
  lane_symbols_t prefix_denominator_q;
  meta_t prefix_meta_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefix_valid_q <= 1'b0;
    end else begin
      prefix_valid_q <= eval_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (eval_valid_q) begin
      for (int unsigned q = 0; q < CHIEN_LANES; q++) begin
        logic [CHIEN_LANES-1:0] lower;
        lower = (CHIEN_LANES'(1'b1) << q) - CHIEN_LANES'(1'b1);
        prefix_rank_q[q] <= count_ones(eval_root_q & lower);
      end
      prefix_total_q <= count_ones(eval_root_q);
      prefix_step_q <= eval_step_q;
      prefix_root_q <= eval_root_q;
      prefix_numerator_q <= eval_numerator_q;
      prefix_denominator_q <= eval_denominator_q;
      prefix_meta_q <= eval_meta_q;
    end
  end

  // ROOT LIST
  root_list_t entries_q;
  root_list_t entries_d;
  logic [ROOT_COUNT_W-1:0] root_count_q;
  logic [ROOT_COUNT_W-1:0] root_base;
  logic [ROOT_COUNT_W:0] root_sum;
  logic [ROOT_COUNT_W-1:0] root_count_d;
  logic list_done;

  assign root_base = (prefix_step_q == '0) ? '0 : root_count_q;
  assign root_sum = {1'b0, root_base} + {1'b0, prefix_total_q};
  assign root_count_d = root_sum[ROOT_COUNT_W] ? '1 : root_sum[ROOT_COUNT_W-1:0];
  assign list_done = prefix_valid_q && prefix_step_q == STEP_W'(CHIEN_STEPS - 1);

  always_comb begin
    for (int unsigned e = 0; e < FIX_ENTRIES; e++) begin
      root_entry_t gathered;
      logic hit_any;
      gathered = '0;
      hit_any  = 1'b0;
      for (int unsigned q = 0; q < CHIEN_LANES; q++) begin
        logic [ROOT_COUNT_W:0] rank;
        logic hit;
        rank = {1'b0, root_base} + {1'b0, prefix_rank_q[q]};
        hit  = prefix_root_q[q] && rank == (ROOT_COUNT_W + 1)'(e);
        hit_any |= hit;
        gathered |= root_entry_t'({$bits(
            root_entry_t
        ) {hit}}) & root_entry_t
            '({1'b1, prefix_step_q, STEP_W'(q), prefix_numerator_q[q], prefix_denominator_q[q]});
      end
      if (hit_any) begin
        entries_d[e] = gathered;
      end else if (prefix_step_q == '0) begin
        entries_d[e] = '0;
      end else begin
        entries_d[e] = entries_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      root_count_q <= '0;
    end else if (prefix_valid_q) begin
      root_count_q <= root_count_d;
    end
  end

  always_ff @(posedge clk) begin
    if (prefix_valid_q) begin
      entries_q <= entries_d;
    end
  end

  // DECISION
  // L, the locator degree and the root count must agree, which rejects a short locator of a
  // longer register that happens to split.
  logic correctable;

  assign correctable = prefix_meta_q.length <= LENGTH_W'(RS_T) &&
      prefix_meta_q.length == prefix_meta_q.degree &&
      prefix_meta_q.length == root_count_d;

  // FORNEY DIVISION
  logic forney_active_q;
  logic [ENTRY_W-1:0] forney_index_q;
  root_list_t forney_entries_q;
  logic forney_correct_q;
  logic [ROW_TAG_W-1:0] forney_tag_q;
  logic [CODEWORD_W-1:0] forney_codeword_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forney_active_q <= 1'b0;
      forney_index_q <= '0;
      chien_apply_uncorrectable_q <= 1'b0;
    end else begin
      chien_apply_uncorrectable_q <= list_done && !correctable;
      if (list_done) begin
        forney_active_q <= 1'b1;
        forney_index_q  <= '0;
      end else if (forney_active_q) begin
        forney_active_q <= forney_index_q != ENTRY_W'(FIX_ENTRIES - 1);
        forney_index_q  <= forney_index_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (list_done) begin
      forney_entries_q  <= entries_d;
      forney_correct_q  <= correctable;
      forney_tag_q      <= prefix_meta_q.tag;
      forney_codeword_q <= prefix_meta_q.codeword;
    end else if (forney_active_q) begin
      forney_entries_q <= root_list_t'({root_entry_t'(0), forney_entries_q[FIX_ENTRIES-1:1]});
    end
  end

  logic inverse_valid_q;
  logic inverse_apply_q;
  logic [ENTRY_W-1:0] inverse_entry_q;
  logic [POSITION_W-1:0] inverse_position_q;
  gf_t inverse_numerator_q;
  gf_t inverse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_valid_q <= 1'b0;
    end else begin
      inverse_valid_q <= forney_active_q;
    end
  end

  always_ff @(posedge clk) begin
    if (forney_active_q) begin
      inverse_apply_q <= forney_correct_q && forney_entries_q[0].used;
      inverse_entry_q <= forney_index_q;
      inverse_position_q <= forney_entries_q[0].position;
      inverse_numerator_q <= forney_entries_q[0].numerator;
      inverse_q <= GF_INVERSE[forney_entries_q[0].denominator];
    end
  end

  // CORRECTION WRITE
  assign chien_apply_valid = inverse_valid_q;
  assign chien_apply_write = '{
          tag: forney_tag_q,
          codeword: forney_codeword_q,
          entry: inverse_entry_q,
          position: inverse_position_q,
          value: inverse_apply_q ? gf_mul(inverse_numerator_q, inverse_q) : '0
      };

endmodule
