// GF(2^8) arithmetic, geometry and internal records of the RS(255,239) decoder.
package am_fecd_pkg;
  import am_pkg::*;

  // SYMBOLS AND CODEWORDS
  localparam int unsigned SYMBOL_W = 8;
  localparam int unsigned CODEWORD_W = 4;
  localparam int unsigned POSITION_W = 8;
  localparam int unsigned LENGTH_W = 5;
  localparam int unsigned HALF_BYTES = 16;
  localparam int unsigned LOCATOR_TERMS = RS_T + 1;
  localparam int unsigned EVALUATOR_TERMS = RS_T;

  // KEY-EQUATION SOLVER
  localparam int unsigned RIBM_TERMS = 3 * RS_T + 1;
  localparam int unsigned RIBM_STAGES = 4;
  localparam int unsigned STAGE_W = 2;
  localparam int unsigned PASS_W = 2;
  localparam int unsigned LAST_PASS = RS_PARITY / RIBM_STAGES - 1;
  localparam int unsigned QUEUE_W = 5;

  // ROW TAGS
  // Fewer than 512 rows can end between a beat entering the delay line and its correction.
  localparam int unsigned ROW_TAG_W = 9;
  localparam int unsigned FIX_BANKS = 2;
  localparam int unsigned HOLD_W = 8;

  // CHIEN SEARCH AND FORNEY
  localparam int unsigned CHIEN_ENGINES = 4;
  localparam int unsigned CHIEN_LANES = 16;
  localparam int unsigned CHIEN_STEPS = 16;
  localparam int unsigned STEP_W = 4;
  localparam int unsigned ROOT_COUNT_W = 5;
  localparam int unsigned FIX_ENTRIES = RS_T;
  localparam int unsigned ENTRY_W = 3;
  localparam int unsigned FORNEY_SHIFT = RS_PARITY;  // x^16 scales the riBM evaluator

  // DELAY LINE
  localparam int unsigned DELAY_BEATS = 255;
  localparam int unsigned DELAY_BANKS = 4;
  localparam int unsigned DELAY_DEPTH = 64;
  localparam int unsigned DELAY_PTR_W = 8;
  localparam int unsigned DELAY_BANK_W = 2;
  localparam int unsigned SIDEBAND_W = unsigned'($bits(am_align_t)) + BEAT_W;

  // ROW BOUNDARY BEATS
  localparam logic [BEAT_W-1:0] FULL_START_BEAT_A = OTU_ROW_BEAT[0];
  localparam logic [BEAT_W-1:0] SPLIT_BEAT_A = OTU_ROW_BEAT[1];
  localparam logic [BEAT_W-1:0] FULL_START_BEAT_B = OTU_ROW_BEAT[2];
  localparam logic [BEAT_W-1:0] SPLIT_BEAT_B = OTU_ROW_BEAT[3];
  localparam logic [BEAT_W-1:0] FULL_END_BEAT_A = OTU_ROW_BEAT[2] - 1;
  localparam logic [BEAT_W-1:0] FULL_END_BEAT_B = BEAT_W'(OTU_BEATS - 1);

  typedef logic [SYMBOL_W-1:0] gf_t;
  typedef logic [RS_PARITY-1:0][SYMBOL_W-1:0] syndromes_t;
  typedef logic [RIBM_TERMS-1:0][SYMBOL_W-1:0] ribm_terms_t;
  typedef logic [FEC_CODEWORDS-1:0][RS_PARITY-1:0][SYMBOL_W-1:0] row_syndromes_t;

  // Syndromes of one row, handed to the solver at the row's last beat
  typedef struct packed {
    logic skip;  // row start not seen or index jumped
    logic [ROW_TAG_W-1:0] tag;  // row ends counted since reset
    row_syndromes_t syndromes;
  } row_job_t;

  typedef struct packed {
    logic [ROW_TAG_W-1:0] tag;
    logic [CODEWORD_W-1:0] codeword;
    logic [PASS_W-1:0] pass;
    logic [LENGTH_W-1:0] length;
    gf_t gamma;
    ribm_terms_t delta;
    ribm_terms_t theta;
  } ribm_state_t;

  typedef struct packed {
    logic [ROW_TAG_W-1:0] tag;
    logic [CODEWORD_W-1:0] codeword;
    logic [LENGTH_W-1:0] length;
    logic [LOCATOR_TERMS-1:0][SYMBOL_W-1:0] locator;
    logic [EVALUATOR_TERMS-1:0][SYMBOL_W-1:0] evaluator;
  } kes_result_t;

  // One correction entry written into the row buffer
  typedef struct packed {
    logic [ROW_TAG_W-1:0] tag;
    logic [CODEWORD_W-1:0] codeword;
    logic [ENTRY_W-1:0] entry;
    logic [POSITION_W-1:0] position;
    gf_t value;
  } fix_write_t;

  typedef logic [255:0][SYMBOL_W-1:0] gf_table_t;
  typedef logic [SYMBOL_W-1:0][SYMBOL_W-1:0] gf_matrix_t;  // row k selects the inputs of bit k
  typedef logic [SYMBOL_W-2:0][SYMBOL_W-1:0] gf_fold_t;

  // CONSTANT BUILDERS

  function automatic gf_t gf_xtime(input gf_t a);
    return {a[SYMBOL_W-2:0], 1'b0} ^ (a[SYMBOL_W-1] ? GF_POLY[SYMBOL_W-1:0] : '0);
  endfunction

  function automatic gf_table_t gf_power_table();
    gf_table_t powers;
    gf_t x;
    x = 8'h01;
    powers[RS_N] = x;
    for (int unsigned k = 0; k < RS_N; k++) begin
      powers[k] = x;
      x = gf_xtime(x);
    end
    return powers;
  endfunction

  localparam gf_table_t GF_POWER = gf_power_table();

  function automatic gf_t gf_alpha(input int unsigned n);
    return GF_POWER[n%RS_N];
  endfunction

  function automatic gf_fold_t gf_fold_table();
    gf_fold_t folds;
    for (int unsigned j = 0; j < SYMBOL_W - 1; j++) begin
      folds[j] = gf_alpha(SYMBOL_W + j);
    end
    return folds;
  endfunction

  function automatic gf_table_t gf_inverse_table();
    gf_table_t inverse;
    inverse[0] = '0;
    for (int unsigned k = 0; k < RS_N; k++) begin
      inverse[GF_POWER[k]] = GF_POWER[(RS_N-k)%RS_N];
    end
    return inverse;
  endfunction

  localparam gf_fold_t GF_FOLD = gf_fold_table();
  localparam gf_table_t GF_INVERSE = gf_inverse_table();

  // Product modulo GF_POLY
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*SYMBOL_W-2:0] product;
    gf_t result;
    product = '0;
    for (int unsigned i = 0; i < SYMBOL_W; i++) begin
      product ^= ((2 * SYMBOL_W - 1)'(a) & {(2 * SYMBOL_W - 1) {b[i]}}) << i;
    end
    result = product[SYMBOL_W-1:0];
    for (int unsigned j = 0; j < SYMBOL_W - 1; j++) begin
      result ^= GF_FOLD[j] & {SYMBOL_W{product[SYMBOL_W+j]}};
    end
    return result;
  endfunction

  // Bit matrix of a multiplication by a constant
  function automatic gf_matrix_t gf_matrix(input gf_t constant);
    gf_matrix_t matrix;
    gf_t column;
    column = constant;
    for (int unsigned i = 0; i < SYMBOL_W; i++) begin
      for (int unsigned k = 0; k < SYMBOL_W; k++) begin
        matrix[k][i] = column[k];
      end
      column = gf_xtime(column);
    end
    return matrix;
  endfunction

  // Product with a constant given as its bit matrix
  function automatic gf_t gf_scale(input gf_t a, input gf_matrix_t matrix);
    gf_t result;
    for (int unsigned k = 0; k < SYMBOL_W; k++) begin
      result[k] = ^(a & matrix[k]);
    end
    return result;
  endfunction

endpackage
