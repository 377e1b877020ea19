// Correction buffer and output stage that repairs beats as they leave the delay line.
module am_fecd_apply
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input am_fecd_cfg_t csr_fecd_cfg,

    input logic     delay_apply_valid_q,
    input am_beat_t delay_apply_beat_q,

    input logic       [CHIEN_ENGINES-1:0] chien_apply_valid,
    input fix_write_t [CHIEN_ENGINES-1:0] chien_apply_write,
    input logic       [CHIEN_ENGINES-1:0] chien_apply_uncorrectable_q,
    input logic                           kes_apply_refused,

    output logic         fecd_ohm_valid,
    output am_beat_t     fecd_ohm_beat,
    output logic         fecd_csr_evt_valid,
    output am_fecd_evt_t fecd_csr_evt
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_BYTES = WORD_BYTES / GROUPS;
  localparam int unsigned BIT_COUNT_W = 4;
  localparam int unsigned GROUP_BITS_W = 7;
  localparam int unsigned GROUP_BYTES_W = 4;

  typedef logic [FEC_CODEWORDS-1:0][FIX_ENTRIES-1:0][SYMBOL_W-1:0] row_fix_t;
  typedef logic [WORD_BYTES-1:0][BIT_COUNT_W-1:0] byte_counts_t;

  // Row in the frame of each half of a beat; odd rows begin in the second half of beats 127 and 382
  function automatic logic [1:0] half_row(input logic [BEAT_W-1:0] index, input logic half);
    if (half == 1'b0) begin
      if (index <= SPLIT_BEAT_A) return 2'd0;
      if (index <= FULL_END_BEAT_A) return 2'd1;
      if (index <= SPLIT_BEAT_B) return 2'd2;
      return 2'd3;
    end
    if (index < SPLIT_BEAT_A) return 2'd0;
    if (index <= FULL_END_BEAT_A) return 2'd1;
    if (index < SPLIT_BEAT_B) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [BIT_COUNT_W-1:0] byte_ones(input gf_t value);
    logic [3:0][1:0] pairs;
    for (int unsigned i = 0; i < 4; i++) begin
      pairs[i] = 2'(value[2*i]) + 2'(value[2*i+1]);
    end
    return (BIT_COUNT_W'(pairs[0]) + BIT_COUNT_W'(pairs[1])) +
        (BIT_COUNT_W'(pairs[2]) + BIT_COUNT_W'(pairs[3]));
  endfunction

  function automatic logic [GROUP_BITS_W-1:0] group_sum(
      input logic [GROUP_BYTES-1:0][BIT_COUNT_W-1:0] counts);
    logic [3:0][4:0] pairs;
    logic [1:0][5:0] quads;
    for (int unsigned i = 0; i < 4; i++) begin
      pairs[i] = 5'(counts[2*i]) + 5'(counts[2*i+1]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      quads[i] = 6'(pairs[2*i]) + 6'(pairs[2*i+1]);
    end
    return GROUP_BITS_W'(quads[0]) + GROUP_BITS_W'(quads[1]);
  endfunction

  // CORRECTION BUFFER
  // One bank per row tag parity; codeword k is written only by engine k mod 4.
  row_fix_t [FIX_BANKS-1:0] fix_position_q;
  row_fix_t [FIX_BANKS-1:0] fix_value_q;
  logic [FIX_BANKS-1:0][ROW_TAG_W-1:0] fix_tag_q;
  logic [FIX_BANKS-1:0] fix_live_q;
  logic [FIX_BANKS-1:0] bank_write;

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
      fix_write_t write;
      write = chien_apply_write[k%CHIEN_ENGINES];
      if (chien_apply_valid[k%CHIEN_ENGINES] && write.codeword == CODEWORD_W'(k)) begin
        fix_position_q[write.tag[0]][k][write.entry] <= write.position;
        fix_value_q[write.tag[0]][k][write.entry] <= write.value;
      end
    end
  end

  // ROW POSITION OF EACH HALF
  logic locate_valid_q;
  am_beat_t locate_beat_q;
  logic [HALVES-1:0][POSITION_W-1:0] locate_position_q;
  logic [HALVES-1:0][ROW_TAG_W-1:0] locate_tag_q;
  logic locate_row_end_q;
  logic [ROW_TAG_W-1:0] out_tag_q;
  logic out_row_end;
  logic out_split;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locate_valid_q <= 1'b0;
    end else begin
      locate_valid_q <= delay_apply_valid_q;
    end
  end

  // Row ends are counted on the delayed beats exactly as the syndrome stage counted them.
  assign out_split = delay_apply_beat_q.index == SPLIT_BEAT_A ||
      delay_apply_beat_q.index == SPLIT_BEAT_B;
  assign out_row_end = out_split || delay_apply_beat_q.index == FULL_END_BEAT_A ||
      delay_apply_beat_q.index == FULL_END_BEAT_B;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag_q <= '0;
    end else if (delay_apply_valid_q && out_row_end) begin
      out_tag_q <= out_tag_q + 1'b1;
    end
  end

  // Codeword position is 2*index + half - 255*row, taken modulo 256.
  always_ff @(posedge clk) begin
    if (delay_apply_valid_q) begin
      locate_beat_q <= delay_apply_beat_q;
      locate_row_end_q <= out_row_end;
      locate_tag_q[0] <= out_tag_q;
      locate_tag_q[1] <= out_tag_q + ROW_TAG_W'(out_split);
      for (int unsigned h = 0; h < HALVES; h++) begin
        logic [1:0] row;
        row = half_row(delay_apply_beat_q.index, h[0]);
        locate_position_q[h] <= {delay_apply_beat_q.index[POSITION_W-2:0], h[0]} + POSITION_W'(row);
      end
    end
  end

  // BANK OWNER
  // A bank belongs to the row of its latest write and stops serving once that row's last half
  // has been looked up, so a row that was never decoded finds no corrections.
  always_comb begin
    bank_write = '0;
    for (int unsigned e = 0; e < CHIEN_ENGINES; e++) begin
      if (chien_apply_valid[e]) begin
        bank_write[chien_apply_write[e].tag[0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_live_q <= '0;
      fix_tag_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < CHIEN_ENGINES; e++) begin
        if (chien_apply_valid[e]) begin
          fix_tag_q[chien_apply_write[e].tag[0]] <= chien_apply_write[e].tag;
        end
      end
      for (int unsigned b = 0; b < FIX_BANKS; b++) begin
        if (bank_write[b]) begin
          fix_live_q[b] <= 1'b1;
        end else if (locate_valid_q && locate_row_end_q && fix_tag_q[b] == locate_tag_q[0]) begin
          fix_live_q[b] <= 1'b0;
        end
      end
    end
  end

  // FAILED ROWS
  // The tag of a failed codeword is read from the engine's write record, which already holds it
  // in the cycle of the uncorrectable pulse.
  logic [FIX_BANKS-1:0][ROW_TAG_W-1:0] fail_tag_q;
  logic [FIX_BANKS-1:0] fail_live_q;
  logic [FIX_BANKS-1:0] bank_fail;

  always_comb begin
    bank_fail = '0;
    for (int unsigned e = 0; e < CHIEN_ENGINES; e++) begin
      if (chien_apply_uncorrectable_q[e]) begin
        bank_fail[chien_apply_write[e].tag[0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_live_q <= '0;
      fail_tag_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < CHIEN_ENGINES; e++) begin
        if (chien_apply_uncorrectable_q[e]) begin
          fail_tag_q[chien_apply_write[e].tag[0]] <= chien_apply_write[e].tag;
        end
      end
      for (int unsigned b = 0; b < FIX_BANKS; b++) begin
        if (bank_fail[b]) begin
          fail_live_q[b] <= 1'b1;
        end else if (locate_valid_q && locate_row_end_q && fail_tag_q[b] == locate_tag_q[0]) begin
          fail_live_q[b] <= 1'b0;
        end
      end
    end
  end

  // ERROR PATTERN
  logic mask_valid_q;
  am_beat_t mask_beat_q;
  logic [WORD_BYTES-1:0][SYMBOL_W-1:0] mask_error_q;
  logic [WORD_BYTES-1:0][SYMBOL_W-1:0] mask_error_d;
  logic mask_fail_d;

  // A row without corrections of its own was refused or never started, so it is flagged as well.
  always_comb begin
    mask_fail_d = 1'b0;
    for (int unsigned h = 0; h < HALVES; h++) begin
      row_fix_t positions;
      row_fix_t values;
      logic bank;
      logic owned;
      bank  = locate_tag_q[h][0];
      owned = fix_live_q[bank] && fix_tag_q[bank] == locate_tag_q[h];
      mask_fail_d |= !owned || (fail_live_q[bank] && fail_tag_q[bank] == locate_tag_q[h]);
      positions = fix_position_q[bank];
      values = fix_value_q[bank];
      for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
        gf_t error;
        error = '0;
        for (int unsigned e = 0; e < FIX_ENTRIES; e++) begin
          error |= {SYMBOL_W{owned && positions[k][e] == locate_position_q[h]}} & values[k][e];
        end
        mask_error_d[WORD_BYTES-1-(HALF_BYTES*h+k)] = error;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_valid_q <= 1'b0;
    end else begin
      mask_valid_q <= locate_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (locate_valid_q) begin
      mask_beat_q <= locate_beat_q;
      mask_beat_q.fec_fail <= mask_fail_d;
      mask_error_q <= mask_error_d;
    end
  end

  // OUTPUT BEAT
  logic out_valid_q;
  am_beat_t out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= mask_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mask_valid_q) begin
      out_beat_q <= mask_beat_q;
      if (!csr_fecd_cfg.bypass) begin
        out_beat_q.data <= mask_beat_q.data ^ WORD_BITS'(mask_error_q);
      end
    end
  end

  assign fecd_ohm_valid = out_valid_q;
  assign fecd_ohm_beat  = out_beat_q;

  // CORRECTION COUNTS
  // Counts follow the computed corrections, so they are the same with bypass set.
  logic [WORD_BYTES-1:0] count_byte_q;
  byte_counts_t count_ones_q;
  byte_counts_t count_zeros_q;

  logic [WORD_BYTES-1:0] count_byte_d;
  byte_counts_t count_ones_d;
  byte_counts_t count_zeros_d;

  always_comb begin
    for (int unsigned b = 0; b < WORD_BYTES; b++) begin
      gf_t received;
      received = mask_beat_q.data[SYMBOL_W*b+:SYMBOL_W];
      count_byte_d[b] = mask_valid_q && mask_error_q[b] != '0;
      count_ones_d[b] = mask_valid_q ? byte_ones(mask_error_q[b] & received) : '0;
      count_zeros_d[b] = mask_valid_q ? byte_ones(mask_error_q[b] & ~received) : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_byte_q  <= '0;
      count_ones_q  <= '0;
      count_zeros_q <= '0;
    end else begin
      count_byte_q  <= count_byte_d;
      count_ones_q  <= count_ones_d;
      count_zeros_q <= count_zeros_d;
    end
  end

  logic [GROUPS-1:0][GROUP_BYTES_W-1:0] group_bytes_q;
  logic [GROUPS-1:0][GROUP_BITS_W-1:0] group_ones_q;
  logic [GROUPS-1:0][GROUP_BITS_W-1:0] group_zeros_q;
  logic [4:0] group_uncorrectable_q;
  logic [GROUPS-1:0][GROUP_BYTES_W-1:0] group_bytes_d;
  logic [GROUPS-1:0][GROUP_BITS_W-1:0] group_ones_d;
  logic [GROUPS-1:0][GROUP_BITS_W-1:0] group_zeros_d;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      logic [GROUP_BYTES-1:0][BIT_COUNT_W-1:0] flags;
      for (int unsigned b = 0; b < GROUP_BYTES; b++) begin
        flags[b] = BIT_COUNT_W'(count_byte_q[GROUP_BYTES*g+b]);
      end
      group_bytes_d[g] = GROUP_BYTES_W'(group_sum(flags));
      group_ones_d[g]  = group_sum(count_ones_q[GROUP_BYTES*g+:GROUP_BYTES]);
      group_zeros_d[g] = group_sum(count_zeros_q[GROUP_BYTES*g+:GROUP_BYTES]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_bytes_q <= '0;
      group_ones_q <= '0;
      group_zeros_q <= '0;
      group_uncorrectable_q <= '0;
    end else begin
      group_bytes_q <= group_bytes_d;
      group_ones_q <= group_ones_d;
      group_zeros_q <= group_zeros_d;
      // A failed codeword counts when it is decided, before its bytes leave, and a refused row
      // counts all of its codewords at its end.
      group_uncorrectable_q <= (5'(chien_apply_uncorrectable_q[0]) +
          5'(chien_apply_uncorrectable_q[1])) + (5'(chien_apply_uncorrectable_q[2]) +
          5'(chien_apply_uncorrectable_q[3])) + (kes_apply_refused ? 5'(FEC_CODEWORDS) : '0);
    end
  end

  am_fecd_evt_t evt_d;

  always_comb begin
    evt_d.bytes = ($bits(evt_d.bytes)'(group_bytes_q[0]) + $bits(evt_d.bytes)'(group_bytes_q[1])) +
        ($bits(evt_d.bytes)'(group_bytes_q[2]) + $bits(evt_d.bytes)'(group_bytes_q[3]));
    evt_d.ones = ($bits(evt_d.ones)'(group_ones_q[0]) + $bits(evt_d.ones)'(group_ones_q[1])) +
        ($bits(evt_d.ones)'(group_ones_q[2]) + $bits(evt_d.ones)'(group_ones_q[3]));
    evt_d.zeros = ($bits(evt_d.zeros)'(group_zeros_q[0]) + $bits(evt_d.zeros)'(group_zeros_q[1])) +
        ($bits(evt_d.zeros)'(group_zeros_q[2]) + $bits(evt_d.zeros)'(group_zeros_q[3]));
    evt_d.uncorrectable = group_uncorrectable_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fecd_csr_evt_valid <= 1'b0;
      fecd_csr_evt <= '0;
    end else begin
      fecd_csr_evt_valid <= evt_d != '0;
      fecd_csr_evt <= evt_d;
    end
  end

endmodule
