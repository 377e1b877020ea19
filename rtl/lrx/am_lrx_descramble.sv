// Frame-synchronous descrambler that steps a 16-bit keystream state by one beat.
module am_lrx_descramble
  import am_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 descramble_advance,
    input  logic [   BEAT_W-1:0] descramble_index,    // beat index of descramble_data_in
    input  logic [WORD_BITS-1:0] descramble_data_in,
    output logic [WORD_BITS-1:0] descramble_data_out
);

  localparam int unsigned STATE_W = 16;
  localparam int unsigned MASKS = WORD_BITS + STATE_W;
  localparam int unsigned FAS_SKIP = FAS_BITS;

  // KEYSTREAM MASKS
  // The state holds the next 16 keystream bits, the first one in bit 15, so the keystream obeys
  // k(n) = k(n-1) ^ k(n-3) ^ k(n-12) ^ k(n-16) and starts with 16 ones at the MFAS byte.
  // Mask j selects the state bits whose parity is keystream bit j after the state.
  function automatic logic [MASKS-1:0][STATE_W-1:0] keystream_masks();
    logic [MASKS-1:0][STATE_W-1:0] masks;
    for (int unsigned j = 0; j < MASKS; j++) begin
      if (j < STATE_W) begin
        masks[j] = STATE_W'(1'b1) << (STATE_W - 1 - j);
      end else begin
        masks[j] = masks[j-1] ^ masks[j-3] ^ masks[j-12] ^ masks[j-16];
      end
    end
    return masks;
  endfunction

  localparam logic [MASKS-1:0][STATE_W-1:0] KEY_MASK = keystream_masks();

  // Beat 0 starts with the unscrambled FAS, so its keystream is a constant and beat 1 reloads.
  function automatic logic [WORD_BITS-1:0] first_beat_key();
    logic [WORD_BITS-1:0] first_key;
    first_key = '0;
    for (int unsigned j = FAS_SKIP; j < WORD_BITS; j++) begin
      first_key[WORD_BITS-1-j] = ^(KEY_MASK[j-FAS_SKIP] & SCRAMBLER_SEED);
    end
    return first_key;
  endfunction

  function automatic logic [STATE_W-1:0] second_beat_state();
    logic [STATE_W-1:0] state;
    for (int unsigned t = 0; t < STATE_W; t++) begin
      state[STATE_W-1-t] = ^(KEY_MASK[WORD_BITS-FAS_SKIP+t] & SCRAMBLER_SEED);
    end
    return state;
  endfunction

  localparam logic [WORD_BITS-1:0] FIRST_BEAT_KEY = first_beat_key();
  localparam logic [STATE_W-1:0] SECOND_BEAT_STATE = second_beat_state();

  // BEAT STATE
  logic [  STATE_W-1:0] state_q;
  logic [  STATE_W-1:0] state_next_beat;
  logic [WORD_BITS-1:0] key;

  always_comb begin
    for (int unsigned t = 0; t < STATE_W; t++) begin
      state_next_beat[STATE_W-1-t] = ^(KEY_MASK[WORD_BITS+t] & state_q);
    end
    for (int unsigned j = 0; j < WORD_BITS; j++) begin
      key[WORD_BITS-1-j] = ^(KEY_MASK[j] & state_q);
    end
  end

  // An index jump always lands on beat 0, which needs no state, so stepping from the
  // previous beat is enough everywhere else.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SECOND_BEAT_STATE;
    end else if (descramble_advance) begin
      if (descramble_index == '0) begin
        state_q <= SECOND_BEAT_STATE;
      end else begin
        state_q <= state_next_beat;
      end
    end
  end

  // DESCRAMBLE
  assign descramble_data_out = descramble_data_in
      ^ ((descramble_index == '0) ? FIRST_BEAT_KEY : key);

endmodule
