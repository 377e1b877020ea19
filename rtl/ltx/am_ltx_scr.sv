// Frame-synchronous OTU4 scrambler keystream, one beat per step.
module am_ltx_scr
  import am_pkg::*;
(
    input logic clk,

    input logic step,
    input logic frame_start, // the stepped beat has index 0

    output logic [WORD_BITS-1:0] keystream_q
);

  localparam int unsigned STATE_W = 16;
  localparam int unsigned BEAT0_BITS = WORD_BITS - FAS_BITS;

  typedef logic [STATE_W-1:0][STATE_W-1:0] masks_t;  // [i]: initial bits feeding bit i

  // State bit 15 is the next keystream bit; the new bit is k(n+16) = k(n+15)
  // + k(n+13) + k(n+4) + k(n), which is 1 + x + x^3 + x^12 + x^16.
  function automatic logic [STATE_W-1:0] lfsr_step(input logic [STATE_W-1:0] state);
    return {state[STATE_W-2:0], state[15] ^ state[11] ^ state[2] ^ state[0]};
  endfunction

  function automatic masks_t masks_step(input masks_t masks);
    return masks_t'({masks[STATE_W-2:0], masks[15] ^ masks[11] ^ masks[2] ^ masks[0]});
  endfunction

  function automatic masks_t identity_masks();
    masks_t masks;
    for (int unsigned i = 0; i < STATE_W; i++) begin
      masks[i] = STATE_W'(1'b1) << i;
    end
    return masks;
  endfunction

  // Keystream bit n of a beat (wire bit 255-n) from the state at the beat start
  function automatic logic [WORD_BITS-1:0][STATE_W-1:0] keystream_masks();
    logic [WORD_BITS-1:0][STATE_W-1:0] result;
    masks_t masks;
    masks = identity_masks();
    for (int unsigned n = 0; n < WORD_BITS; n++) begin
      result[WORD_BITS-1-n] = masks[STATE_W-1];
      masks = masks_step(masks);
    end
    return result;
  endfunction

  function automatic masks_t advance_masks();
    masks_t masks;
    masks = identity_masks();
    for (int unsigned n = 0; n < WORD_BITS; n++) begin
      masks = masks_step(masks);
    end
    return masks;
  endfunction

  // Beat 0 leaves the FAS clear and starts from all-ones at the MFAS byte
  function automatic logic [WORD_BITS-1:0] beat0_keystream();
    logic [WORD_BITS-1:0] result;
    logic [  STATE_W-1:0] state;
    result = '0;
    state  = SCRAMBLER_SEED;
    for (int unsigned n = 0; n < BEAT0_BITS; n++) begin
      result[BEAT0_BITS-1-n] = state[STATE_W-1];
      state = lfsr_step(state);
    end
    return result;
  endfunction

  function automatic logic [STATE_W-1:0] beat1_state();
    logic [STATE_W-1:0] state;
    state = SCRAMBLER_SEED;
    for (int unsigned n = 0; n < BEAT0_BITS; n++) begin
      state = lfsr_step(state);
    end
    return state;
  endfunction

  localparam logic [WORD_BITS-1:0][STATE_W-1:0] KEYSTREAM_MASKS = keystream_masks();
  localparam masks_t ADVANCE_MASKS = advance_masks();
  localparam logic [WORD_BITS-1:0] BEAT0_KEYSTREAM = beat0_keystream();
  localparam logic [STATE_W-1:0] BEAT1_STATE = beat1_state();

  // KEYSTREAM AND STATE
  logic [  STATE_W-1:0] state_q;
  logic [WORD_BITS-1:0] keystream_d;
  logic [  STATE_W-1:0] state_d;

  always_comb begin
    for (int unsigned j = 0; j < WORD_BITS; j++) begin
      keystream_d[j] = ^(KEYSTREAM_MASKS[j] & state_q);
    end
    for (int unsigned i = 0; i < STATE_W; i++) begin
      state_d[i] = ^(ADVANCE_MASKS[i] & state_q);
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      keystream_q <= frame_start ? BEAT0_KEYSTREAM : keystream_d;
      state_q <= frame_start ? BEAT1_STATE : state_d;
    end
  end

endmodule
