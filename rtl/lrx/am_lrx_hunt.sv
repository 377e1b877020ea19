// FAS search at every bit offset of the two-beat window, with a pipelined priority encode.
module am_lrx_hunt
  import am_pkg::*;
#(
    localparam int unsigned OFFSETS    = WORD_BITS,
    localparam int unsigned OFFSET_W   = $clog2(OFFSETS),
    localparam int unsigned WINDOW_BITS = WORD_BITS + FAS_BITS - 1
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   hunt_advance,
    input  logic [WINDOW_BITS-1:0] hunt_window,   // previous beat and the head of the current one
    output logic [    OFFSETS-1:0] hunt_match_q,  // FAS found at each offset
    output logic                   hunt_found_q,  // two beats behind hunt_match_q
    output logic [   OFFSET_W-1:0] hunt_offset_q
);

  localparam int unsigned GROUPS = 16;
  localparam int unsigned GROUP_BITS = OFFSETS / GROUPS;
  localparam int unsigned GROUP_W = $clog2(GROUP_BITS);

  // MATCH AT EVERY OFFSET
  logic [OFFSETS-1:0] match;

  always_comb begin
    for (int unsigned o = 0; o < OFFSETS; o++) begin
      match[o] = hunt_window[WINDOW_BITS-1-o-:FAS_BITS] == FAS_PATTERN;
    end
  end

  always_ff @(posedge clk) begin
    if (hunt_advance) begin
      hunt_match_q <= match;
    end
  end

  // LOWEST OFFSET PER GROUP
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0][GROUP_W-1:0] group_position;
  logic [GROUPS-1:0] group_any_q;
  logic [GROUPS-1:0][GROUP_W-1:0] group_position_q;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = |hunt_match_q[g*GROUP_BITS+:GROUP_BITS];
      group_position[g] = '0;
      for (int unsigned b = GROUP_BITS; b > 0; b--) begin
        if (hunt_match_q[g*GROUP_BITS+b-1]) begin
          group_position[g] = GROUP_W'(b - 1);
        end
      end
    end
  end

  // Match bits are not reset, so a stale match after reset can only start a candidate that
  // then fails its confirmation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any_q <= '0;
      group_position_q <= '0;
    end else if (hunt_advance) begin
      group_any_q <= group_any;
      group_position_q <= group_position;
    end
  end

  // LOWEST GROUP
  logic found;
  logic [OFFSET_W-1:0] offset;

  always_comb begin
    found  = |group_any_q;
    offset = '0;
    for (int unsigned g = GROUPS; g > 0; g--) begin
      if (group_any_q[g-1]) begin
        offset = {GROUP_W'(g - 1), group_position_q[g-1]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hunt_found_q  <= 1'b0;
      hunt_offset_q <= '0;
    end else if (hunt_advance) begin
      hunt_found_q  <= found;
      hunt_offset_q <= offset;
    end
  end

endmodule
