// SCOREBOARD FOR MAINTENANCE SIGNALS BY COMMAND
// A watched context may carry the AIS, OCI or LCK pattern in place of its own
// words. A pattern word matches the word due exactly: every byte is the
// pattern, except bytes 0 to 6 of word 0 of a frame, which keep the client's
// FAS and MFAS. It takes the place of that word, so the base checks go on
// with the clean word and the stream stays strict. Each frame of a watched
// sink is then judged whole: all pattern of one kind, or none.
// On an egress that is not watched in place, pattern and ODU-AIS words of
// the context are only counted and the next data word may jump forward.
// The watch is kept apart from the scoreboards, so that the plain and the
// AMP scoreboard can both use it.
typedef enum int {
  MAINT_PASS,      // the word goes on to the checks unchanged
  MAINT_PLACED,    // a pattern word, checked as the clean word due
  MAINT_COUNTED    // counted only
} am_tb_maint_action_e;

class am_tb_maint_watch;
  localparam int unsigned SINKS = am_tb_scoreboard::SINKS;
  localparam int unsigned EGRESS = am_tb_scoreboard::EGRESS;
  localparam int unsigned CODES = 4;  // 0 none, 1 AIS, 2 OCI, 3 LCK
  am_tb_scoreboard sb;

  bit watched[CONTEXTS];
  bit egress_in_place[CONTEXTS];  // egress patterns replace words in place
  bit frame_rule[SINKS];  // a frame that mixes data and pattern is an error

  int open_frame[SINKS][CONTEXTS];
  int unsigned open_pattern[SINKS][CONTEXTS];
  int unsigned open_data[SINKS][CONTEXTS];
  int unsigned open_code[SINKS][CONTEXTS];
  bit open_mixed_code[SINKS][CONTEXTS];

  longint unsigned pattern_words[SINKS][CONTEXTS];
  longint unsigned loose_words[CONTEXTS];  // egress words counted, not placed
  longint unsigned pattern_frames[SINKS][CONTEXTS][CODES];
  longint unsigned partial_frames[SINKS][CONTEXTS];
  longint unsigned short_frames[SINKS][CONTEXTS];  // whole pattern frames missing words
  int first_pattern_frame[SINKS][CONTEXTS];  // of the current round, -1 none yet
  int last_pattern_frame[SINKS][CONTEXTS];
  longint unsigned first_pattern_cycle[SINKS][CONTEXTS];
  longint unsigned last_pattern_cycle[SINKS][CONTEXTS];
  longint unsigned last_data_cycle[SINKS][CONTEXTS];

  function new(am_tb_scoreboard sb);
    this.sb = sb;
    foreach (watched[c]) begin
      watched[c] = 0;
      egress_in_place[c] = 0;
      loose_words[c] = 0;
      for (int s = 0; s < SINKS; s++) begin
        open_frame[s][c] = -1;
        open_pattern[s][c] = 0;
        open_data[s][c] = 0;
        open_code[s][c] = 0;
        open_mixed_code[s][c] = 0;
        pattern_words[s][c] = 0;
        partial_frames[s][c] = 0;
        short_frames[s][c] = 0;
        for (int k = 0; k < CODES; k++) pattern_frames[s][c][k] = 0;
      end
      new_round(c);
    end
    foreach (frame_rule[s]) frame_rule[s] = 1;
  endfunction

  function void new_round(int unsigned ctx);
    for (int s = 0; s < SINKS; s++) begin
      first_pattern_frame[s][ctx] = -1;
      last_pattern_frame[s][ctx] = -1;
      first_pattern_cycle[s][ctx] = 0;
      last_pattern_cycle[s][ctx] = 0;
      last_data_cycle[s][ctx] = 0;
    end
  endfunction

  static function bit [7:0] code_byte(int unsigned code);
    case (code)
      1: return AIS_BYTE;
      2: return OCI_BYTE;
      3: return LCK_BYTE;
      default: return 8'h00;
    endcase
  endfunction

  function logic [WORD_BITS-1:0] pattern_word(int unsigned ctx, int unsigned seq,
                                              int unsigned code);
    logic [WORD_BITS-1:0] data;
    logic [WORD_BITS-1:0] clean;
    data = {WORD_BYTES{code_byte(code)}};
    if (seq % ODU_WORDS == 0) begin
      clean = sb.streams[ctx].word(seq);
      data[WORD_BITS-1-:56] = clean[WORD_BITS-1-:56];
    end
    return data;
  endfunction

  // Pattern code of the word due, 0 when it is not one
  function int unsigned pattern_code(int unsigned ctx, int unsigned seq,
                                     logic [WORD_BITS-1:0] data);
    for (int unsigned k = 1; k < CODES; k++) begin
      if (data === pattern_word(ctx, seq, k)) return k;
    end
    return 0;
  endfunction

  function void close_frame(int sink, int unsigned ctx);
    int f;
    f = open_frame[sink][ctx];
    if (f < 0) return;
    if (open_pattern[sink][ctx] != 0 && (open_data[sink][ctx] != 0 || open_mixed_code[sink][ctx]))
    begin
      partial_frames[sink][ctx]++;
      if (frame_rule[sink]) begin
        sb.ctx_errors[ctx]++;
        sb.error($sformatf(
              "%s ctx %0d frame %0d: %0d pattern words and %0d data words in one frame",
              sb.sink_name(
                  sink
              ),
              ctx,
              f,
              open_pattern[sink][ctx],
              open_data[sink][ctx]
              ));
      end else begin
        $display("NOTE %0t: %s ctx %0d frame %0d: %0d pattern words and %0d data words", $time,
                 sb.sink_name(sink), ctx, f, open_pattern[sink][ctx], open_data[sink][ctx]);
      end
    end else if (open_pattern[sink][ctx] != 0) begin
      pattern_frames[sink][ctx][open_code[sink][ctx]]++;
      if (open_pattern[sink][ctx] != ODU_WORDS) short_frames[sink][ctx]++;
    end
    open_frame[sink][ctx]   = -1;
    open_pattern[sink][ctx] = 0;
    open_data[sink][ctx]    = 0;
    open_mixed_code[sink][ctx] = 0;
  endfunction

  function void frame_word(int sink, int unsigned ctx, int unsigned seq, int unsigned code,
                           longint unsigned now);
    int f;
    f = int'(seq / ODU_WORDS);
    if (f != open_frame[sink][ctx]) begin
      close_frame(sink, ctx);
      open_frame[sink][ctx] = f;
    end
    if (code == 0) begin
      open_data[sink][ctx]++;
      last_data_cycle[sink][ctx] = now;
      return;
    end
    if (open_pattern[sink][ctx] != 0 && open_code[sink][ctx] != code) begin
      open_mixed_code[sink][ctx] = 1;
    end
    open_pattern[sink][ctx]++;
    open_code[sink][ctx] = code;
    pattern_words[sink][ctx]++;
    if (first_pattern_frame[sink][ctx] < 0) begin
      first_pattern_frame[sink][ctx] = f;
      first_pattern_cycle[sink][ctx] = now;
    end
    last_pattern_frame[sink][ctx] = f;
    last_pattern_cycle[sink][ctx] = now;
  endfunction

  // What the scoreboard does with a word, and the word it checks
  function am_tb_maint_action_e classify(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                         longint unsigned now, output logic [WORD_BITS-1:0] word);
    logic [LANE_BITS-1:0] id_lane;
    logic [LANE_BITS-1:0] lane;
    int unsigned seq;
    int unsigned code;
    bit placed;
    word = data;
    if (ctx >= CONTEXTS || !watched[ctx] || sb.streams[ctx] == null) return MAINT_PASS;
    placed = sink != EGRESS || egress_in_place[ctx];

    // PATTERN IN PLACE OF THE WORD DUE
    seq = sb.next_seq[sink][ctx];
    if (sb.started[sink][ctx] && seq < sb.streams[ctx].next_seq) begin
      code = pattern_code(ctx, seq, data);
      if (code != 0 && placed) begin
        frame_word(sink, ctx, seq, code, now);
        word = sb.streams[ctx].word(seq);
        return MAINT_PLACED;
      end
    end

    // COUNTED ONLY
    lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    if (!placed && (lane == {8{AIS_BYTE}} || lane == {8{OCI_BYTE}} || lane == {8{LCK_BYTE}})) begin
      loose_words[ctx]++;
      if (lane == {8{AIS_BYTE}}) sb.ais_words[sink][ctx]++;
      else pattern_words[sink][ctx]++;
      sb.bip_open[sink][ctx] = 0;
      sb.resync_context(sink, ctx);
      return MAINT_COUNTED;
    end

    // DATA WORD
    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    if (placed && id_lane[63:56] == 8'(8'h80 | ctx)) frame_word(sink, ctx, id_lane[55:24], 0, now);
    return MAINT_PASS;
  endfunction

  function void close_all();
    for (int s = 0; s < SINKS; s++) foreach (watched[c]) if (watched[c]) close_frame(s, c);
  endfunction
endclass

class am_tb_maint_scoreboard extends am_tb_scoreboard;
  am_tb_maint_watch watch;

  function new();
    super.new();
    watch = new(this);
  endfunction

  virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                   bit sof_known, bit sof, longint unsigned now);
    logic [WORD_BITS-1:0] word;
    if (watch.classify(sink, ctx, data, now, word) == MAINT_COUNTED) return;
    super.check_word(sink, ctx, word, sof_known, sof, now);
  endfunction
endclass

// The same watch on the sub-tributaries of AMP carriers
class am_tb_amp_maint_scoreboard extends am_tb_amp_scoreboard;
  am_tb_maint_watch watch;

  function new(am_tb_env env);
    super.new(env);
    watch = new(this);
  endfunction

  virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                   bit sof_known, bit sof, longint unsigned now);
    logic [WORD_BITS-1:0] word;
    if (sink != EGRESS && ctx < CONTEXTS && demux[sink][ctx] != null) begin
      super.check_word(sink, ctx, data, sof_known, sof, now);
      return;
    end
    if (watch.classify(sink, ctx, data, now, word) == MAINT_COUNTED) return;
    super.check_word(sink, ctx, word, sof_known, sof, now);
  endfunction
endclass
