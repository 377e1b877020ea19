// LO OVERHEAD FAULTS THAT A CLIENT CAN SEND
typedef enum int {
  LOOH_FAULT_STAT,     // STAT code of one level
  LOOH_FAULT_BDI,      // BDI set on one level
  LOOH_FAULT_BEI,      // BEI value on one level
  LOOH_FAULT_BIP,      // carried BIP-8 of one level XOR a mask
  LOOH_FAULT_TTI,      // SAPI byte 0 of one level changed
  LOOH_FAULT_PAYLOAD,  // bit errors in the payload, one per bit column in the mask
  LOOH_FAULT_MAINT     // whole frame AIS, OCI or LCK pattern
} am_tb_looh_fault_e;

class am_tb_looh_fault;
  am_tb_looh_fault_e kind;
  int level;
  int unsigned first_frame;
  int unsigned frames;
  bit [7:0] value;

  function new(am_tb_looh_fault_e kind, int level, int unsigned first_frame, int unsigned frames,
               bit [7:0] value);
    this.kind = kind;
    this.level = level;
    this.first_frame = first_frame;
    this.frames = frames;
    this.value = value;
  endfunction

  function bit covers(int unsigned frame);
    return frame >= first_frame && frame < first_frame + frames;
  endfunction
endclass

// Byte positions of the seven levels in the overhead lane of rows 2 to 4
class am_tb_looh_map;
  localparam int unsigned TTI_ROW = 1;
  localparam int unsigned BIP_ROW = 2;
  localparam int unsigned STATUS_ROW = 3;

  static function bit [7:0] lane_byte(logic [LANE_BITS-1:0] lane, int unsigned k);
    return lane[LANE_BITS-1-8*k-:8];
  endfunction

  static function logic [LANE_BITS-1:0] set_byte(logic [LANE_BITS-1:0] lane, int unsigned k,
                                                 bit [7:0] value);
    lane[LANE_BITS-1-8*k-:8] = value;
    return lane;
  endfunction

  static function logic [LANE_BITS-1:0] get_lane(logic [WORD_BITS-1:0] word, int unsigned lane);
    return word[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS];
  endfunction

  static function logic [WORD_BITS-1:0] put_lane(logic [WORD_BITS-1:0] word, int unsigned lane,
                                                 logic [LANE_BITS-1:0] value);
    word[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS] = value;
    return word;
  endfunction

  // A received BEI of 9 to 15 counts as 0, and 1011 on a status byte is not BIAE
  static function int unsigned bei_count(bit [3:0] value);
    return (value > 8) ? 0 : value;
  endfunction

  // Default transmit TTI of a context and level, SAPI and DAPI printable
  static function bit [7:0] tti_byte(int unsigned ctx, int level, int unsigned index);
    if (index < 16) return 8'h41 + 8'((ctx + 3 * level + index) % 26);
    if (index < 32) return 8'h61 + 8'((ctx * 5 + level + index) % 26);
    return 8'(index + 32 * level + ctx);
  endfunction
endclass

// CLIENT MAPPER WITH ALL SEVEN LEVELS SOURCED
// Every level carries the same valid BIP-8, since all cover columns 8 to 3824.
// Faults are scheduled by the client's own frame number, so a word depends
// only on its sequence number and the scoreboard can rebuild it at any time.
// word() gives the clean word and generate_next() the one that is sent.
class am_tb_looh_stream extends am_tb_lo_stream;
  bit source_level[LEVELS];
  bit [2:0] stat[LEVELS];
  bit [7:0] tti[LEVELS][TTI_BYTES];
  am_tb_looh_fault faults[$];
  bit [7:0] clean_bip_cache[int unsigned];

  function new(int unsigned ctx);
    super.new(ctx);
    for (int l = 0; l < LEVELS; l++) begin
      source_level[l] = 1;
      stat[l] = 3'b001;
      for (int i = 0; i < TTI_BYTES; i++) tti[l][i] = am_tb_looh_map::tti_byte(ctx, l, i);
    end
  endfunction

  function void add_fault(am_tb_looh_fault_e kind, int level, int unsigned first_frame,
                          int unsigned frames, bit [7:0] value);
    am_tb_looh_fault fault;
    fault = new(kind, level, first_frame, frames, value);
    faults.push_back(fault);
  endfunction

  // First frame that the client has not started yet
  function int unsigned next_frame();
    return (next_seq + ODU_WORDS - 1) / ODU_WORDS;
  endfunction

  function am_tb_looh_fault find(am_tb_looh_fault_e kind, int level, int unsigned frame);
    foreach (faults[i]) begin
      if (faults[i].kind == kind && (level < 0 || faults[i].level == level) &&
          faults[i].covers(frame)) begin
        return faults[i];
      end
    end
    return null;
  endfunction

  function bit [7:0] lane_bip(int unsigned seq, int unsigned lane);
    bit [63:0] value;
    value = {8'(8'h80 | ctx), seq, hash(seq, lane)};
    return value[63:56] ^ value[55:48] ^ value[47:40] ^ value[39:32] ^ value[31:24] ^
        value[23:16] ^ value[15:8] ^ value[7:0];
  endfunction

  // BIP-8 over columns 8 to 3824 of the clean frame: payload lanes and the
  // OPU byte of each overhead lane
  function bit [7:0] clean_bip(int unsigned frame);
    bit [7:0] bip;
    if (clean_bip_cache.exists(frame)) return clean_bip_cache[frame];
    bip = 8'd0;
    for (int unsigned w = 0; w < ODU_WORDS; w++) begin
      int row;
      int unsigned seq;
      seq = frame * ODU_WORDS + w;
      row = overhead_row(w);
      for (int lane = 0; lane < LANES; lane++) begin
        if (row >= 0 && lane == int'(ROW_LANE[row])) bip ^= 8'(frame * 7 + ctx + row);
        else bip ^= lane_bip(seq, lane);
      end
    end
    clean_bip_cache[frame] = bip;
    return bip;
  endfunction

  function bit [7:0] status_byte(int level, int unsigned frame);
    am_tb_looh_fault fault;
    bit [3:0] bei;
    bit bdi;
    bit [2:0] code;
    code = stat[level];
    fault = find(LOOH_FAULT_STAT, level, frame);
    if (fault != null) code = fault.value[2:0];
    fault = find(LOOH_FAULT_BDI, level, frame);
    bdi = fault != null;
    fault = find(LOOH_FAULT_BEI, level, frame);
    bei = (fault != null) ? fault.value[3:0] : 4'd0;
    return {bei, bdi, code};
  endfunction

  virtual function logic [LANE_BITS-1:0] overhead(int unsigned row, int unsigned frame);
    logic [LANE_BITS-1:0] lane;
    am_tb_looh_fault fault;
    lane = super.overhead(row, frame);
    if (row == 0) return lane;
    for (int l = 0; l < LEVELS; l++) begin
      bit [7:0] value;
      value = 8'd0;
      if (source_level[l]) begin
        case (row)
          am_tb_looh_map::TTI_ROW: begin
            value = tti[l][frame%TTI_BYTES];
            fault = find(LOOH_FAULT_TTI, l, frame);
            if (fault != null && frame % TTI_BYTES == 0) value ^= fault.value;
          end
          am_tb_looh_map::BIP_ROW: begin
            value = (frame == 0) ? 8'd0 : clean_bip(frame - 1);
            fault = find(LOOH_FAULT_BIP, l, frame);
            if (fault != null) value ^= fault.value;
          end
          default: value = status_byte(l, frame);
        endcase
      end
      lane = am_tb_looh_map::set_byte(lane, l, value);
    end
    return lane;
  endfunction

  // Bit b of a payload fault mask flips bit b of byte b in lane 3 of word b+1,
  // so every error falls in its own BIP column and the identity lane is kept
  function logic [WORD_BITS-1:0] error_mask(int unsigned seq);
    am_tb_looh_fault fault;
    logic [WORD_BITS-1:0] mask;
    int unsigned w;
    int unsigned b;
    mask = '0;
    w = seq % ODU_WORDS;
    fault = find(LOOH_FAULT_PAYLOAD, -1, seq / ODU_WORDS);
    if (fault == null || w < 1 || w > 8) return mask;
    b = w - 1;
    if (fault.value[b]) mask[LANE_BITS-1-8*b-(7-b)] = 1'b1;
    return mask;
  endfunction

  function bit [7:0] maint_pattern(int unsigned frame);
    am_tb_looh_fault fault;
    fault = find(LOOH_FAULT_MAINT, -1, frame);
    return (fault == null) ? 8'h00 : fault.value;
  endfunction

  function logic [WORD_BITS-1:0] sent_word(int unsigned seq);
    logic [WORD_BITS-1:0] data;
    logic [WORD_BITS-1:0] clean;
    bit [7:0] pattern;
    clean = word(seq);
    pattern = maint_pattern(seq / ODU_WORDS);
    if (pattern == 8'h00) return clean ^ error_mask(seq);
    data = {WORD_BYTES{pattern}};
    if (seq % ODU_WORDS == 0) data[WORD_BITS-1-:56] = clean[WORD_BITS-1-:56];
    return data;
  endfunction

  virtual function logic [WORD_BITS-1:0] generate_next();
    logic [WORD_BITS-1:0] data;
    data = sent_word(next_seq);
    next_seq++;
    return data;
  endfunction
endclass

// CHIP SETTINGS OF ONE CONTEXT THAT THE OVERHEAD CHECKS NEED
class am_tb_looh_setting;
  am_level_mode_e mode[LEVELS];
  bit [2:0] tx_stat[LEVELS];
  bit [7:0] tx_tti[LEVELS][TTI_BYTES];
  bit [LEVELS-1:0] tim_enable;
  int unsigned check_from;  // first LO frame that the overhead checks cover

  function new(int unsigned ctx);
    tim_enable = '0;
    check_from = '1;
    for (int l = 0; l < LEVELS; l++) begin
      mode[l] = MODE_TRANSPARENT;
      tx_stat[l] = 3'b001;
      for (int i = 0; i < TTI_BYTES; i++) begin
        tx_tti[l][i] = am_tb_looh_map::tti_byte(ctx + 40, l, i);
      end
    end
  endfunction

  function bit sources(int level);
    return mode[level] == MODE_SOURCE || mode[level] == MODE_BOTH;
  endfunction

  function bit sinks(int level);
    return mode[level] == MODE_SINK || mode[level] == MODE_BOTH;
  endfunction

  // Egress clears the TCM levels that the chip terminates and passes PM
  function bit cleared_on_egress(int level);
    return level != LEVEL_PM && sinks(level);
  endfunction

  function bit [31:0] ctx_cfg(bit enable);
    bit [31:0] value;
    value = 32'(enable);
    for (int l = 0; l < LEVELS; l++) value[2*l+2+:2] = mode[l];
    value[22:16] = tim_enable;
    return value;
  endfunction
endclass

// SCOREBOARD WITH THE LO OVERHEAD MODEL
// For a context under the overhead engine, the overhead lane of rows 2 to 4
// is checked against the model for each sink: on a line, a level that the
// chip sources carries the chip's TTI, STAT and the BIP-8 of the previous
// frame as this sink saw it, and other levels carry the client's bytes. On
// egress, a TCM level that the chip sinks is zero. The lane is then put back to
// the client's bytes and any injected error is undone, so the base checks
// see the clean word.
class am_tb_looh_scoreboard extends am_tb_scoreboard;
  am_tb_looh_stream looh_streams[CONTEXTS];
  am_tb_looh_setting settings[CONTEXTS];
  logic [WORD_BITS-1:0] line_errors[int unsigned][int unsigned];  // ctx, seq: mask on a line
  bit line_error_frames[int unsigned][int unsigned];  // ctx, LO frame

  // Per sink, context and level
  logic [WORD_BITS-1:0] level_sum[SINKS][CONTEXTS];
  bit level_open[SINKS][CONTEXTS];
  int unsigned level_next_seq[SINKS][CONTEXTS];
  bit [7:0] level_bip[SINKS][CONTEXTS];
  int level_bip_frame[SINKS][CONTEXTS];
  longint unsigned bip_bits_seen[SINKS][CONTEXTS][LEVELS];  // carried against recomputed
  longint unsigned bip_frames_seen[SINKS][CONTEXTS];
  longint unsigned bei_seen[SINKS][CONTEXTS][LEVELS];
  longint unsigned bdi_frames_seen[SINKS][CONTEXTS][LEVELS];
  bit [2:0] stat_seen[SINKS][CONTEXTS][LEVELS];
  longint unsigned overhead_errors[SINKS][CONTEXTS];
  longint unsigned line_error_words[CONTEXTS];  // injected on a line, seen on egress
  bit egress_blind[CONTEXTS];  // the selected copy may carry line garbage
  longint unsigned blind_words[CONTEXTS];
  longint unsigned overhead_checks;

  function new();
    super.new();
    foreach (looh_streams[c]) begin
      looh_streams[c] = null;
      settings[c] = null;
      line_error_words[c] = 0;
      egress_blind[c] = 0;
      blind_words[c] = 0;
      for (int s = 0; s < SINKS; s++) begin
        level_open[s][c] = 0;
        level_next_seq[s][c] = 0;
        level_bip_frame[s][c] = -2;
        bip_frames_seen[s][c] = 0;
        overhead_errors[s][c] = 0;
        for (int l = 0; l < LEVELS; l++) begin
          bip_bits_seen[s][c][l] = 0;
          bei_seen[s][c][l] = 0;
          bdi_frames_seen[s][c][l] = 0;
          stat_seen[s][c][l] = 3'b000;
        end
      end
    end
    overhead_checks = 0;
  endfunction

  function void add_looh(am_tb_looh_stream stream, am_tb_looh_setting setting);
    looh_streams[stream.ctx] = stream;
    settings[stream.ctx] = setting;
  endfunction

  function void clear_figures(int unsigned c);
    for (int s = 0; s < SINKS; s++) begin
      bip_frames_seen[s][c] = 0;
      for (int l = 0; l < LEVELS; l++) begin
        bip_bits_seen[s][c][l] = 0;
        bei_seen[s][c][l] = 0;
        bdi_frames_seen[s][c][l] = 0;
      end
    end
  endfunction

  function void overhead_error(int sink, int unsigned ctx, string message);
    overhead_errors[sink][ctx]++;
    if (overhead_errors[sink][ctx] <= 3) error(message);
  endfunction

  // BIP-8 of frame N as this sink received it, all columns 8 to 3824
  function void level_word(int sink, int unsigned ctx, int unsigned seq,
                           logic [WORD_BITS-1:0] data);
    int unsigned w;
    w = seq % ODU_WORDS;
    if (w == 0) begin
      level_open[sink][ctx] = 1;
      level_sum[sink][ctx]  = '0;
    end else if (seq != level_next_seq[sink][ctx]) begin
      level_open[sink][ctx] = 0;
    end
    level_next_seq[sink][ctx] = seq + 1;
    if (level_open[sink][ctx]) level_sum[sink][ctx] ^= streams[ctx].bip_part(data, w);
    if (w == ODU_WORDS - 1 && level_open[sink][ctx]) begin
      level_bip[sink][ctx] = am_tb_line_code::fold_bip(level_sum[sink][ctx]);
      level_bip_frame[sink][ctx] = int'(seq / ODU_WORDS);
      level_open[sink][ctx] = 0;
    end
  endfunction

  function bit line_errors_near(int unsigned ctx, int unsigned frame);
    if (!line_error_frames.exists(ctx)) return 0;
    return line_error_frames[ctx].exists(frame) ||
        (frame > 0 && line_error_frames[ctx].exists(frame - 1));
  endfunction

  // Checks the level bytes of one overhead lane and returns the client's lane
  function logic [LANE_BITS-1:0] check_lane(int sink, int unsigned ctx, int unsigned seq,
                                            int row, logic [LANE_BITS-1:0] lane,
                                            logic [LANE_BITS-1:0] clean);
    am_tb_looh_setting setting;
    int unsigned frame;
    bit have_bip;
    setting = settings[ctx];
    frame = seq / ODU_WORDS;
    have_bip = level_bip_frame[sink][ctx] == int'(frame) - 1;
    if (row == am_tb_looh_map::BIP_ROW && have_bip) bip_frames_seen[sink][ctx]++;
    for (int l = 0; l < LEVELS; l++) begin
      bit [7:0] got;
      bit [7:0] want;
      bit check;
      got = am_tb_looh_map::lane_byte(lane, l);
      want = am_tb_looh_map::lane_byte(clean, l);
      check = 1;
      if (row == am_tb_looh_map::BIP_ROW && have_bip) begin
        bip_bits_seen[sink][ctx][l] += $countones(got ^ level_bip[sink][ctx]);
      end
      if (row == am_tb_looh_map::STATUS_ROW) begin
        bei_seen[sink][ctx][l] += am_tb_looh_map::bei_count(got[7:4]);
        if (got[3]) bdi_frames_seen[sink][ctx][l]++;
        stat_seen[sink][ctx][l] = got[2:0];
      end
      if (frame < setting.check_from || (sink == EGRESS && line_errors_near(ctx, frame))) begin
        check = 0;
      end else if (sink == EGRESS && setting.cleared_on_egress(l)) begin
        want = 8'h00;
      end else if (setting.sources(l)) begin
        case (row)
          am_tb_looh_map::TTI_ROW: want = setting.tx_tti[l][frame%TTI_BYTES];
          am_tb_looh_map::BIP_ROW: begin
            want  = level_bip[sink][ctx];
            check = check && have_bip;
          end
          default: begin
            // BEI and BDI come from the far end and are counted, not compared
            want = {got[7:3], setting.tx_stat[l]};
          end
        endcase
      end
      overhead_checks++;
      if (check && got != want) begin
        overhead_error(sink, ctx, $sformatf(
                       "%s ctx %0d frame %0d row %0d level %0d: byte %02h, model %02h",
                       sink_name(
                           sink
                       ),
                       ctx,
                       frame,
                       row + 1,
                       l,
                       got,
                       want
                       ));
      end
    end
    lane[LANE_BITS-1-:56] = clean[LANE_BITS-1-:56];
    return lane;
  endfunction

  // Line errors of a context outside the overhead engine reach egress
  // unchanged when its copy came from the port that had them
  function logic [WORD_BITS-1:0] repair_plain(int sink, int unsigned ctx,
                                              logic [WORD_BITS-1:0] data);
    logic [LANE_BITS-1:0] id_lane;
    logic [WORD_BITS-1:0] repaired;
    int unsigned seq;
    if (sink != EGRESS || ctx >= CONTEXTS || streams[ctx] == null) return data;
    if (!line_errors.exists(ctx)) return data;
    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    seq = id_lane[55:24];
    if (id_lane[63:56] != 8'(8'h80 | ctx) || !line_errors[ctx].exists(seq)) return data;
    repaired = data ^ line_errors[ctx][seq];
    if (repaired != streams[ctx].word(seq)) return data;
    line_error_words[ctx]++;
    return repaired;
  endfunction

  virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                   bit sof_known, bit sof, longint unsigned now);
    am_tb_looh_stream stream;
    logic [LANE_BITS-1:0] id_lane;
    logic [WORD_BITS-1:0] clean;
    logic [WORD_BITS-1:0] sent;
    logic [WORD_BITS-1:0] canonical;
    int unsigned seq;
    int row;

    // A port in OOF passes what it receives until LOF is declared, so words
    // of a selected copy fed with random data are not checked
    if (sink == EGRESS && ctx < CONTEXTS && egress_blind[ctx]) begin
      blind_words[ctx]++;
      if (started[sink][ctx]) resync[sink][ctx] = 1;
      return;
    end
    if (ctx >= CONTEXTS || looh_streams[ctx] == null) begin
      super.check_word(sink, ctx, repair_plain(sink, ctx, data), sof_known, sof, now);
      return;
    end
    stream = looh_streams[ctx];

    // MAINTENANCE FRAMES FROM THE CLIENT
    // Their words carry no identity, so they are matched against the word due.
    seq = next_seq[sink][ctx];
    if (started[sink][ctx] && seq < stream.next_seq && stream.maint_pattern(seq / ODU_WORDS) != 0 &&
        data == stream.sent_word(seq)) begin
      super.check_word(sink, ctx, stream.word(seq), sof_known, sof, now);
      return;
    end

    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    seq = id_lane[55:24];
    if (is_ais(data) || id_lane[63:56] != 8'(8'h80 | ctx) || seq >= stream.next_seq) begin
      super.check_word(sink, ctx, data, sof_known, sof, now);
      return;
    end
    level_word(sink, ctx, seq, data);
    clean = stream.word(seq);
    sent = stream.sent_word(seq);
    canonical = data;
    row = am_tb_lo_stream::overhead_row(seq % ODU_WORDS);

    // LINE ERRORS THAT REACHED EGRESS
    // Egress carries them only when its copy came from the port that had
    // them, so they are undone only where that makes the word whole.
    if (sink == EGRESS && line_errors.exists(ctx) && line_errors[ctx].exists(seq)) begin
      logic [WORD_BITS-1:0] repaired;
      logic [WORD_BITS-1:0] compare_mask;
      repaired = data ^ line_errors[ctx][seq];
      compare_mask = '1;
      if (row >= 1) begin
        compare_mask = am_tb_looh_map::put_lane(compare_mask, ROW_LANE[row], 64'hFF);
      end
      if (((repaired ^ sent) & compare_mask) == '0) begin
        canonical = repaired;
        line_error_words[ctx]++;
      end
    end

    // OVERHEAD LANE
    if (row >= 1) begin
      int unsigned lane;
      lane = ROW_LANE[row];
      canonical = am_tb_looh_map::put_lane(
          canonical,
          lane,
          check_lane(
              sink,
              ctx,
              seq,
              row,
              am_tb_looh_map::get_lane(canonical, lane),
              am_tb_looh_map::get_lane(clean, lane)
          )
      );
    end

    // CLIENT ERRORS
    canonical ^= sent ^ clean;
    super.check_word(sink, ctx, canonical, sof_known, sof, now);
  endfunction
endclass

// DEFECT PERSISTENCE OF ONE SINK LEVEL
// A defect is declared after it has been present for the persistence in
// consecutive frames, and cleared after as many frames without it.
class am_tb_looh_persistence;
  int unsigned frames;
  bit declared;
  int unsigned run;

  function new(int unsigned frames);
    this.frames = (frames == 0) ? 1 : frames;
    declared = 0;
    run = 0;
  endfunction

  // Returns the state after the frame
  function bit frame_seen(bit present);
    if (present != declared) run++;
    else run = 0;
    if (run >= frames) begin
      declared = present;
      run = 0;
    end
    return declared;
  endfunction

  // Frame (counted from 0) at which a defect present from frame 0 for
  // present_frames is declared and then cleared, -1 where never
  function void predict(int unsigned present_frames, int unsigned total, output int declare_at,
                        output int clear_at);
    am_tb_looh_persistence copy;
    bit state;
    bit last;
    copy = new(frames);
    declare_at = -1;
    clear_at = -1;
    last = 0;
    for (int unsigned f = 0; f < total; f++) begin
      state = copy.frame_seen(f < present_frames);
      if (state && !last) declare_at = f;
      if (!state && last) clear_at = f;
      last = state;
    end
  endfunction
endclass
