// Two-stage barrel shifter that cuts the frame-aligned beat out of the two-beat window.
module am_lrx_shift
  import am_pkg::*;
#(
    localparam int unsigned OFFSET_W    = $clog2(WORD_BITS),
    localparam int unsigned WINDOW_BITS = 2 * WORD_BITS - 1
) (
    input logic clk,
    input logic shift_advance,
    input  logic [WINDOW_BITS-1:0] shift_window,  // previous beat and all but the last bit of the current one
    input logic [OFFSET_W-1:0] shift_offset,
    output logic [WORD_BITS-1:0] shift_data_q
);

  localparam int unsigned FINE_STEPS = 16;
  localparam int unsigned FINE_W = $clog2(FINE_STEPS);
  localparam int unsigned COARSE_STEPS = WORD_BITS / FINE_STEPS;
  localparam int unsigned COARSE_W = OFFSET_W - FINE_W;
  localparam int unsigned COARSE_BITS = WORD_BITS + FINE_STEPS - 1;

  // COARSE SHIFT BY SIXTEEN
  logic [COARSE_W-1:0] coarse_select;
  logic [COARSE_BITS-1:0] coarse;
  logic [COARSE_BITS-1:0] coarse_q;
  logic [FINE_W-1:0] fine_select_q;

  assign coarse_select = shift_offset[OFFSET_W-1-:COARSE_W];

  always_comb begin
    coarse = '0;
    for (int unsigned a = 0; a < COARSE_STEPS; a++) begin
      coarse |= shift_window[WINDOW_BITS-1-FINE_STEPS*a-:COARSE_BITS]
          & {COARSE_BITS{coarse_select == COARSE_W'(a)}};
    end
  end

  always_ff @(posedge clk) begin
    if (shift_advance) begin
      coarse_q <= coarse;
      fine_select_q <= shift_offset[FINE_W-1:0];
    end
  end

  // FINE SHIFT
  logic [WORD_BITS-1:0] fine;

  always_comb begin
    fine = '0;
    for (int unsigned b = 0; b < FINE_STEPS; b++) begin
      fine |= coarse_q[COARSE_BITS-1-b-:WORD_BITS] & {WORD_BITS{fine_select_q == FINE_W'(b)}};
    end
  end

  always_ff @(posedge clk) begin
    if (shift_advance) begin
      shift_data_q <= fine;
    end
  end

endmodule
