// Removal of the FEC columns from OTU4 beats.
module am_ohm_strip
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     fecd_ohm_valid,
    input am_beat_t fecd_ohm_beat,
    input logic     lrx_ohm_los,

    output logic strip_ohm_valid_s1,
    output logic [WORD_W-1:0] strip_ohm_index_s1,
    output logic [WORD_BITS-1:0] strip_ohm_data_s1,
    output logic strip_ohm_lost_s1,  // LOS, LOF or LOM since the last word
    output logic strip_ohm_unsafe_s1,  // any alignment flag or index slip since the last word
    output logic strip_ohm_miss_s1,  // FAS and MFAS of the frame both missed
    output logic strip_ohm_fec_fail_s1,  // a line row of the word left the decoder uncorrected
    output logic strip_ohm_line_fail  // LOS now, or LOF or LOM on the last beat
);

  localparam int unsigned HALF_BITS = WORD_BITS / 2;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(OTU_BEATS - 1);

  // Beat ranges of the ODU rows, in beats (FEC beats fall between them)
  localparam logic [BEAT_W-1:0] ROW1_HOLD = 9'd119;
  localparam logic [BEAT_W-1:0] ROW2_MERGE = 9'd127;
  localparam logic [BEAT_W-1:0] ROW2_LAST = 9'd246;
  localparam logic [BEAT_W-1:0] ROW3_FIRST = 9'd255;
  localparam logic [BEAT_W-1:0] ROW3_HOLD = 9'd374;
  localparam logic [BEAT_W-1:0] ROW4_MERGE = 9'd382;
  localparam logic [BEAT_W-1:0] ROW4_LAST = 9'd501;

  // BEAT CLASSIFICATION
  logic [BEAT_W-1:0] beat_index;
  logic beat_hold;
  logic beat_merge;
  logic beat_emit;
  logic [BEAT_W-1:0] beat_offset;
  logic [BEAT_W-1:0] beat_word_index;

  assign beat_index = fecd_ohm_beat.index;

  always_comb begin
    beat_hold   = 1'b0;
    beat_merge  = 1'b0;
    beat_emit   = 1'b0;
    beat_offset = '0;

    if (beat_index < ROW1_HOLD) begin
      beat_emit = 1'b1;
    end else if (beat_index == ROW1_HOLD) begin
      beat_hold = 1'b1;
    end else if (beat_index >= ROW2_MERGE && beat_index <= ROW2_LAST) begin
      beat_emit   = 1'b1;
      beat_merge  = beat_index == ROW2_MERGE;
      beat_offset = 9'd8;
    end else if (beat_index >= ROW3_FIRST && beat_index < ROW3_HOLD) begin
      beat_emit   = 1'b1;
      beat_offset = 9'd16;
    end else if (beat_index == ROW3_HOLD) begin
      beat_hold = 1'b1;
    end else if (beat_index >= ROW4_MERGE && beat_index <= ROW4_LAST) begin
      beat_emit   = 1'b1;
      beat_merge  = beat_index == ROW4_MERGE;
      beat_offset = 9'd24;
    end
  end

  assign beat_word_index = beat_index - beat_offset;

  // INDEX CONTINUITY
  logic [BEAT_W-1:0] last_index_q;
  logic beat_slip;

  assign beat_slip = (last_index_q == LAST_BEAT) ? (beat_index != '0)
                                                 : (beat_index != last_index_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index_q <= LAST_BEAT;
    end else if (fecd_ohm_valid) begin
      last_index_q <= beat_index;
    end
  end

  // STICKY FLAGS
  // Flags of FEC beats and of LOS gaps are carried onto the next word, so no
  // disturbance between two words goes unseen by the frame monitor.
  logic beat_lost;
  logic beat_unsafe;
  logic sticky_lost_q;
  logic sticky_unsafe_q;
  logic flags_lost;
  logic flags_unsafe;

  assign beat_lost = fecd_ohm_beat.align.lof | fecd_ohm_beat.align.lom;
  assign beat_unsafe = fecd_ohm_beat.align.oof | fecd_ohm_beat.align.oom | beat_slip;

  assign flags_lost = sticky_lost_q | lrx_ohm_los | (fecd_ohm_valid & beat_lost);
  assign flags_unsafe = sticky_unsafe_q | (fecd_ohm_valid & beat_unsafe);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sticky_lost_q   <= 1'b0;
      sticky_unsafe_q <= 1'b0;
    end else if (fecd_ohm_valid && beat_emit) begin
      sticky_lost_q   <= 1'b0;
      sticky_unsafe_q <= 1'b0;
    end else begin
      sticky_lost_q   <= flags_lost;
      sticky_unsafe_q <= flags_unsafe;
    end
  end

  // LINE STATE
  logic beat_lost_q;
  logic los_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_lost_q <= 1'b0;
    end else if (fecd_ohm_valid) begin
      beat_lost_q <= beat_lost;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
    end else begin
      los_q <= lrx_ohm_los;
    end
  end

  assign strip_ohm_line_fail = los_q | beat_lost_q;

  // SPLIT WORD HOLD
  logic [HALF_BITS-1:0] hold_half_q;
  logic hold_fec_fail_q;

  always_ff @(posedge clk) begin
    if (fecd_ohm_valid && beat_hold) begin
      hold_half_q <= fecd_ohm_beat.data[WORD_BITS-1-:HALF_BITS];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_fec_fail_q <= 1'b0;
    end else if (fecd_ohm_valid && beat_hold) begin
      hold_fec_fail_q <= fecd_ohm_beat.fec_fail;
    end
  end

  // WORD OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strip_ohm_valid_s1 <= 1'b0;
    end else begin
      strip_ohm_valid_s1 <= fecd_ohm_valid & beat_emit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strip_ohm_index_s1 <= '0;
      strip_ohm_lost_s1 <= 1'b0;
      strip_ohm_unsafe_s1 <= 1'b0;
      strip_ohm_miss_s1 <= 1'b0;
      strip_ohm_fec_fail_s1 <= 1'b0;
    end else if (fecd_ohm_valid && beat_emit) begin
      strip_ohm_index_s1 <= beat_word_index;
      strip_ohm_lost_s1 <= flags_lost;
      strip_ohm_unsafe_s1 <= flags_unsafe;
      strip_ohm_miss_s1 <= fecd_ohm_beat.align.miss;
      strip_ohm_fec_fail_s1 <= fecd_ohm_beat.fec_fail || (beat_merge && hold_fec_fail_q);
    end
  end

  always_ff @(posedge clk) begin
    if (fecd_ohm_valid && beat_emit) begin
      if (beat_merge) begin
        strip_ohm_data_s1 <= {hold_half_q, fecd_ohm_beat.data[HALF_BITS-1:0]};
      end else begin
        strip_ohm_data_s1 <= fecd_ohm_beat.data;
      end
    end
  end

endmodule
