// Row layouts and helpers of the LO overhead engine.
package am_looh_pkg;
  import am_pkg::*;

  localparam int unsigned RAM_ROWS = 256;
  localparam int unsigned RAM_BITS = 256;
  localparam int unsigned QUEUE_DEPTH = 256;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);
  localparam int unsigned STATE_ROWS = CONTEXTS * PORTS;
  localparam int unsigned STATE_ROW_W = $clog2(STATE_ROWS);
  localparam int unsigned DEFECTS = $bits(am_defects_t);
  localparam int unsigned TTI_ROW_BYTES = 4;  // TTI byte positions per row, each for 7 levels
  localparam int unsigned TTI_TX_ROWS_PER_CTX = TTI_BYTES / TTI_ROW_BYTES;
  localparam int unsigned TTI_EXP_ROWS_PER_CTX = TTI_SAPI_DAPI_BYTES / TTI_ROW_BYTES;
  localparam int unsigned TTI_TX_BANKS = 5;
  localparam int unsigned TTI_EXP_BANKS = 3;
  localparam int unsigned TTI_ROW_W = TTI_ROW_BYTES * LEVELS * 8;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned COUNT_ROW_W = LEVELS * COUNT_W;
  localparam int unsigned BEI_ACC_W = 5;
  localparam int unsigned BEI_MAX = 8;
  localparam logic [3:0] BIAE_CODE = 4'b1011;
  localparam logic [2:0] STAT_IN_USE = 3'b001;
  localparam int unsigned FRAME_WORD_W = 9;
  localparam logic [FRAME_WORD_W-1:0] WORD_ROW2 = ODU_ROW_WORD[1];
  localparam logic [FRAME_WORD_W-1:0] WORD_ROW3 = ODU_ROW_WORD[2];
  localparam logic [FRAME_WORD_W-1:0] WORD_ROW4 = ODU_ROW_WORD[3];
  localparam logic [FRAME_WORD_W-1:0] WORD_LAST = FRAME_WORD_W'(ODU_WORDS - 1);
  localparam logic [FRAME_WORD_W-1:0] WORD_DONE = FRAME_WORD_W'(ODU_WORDS);
  localparam logic [FRAME_WORD_W-1:0] WORD_OVER = FRAME_WORD_W'(ODU_WORDS + 1);

  // Egress words after a port change that may still come from the old port: the pacer's output
  // queue of 8, its read latency and the picks in flight, with margin
  localparam int unsigned EGR_DRAIN_WORDS = 2 * (8 + TBUF_RD_LATENCY);
  localparam int unsigned EGR_DRAIN_W = $clog2(EGR_DRAIN_WORDS + 1);

  typedef struct packed {
    am_defects_t declared;
    logic [DEFECTS-1:0][LOOH_PERSIST_W-1:0] count;
    logic tim_raw;
    logic tti_diff;
  } level_state_t;

  typedef struct packed {
    logic tti_run;
    logic [5:0] tti_last;
    level_state_t [LEVELS-1:0] level;
  } state_row_t;

  localparam int unsigned STATE_W = $bits(state_row_t);

  // Register operations that need an engine RAM
  typedef enum logic [1:0] {
    OP_STATUS  = 2'd0,
    OP_COUNT   = 2'd1,
    OP_TTI_TX  = 2'd2,
    OP_TTI_EXP = 2'd3
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [CTX_W-1:0] ctx;
    logic port;
    logic bei;  // OP_COUNT: BEI bank, else BIP-8
    logic [2:0] level;
    logic [3:0] word;  // TTI word, four bytes of one level
    logic [31:0] data;
  } reg_op_t;

  // Bit position of TTI byte k (of a row) of level l
  function automatic int unsigned tti_bit(input int unsigned k, input int unsigned l);
    return 8 * (LEVELS * k + l);
  endfunction

  function automatic logic [3:0] popcount8(input logic [7:0] value);
    logic [3:0] sum;
    sum = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      sum = sum + 4'(value[b]);
    end
    return sum;
  endfunction

  function automatic logic [WORD_BITS-1:0] maint_word(input am_maint_e maint);
    case (maint)
      MAINT_AIS: return {WORD_BYTES{AIS_BYTE}};
      MAINT_OCI: return {WORD_BYTES{OCI_BYTE}};
      MAINT_LCK: return {WORD_BYTES{LCK_BYTE}};
      MAINT_NONE: return '0;
      default: return '0;
    endcase
  endfunction

endpackage
