// Line transmit of one OTU4 port.
module am_ltx
  import am_pkg::*;
#(
    parameter bit PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // BRIDGE FROM AM_GMX
    input  logic         gmx_ltx_valid,
    input  am_odu_word_t gmx_ltx_word,
    output logic         ltx_gmx_pull,
    output logic         ltx_gmx_sync,

    // BACKWARD VALUES FROM THE OWN RECEIVER
    input logic     ohm_ltx_back_valid,
    input am_back_t ohm_ltx_back,

    // CONFIGURATION
    input am_ltx_cfg_t csr_ltx_cfg,
    input logic        csr_ltx_tti_valid,
    input am_tti_wr_t  csr_ltx_tti,

    // GEARBOX
    output logic [WORD_BITS-1:0] ltx_gbx_data,
    output logic                 ltx_gbx_valid,
    input  logic                 gbx_ltx_ready,

    // EVENTS
    output logic        ltx_csr_evt_valid,
    output am_ltx_evt_t ltx_csr_evt
);

  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FIFO_LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned PULL_WINDOW = GMX_PULL_LATENCY;
  localparam int unsigned PREFILL = 8;  // words held before a frame may start
  localparam int unsigned STALL_CYCLES = 64;
  localparam int unsigned STALL_W = $clog2(STALL_CYCLES + 2);
  localparam int unsigned PENDING_W = 8;
  localparam int unsigned BEI_MAX = 8;
  localparam int unsigned TTI_LEVELS = LEVELS + 1;  // SM, PM, TCM1..6
  localparam int unsigned HALF_BITS = WORD_BITS / 2;
  localparam logic [ROWS-1:0][BEAT_W-1:0] ROW_LAST_BEAT = {9'd501, 9'd374, 9'd246, 9'd119};
  localparam logic [BEAT_W-1:0] FRAME_LAST_ODU_BEAT = ROW_LAST_BEAT[ROWS-1];

  typedef enum logic [1:0] {
    ST_IDLE     = 2'd0,  // no beats until the FIFO holds a frame start
    ST_RUN      = 2'd1,
    ST_RECENTER = 2'd2   // ODU4-AIS beats until the FIFO holds a frame start again
  } state_e;

  typedef struct packed {
    logic [BEAT_W-1:0] index;
    logic [LANES-1:0]  odu_lanes;      // lanes carrying ODU bytes, bit l is lane l
    logic [LANES-1:0]  oh_lanes;       // lane holding a row overhead
    logic [1:0]        oh_row;
    logic              word_take;      // beat consumes a FIFO word
    logic              half_save;      // keep lanes 2-3 of the word for a later beat
    logic              half_use;       // lanes 2-3 come from the kept half
    logic              rs_valid;
    logic              rs_start;
    logic              rs_finish;
    logic              rs_straddle;    // pair is the previous second half and this first half
    logic [1:0]        parity_halves;  // bit 1 lanes 0-1, bit 0 lanes 2-3
    logic [3:0]        parity_first;   // parity symbol in lanes 0-1, the next one in lanes 2-3
  } beat_info_t;

  // BEAT GEOMETRY
  function automatic beat_info_t beat_info(input logic [BEAT_W-1:0] beat);
    beat_info_t info;
    info = '0;
    info.index = beat;
    for (int unsigned r = 0; r < ROWS; r++) begin
      logic [BEAT_W-1:0] first;
      logic [BEAT_W-1:0] last;
      logic split_start;
      logic [BEAT_W-1:0] offset;
      first = OTU_ROW_BEAT[r];
      last = ROW_LAST_BEAT[r];
      split_start = ROW_LANE[r] != '0;
      offset = beat - last;

      // data
      if (beat >= first && beat <= last) begin
        info.rs_valid = 1'b1;
        info.rs_straddle = !split_start;
        info.rs_finish = beat == last;
        if (beat == first) begin
          info.rs_start = 1'b1;
          info.oh_row   = 2'(r);
        end
        if (beat == first && split_start) begin
          info.odu_lanes = 4'b1100;
          info.oh_lanes  = 4'b0100;
          info.half_use  = 1'b1;
        end else if (beat == last && !split_start) begin
          info.odu_lanes = 4'b0011;
          info.word_take = 1'b1;
          info.half_save = 1'b1;
        end else begin
          info.odu_lanes = 4'b1111;
          info.word_take = 1'b1;
          if (beat == first) begin
            info.oh_lanes = 4'b0001;
          end
        end
      end

      // parity
      if (!split_start) begin
        if (beat == last) begin
          info.parity_halves[0] = 1'b1;
          info.parity_first = 4'd15;
        end else if (beat > last && offset < BEAT_W'(FEC_WORDS_PER_ROW)) begin
          info.parity_halves = 2'b11;
          info.parity_first  = 4'({offset, 1'b0} - 1'b1);
        end else if (beat > last && offset == BEAT_W'(FEC_WORDS_PER_ROW)) begin
          info.parity_halves[1] = 1'b1;
          info.parity_first = 4'd15;
        end
      end else if (beat > last && offset <= BEAT_W'(FEC_WORDS_PER_ROW)) begin
        info.parity_halves = 2'b11;
        info.parity_first  = 4'({offset - 1'b1, 1'b0});
      end
    end
    return info;
  endfunction

  function automatic logic [7:0] maint_byte(input am_maint_e maint);
    if (maint == MAINT_OCI) return OCI_BYTE;
    if (maint == MAINT_LCK) return LCK_BYTE;
    return AIS_BYTE;
  endfunction

  function automatic logic [3:0] bei_clip(input logic [3:0] bei);
    return bei > 4'(BEI_MAX) ? 4'd0 : bei;
  endfunction

  // PIPELINE ADVANCE
  logic advance;
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;

  assign advance = !valid_s7 || gbx_ltx_ready;

  // GEARBOX STALL
  logic [STALL_W-1:0] stall_count_q;
  logic stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_count_q <= '0;
    end else if (gbx_ltx_ready) begin
      stall_count_q <= '0;
    end else if (!stalled) begin
      stall_count_q <= stall_count_q + 1'b1;
    end
  end

  assign stalled = stall_count_q > STALL_W'(STALL_CYCLES);

  // SKEW FIFO
  logic fifo_flush;
  logic fifo_overrun;
  logic fifo_pop;
  logic [7:0] fifo_mfas;
  logic [WORD_BITS-1:0] fifo_data;
  logic [FIFO_LEVEL_W-1:0] fifo_level;

  am_ltx_fifo #(
      .DEPTH      (FIFO_DEPTH),
      .PULL_WINDOW(PULL_WINDOW)
  ) u_fifo (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (csr_ltx_cfg.enable),
      .pulling (!stalled),
      .flush   (fifo_flush),
      .wr_valid(gmx_ltx_valid),
      .wr_word (gmx_ltx_word),
      .overrun (fifo_overrun),
      .pull_q  (ltx_gmx_pull),
      .in_sync (ltx_gmx_sync),
      .rd_pop  (fifo_pop),
      .rd_mfas (fifo_mfas),
      .rd_data (fifo_data),
      .level_q (fifo_level)
  );

  // BEAT SOURCE
  state_e state_q;
  state_e state_d;
  logic [BEAT_W-1:0] beat_count_q;
  logic [BEAT_W-1:0] beat_next;
  logic frame_ready;
  logic produce;
  logic underrun;
  logic beat_ais;
  beat_info_t info_d1;
  logic [HALF_BITS-1:0] held_half_q;

  assign beat_next   = beat_count_q == BEAT_W'(OTU_BEATS - 1) ? '0 : beat_count_q + 1'b1;
  // Outside ST_RUN nothing is popped, and a flushed FIFO stores from a word
  // with index 0 on, so its head is then always a frame start.
  assign frame_ready = fifo_level >= FIFO_LEVEL_W'(PREFILL);

  // A frame restarts as soon as the FIFO holds a frame start, and cuts short
  // the AIS frame in progress. Waiting for our own frame boundary would never
  // converge while the other port sets the pace of am_gmx.
  always_comb begin
    state_d  = state_q;
    produce  = 1'b0;
    underrun = 1'b0;
    beat_ais = 1'b0;
    fifo_pop = 1'b0;
    info_d1  = beat_info(beat_next);
    if (!csr_ltx_cfg.enable) begin
      state_d = ST_IDLE;
    end else if (advance) begin
      if (state_q != ST_RUN && frame_ready && !fifo_overrun) begin
        produce  = 1'b1;
        fifo_pop = 1'b1;
        info_d1  = beat_info('0);
        state_d  = ST_RUN;
      end else if (state_q == ST_RUN) begin
        produce = 1'b1;
        if (info_d1.word_take && fifo_level == '0) begin
          underrun = 1'b1;
          beat_ais = 1'b1;
          state_d  = ST_RECENTER;
        end else begin
          fifo_pop = info_d1.word_take;
        end
      end else if (state_q == ST_RECENTER) begin
        produce  = 1'b1;
        beat_ais = 1'b1;
      end
    end
    if (fifo_overrun && state_d == ST_RUN) begin
      state_d = ST_RECENTER;
    end
  end

  assign fifo_flush = underrun || !csr_ltx_cfg.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      beat_count_q <= BEAT_W'(OTU_BEATS - 1);
    end else begin
      state_q <= state_d;
      if (produce) begin
        beat_count_q <= info_d1.index;
      end
    end
  end

  // STAGE 1: LANE EXPANSION
  beat_info_t info_s1;
  logic [WORD_BITS-1:0] data_s1;
  logic ais_s1;
  am_maint_e maint_s1;  // taken at the frame start and held for the whole frame
  logic [7:0] mfas_s1;
  logic [WORD_BITS-1:0] expanded;

  always_comb begin
    expanded = info_d1.half_use ? {{HALF_BITS{1'b0}}, held_half_q} : fifo_data;
    for (int unsigned l = 0; l < LANES; l++) begin
      if (!info_d1.odu_lanes[l]) begin
        expanded[WORD_BITS-1-LANE_BITS*l-:LANE_BITS] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= produce;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_s1 <= MAINT_NONE;
    end else if (advance && produce && info_d1.index == '0) begin
      maint_s1 <= csr_ltx_cfg.maint;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && produce) begin
      info_s1 <= info_d1;
      data_s1 <= expanded;
      ais_s1  <= beat_ais;
      if (info_d1.index == '0) begin
        mfas_s1 <= beat_ais ? mfas_s1 + 1'b1 : fifo_mfas;
      end
      if (info_d1.half_save) begin
        held_half_q <= fifo_data[HALF_BITS-1:0];
      end
    end
  end

  // STAGE 2: MAINTENANCE SIGNALS AND BIP FOLD
  beat_info_t info_s2;
  logic [WORD_BITS-1:0] data_s2;
  logic pattern_s2;
  logic [7:0] mfas_s2;
  logic [7:0] fold_s2;
  logic pattern_on;
  logic [7:0] pattern;
  logic [WORD_BITS-1:0] data_d2;
  logic [7:0] fold_d2;

  assign pattern_on = ais_s1 || maint_s1 != MAINT_NONE;
  assign pattern = ais_s1 ? AIS_BYTE : maint_byte(maint_s1);

  // Row 1 columns 1-7 keep their bytes, and BIP covers columns 8 to 3824 only.
  always_comb begin
    data_d2 = data_s1;
    fold_d2 = '0;
    for (int unsigned k = 0; k < WORD_BYTES; k++) begin
      logic in_odu;
      logic in_overhead;
      in_odu = info_s1.odu_lanes[k/8];
      in_overhead = info_s1.oh_lanes[k/8] && (k % 8) < OH_OPU;
      if (pattern_on && in_odu && !(in_overhead && info_s1.oh_row == '0)) begin
        data_d2[WORD_BITS-1-8*k-:8] = pattern;
      end
      if (in_odu && !in_overhead) begin
        fold_d2 = fold_d2 ^ data_d2[WORD_BITS-1-8*k-:8];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      info_s2 <= info_s1;
      data_s2 <= data_d2;
      pattern_s2 <= pattern_on;
      mfas_s2 <= mfas_s1;
      fold_s2 <= fold_d2;
    end
  end

  // TRANSMIT TTI
  logic [TTI_LEVELS-1:0][TTI_BYTES-1:0][7:0] tti_q;
  logic [TTI_LEVELS-1:0][7:0] tti_frame_q;  // bytes of the frame in stage 2

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_q <= '0;
    end else if (csr_ltx_tti_valid && csr_ltx_tti.port == PORT && !csr_ltx_tti.expected) begin
      tti_q[csr_ltx_tti.level][csr_ltx_tti.index] <= csr_ltx_tti.data;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s1 && info_s1.index == '0) begin
      for (int unsigned t = 0; t < TTI_LEVELS; t++) begin
        tti_frame_q[t] <= tti_q[t][mfas_s1[5:0]];
      end
    end
  end

  // BIP-8
  logic [7:0] bip_sum_q;
  logic [7:0] bip_frame_q;  // BIP of the last whole frame, sent in the next

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_sum_q   <= '0;
      bip_frame_q <= '0;
    end else if (advance && valid_s2) begin
      bip_sum_q <= info_s2.index == '0 ? fold_s2 : bip_sum_q ^ fold_s2;
      if (info_s2.index == FRAME_LAST_ODU_BEAT) begin
        bip_frame_q <= bip_sum_q ^ fold_s2;
      end
    end
  end

  // BACKWARD DEFECTS AND BEI
  // Counts are accumulated because received and transmitted frames are not
  // aligned. A frame sends at most 8 and keeps the rest.
  logic [LEVELS:0][PENDING_W-1:0] bei_pending_q;  // SM at index LEVELS
  logic [LEVELS:0][PENDING_W-1:0] bei_pending_d;
  logic [LEVELS:0][3:0] bei_send;
  logic [LEVELS:0] bei_take;
  logic [LEVELS-1:0] bdi_q;
  logic sm_bdi_q;
  logic sm_biae_q;
  logic [LEVELS-1:0] level_insert;
  logic oh_step;

  assign oh_step = advance && valid_s2 && info_s2.oh_lanes != '0;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_insert[l] = csr_ltx_cfg.mode[l][0] && !pattern_s2;
      bei_take[l] = oh_step && info_s2.oh_row == 2'd3 && level_insert[l];
    end
    bei_take[LEVELS] = oh_step && info_s2.oh_row == 2'd0 && !sm_biae_q;
    for (int unsigned l = 0; l <= LEVELS; l++) begin
      bei_send[l] = bei_pending_q[l] > PENDING_W'(BEI_MAX) ? 4'(BEI_MAX) : bei_pending_q[l][3:0];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l <= LEVELS; l++) begin
      logic [PENDING_W:0] sum;
      logic [3:0] arrived;
      arrived = '0;
      if (ohm_ltx_back_valid) begin
        arrived = bei_clip(l == LEVELS ? ohm_ltx_back.sm_bei : ohm_ltx_back.bei[l]);
      end
      sum = {1'b0, bei_pending_q[l]} + (PENDING_W + 1)'(arrived)
          - (bei_take[l] ? (PENDING_W + 1)'(bei_send[l]) : '0);
      bei_pending_d[l] = sum[PENDING_W] ? '1 : sum[PENDING_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bei_pending_q <= '0;
      bdi_q <= '0;
      sm_bdi_q <= 1'b0;
      sm_biae_q <= 1'b0;
    end else begin
      bei_pending_q <= bei_pending_d;
      if (ohm_ltx_back_valid) begin
        bdi_q <= ohm_ltx_back.bdi;
        sm_bdi_q <= ohm_ltx_back.sm_bdi;
        sm_biae_q <= ohm_ltx_back.sm_biae;
      end
    end
  end

  // STAGE 3: OVERHEAD INSERTION
  beat_info_t info_s3;
  logic [WORD_BITS-1:0] data_s3;
  logic [LANE_BITS-1:0] oh_old;
  logic [LANE_BITS-1:0] oh_new;
  logic [WORD_BITS-1:0] data_d3;
  logic [7:0] sm_status;

  assign sm_status = {sm_biae_q ? 4'b1011 : bei_send[LEVELS], sm_bdi_q, 3'b000};
  assign oh_old = info_s2.oh_lanes[2] ? word_lane(data_s2, 2) : word_lane(data_s2, 0);

  always_comb begin
    oh_new = oh_old;
    if (info_s2.oh_row == 2'd0) begin
      oh_new[LANE_BITS-1-:FAS_BITS] = FAS_PATTERN;
      oh_new[LANE_BITS-1-8*OH_MFAS-:8] = mfas_s2;
      oh_new[LANE_BITS-1-8*OH_SM_TTI-:8] = tti_frame_q[0];
      oh_new[LANE_BITS-1-8*OH_SM_BIP-:8] = bip_frame_q;
      oh_new[LANE_BITS-1-8*OH_SM_STAT-:8] = sm_status;
    end else begin
      for (int unsigned l = 0; l < LEVELS; l++) begin
        if (level_insert[l]) begin
          case (info_s2.oh_row)
            2'd1: oh_new[LANE_BITS-1-8*l-:8] = tti_frame_q[l+1];
            2'd2: oh_new[LANE_BITS-1-8*l-:8] = bip_frame_q;
            default: oh_new[LANE_BITS-1-8*l-:8] = {bei_send[l], bdi_q[l], csr_ltx_cfg.stat[l]};
          endcase
        end
      end
    end
    data_d3 = data_s2;
    if (info_s2.oh_lanes[0]) begin
      data_d3[WORD_BITS-1-:LANE_BITS] = oh_new;
    end
    if (info_s2.oh_lanes[2]) begin
      data_d3[WORD_BITS-1-2*LANE_BITS-:LANE_BITS] = oh_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else if (advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      info_s3 <= info_s2;
      data_s3 <= data_d3;
    end
  end

  // STAGE 4: FEC SYMBOL PAIRS
  // Rows that start at lane 0 hold an odd number of symbols per codeword in
  // whole beats, so they are paired across beats behind a leading zero symbol,
  // which leaves the remainder unchanged.
  logic [BEAT_W-1:0] index_s4;
  logic rs_valid_s4;
  logic rs_start_s4;
  logic rs_finish_s4;
  logic [1:0] parity_halves_s4;
  logic [3:0] parity_first_s4;
  logic [WORD_BITS-1:0] data_s4;
  logic [FEC_CODEWORDS-1:0][7:0] pair_first_s4;
  logic [FEC_CODEWORDS-1:0][7:0] pair_second_s4;
  logic [HALF_BITS-1:0] half_first;
  logic [HALF_BITS-1:0] half_second;

  always_comb begin
    if (info_s3.rs_straddle) begin
      half_first  = info_s3.rs_start ? '0 : data_s4[HALF_BITS-1:0];
      half_second = data_s3[WORD_BITS-1-:HALF_BITS];
    end else begin
      half_first  = info_s3.rs_start ? '0 : data_s3[WORD_BITS-1-:HALF_BITS];
      half_second = data_s3[HALF_BITS-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else if (advance) begin
      valid_s4 <= valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s3) begin
      index_s4 <= info_s3.index;
      rs_valid_s4 <= info_s3.rs_valid;
      rs_start_s4 <= info_s3.rs_start;
      rs_finish_s4 <= info_s3.rs_finish;
      parity_halves_s4 <= info_s3.parity_halves;
      parity_first_s4 <= info_s3.parity_first;
      data_s4 <= data_s3;
      for (int unsigned c = 0; c < FEC_CODEWORDS; c++) begin
        pair_first_s4[c]  <= half_first[HALF_BITS-1-8*c-:8];
        pair_second_s4[c] <= half_second[HALF_BITS-1-8*c-:8];
      end
    end
  end

  // STAGE 5: RS ENCODER
  logic [BEAT_W-1:0] index_s5;
  logic [1:0] parity_halves_s5;
  logic [3:0] parity_first_s5;
  logic [WORD_BITS-1:0] data_s5;
  logic [RS_PARITY-1:0][FEC_CODEWORDS-1:0][7:0] parity;

  am_ltx_rsenc u_rsenc (
      .clk          (clk),
      .step         (advance && valid_s4 && rs_valid_s4),
      .start        (rs_start_s4),
      .finish       (rs_finish_s4),
      .first_symbol (pair_first_s4),
      .second_symbol(pair_second_s4),
      .parity_q     (parity)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s5 <= 1'b0;
    end else if (advance) begin
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s4) begin
      index_s5 <= index_s4;
      parity_halves_s5 <= parity_halves_s4;
      parity_first_s5 <= parity_first_s4;
      data_s5 <= data_s4;
    end
  end

  // STAGE 6: PARITY INSERTION AND KEYSTREAM
  logic [WORD_BITS-1:0] data_s6;
  logic [WORD_BITS-1:0] data_d6;
  logic [WORD_BITS-1:0] keystream;

  always_comb begin
    logic [3:0] second_index;
    second_index = parity_first_s5 + 1'b1;
    data_d6 = data_s5;
    for (int unsigned c = 0; c < FEC_CODEWORDS; c++) begin
      if (parity_halves_s5[1]) begin
        data_d6[WORD_BITS-1-8*c-:8] = parity[parity_first_s5][c];
      end
      if (parity_halves_s5[0]) begin
        data_d6[HALF_BITS-1-8*c-:8] = parity[second_index][c];
      end
    end
  end

  am_ltx_scr u_scr (
      .clk        (clk),
      .step       (advance && valid_s5),
      .frame_start(index_s5 == '0),
      .keystream_q(keystream)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6 <= 1'b0;
    end else if (advance) begin
      valid_s6 <= valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s5) begin
      data_s6 <= data_d6;
    end
  end

  // STAGE 7: SCRAMBLED OUTPUT
  logic [WORD_BITS-1:0] data_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7 <= 1'b0;
    end else if (advance) begin
      valid_s7 <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s6) begin
      data_s7 <= data_s6 ^ keystream;
    end
  end

  assign ltx_gbx_valid = valid_s7;
  assign ltx_gbx_data  = data_s7;

  // EVENTS
  // Clearing the enable drops the stream the port was carrying, so it counts as
  // one overrun, and the port recenters when it is enabled again.
  logic enable_q;
  logic disable_drop;

  assign disable_drop = enable_q && !csr_ltx_cfg.enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      ltx_csr_evt_valid <= 1'b0;
      ltx_csr_evt <= '0;
    end else begin
      enable_q <= csr_ltx_cfg.enable;
      ltx_csr_evt_valid <= underrun || fifo_overrun || disable_drop;
      ltx_csr_evt.underrun <= underrun;
      ltx_csr_evt.overrun <= fifo_overrun || disable_drop;
    end
  end

endmodule
