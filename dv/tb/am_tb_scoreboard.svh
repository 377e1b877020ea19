// SCOREBOARD
// Sinks 0 and 1 are the transmitted lines as the monitors demap them, sink 2
// is the egress stream. Every sink must see each context's words in order and
// unchanged. A resync (armed at a reset or a failure) accepts one forward jump,
// and words in order before it leave the resync armed. Egress may
// start at any LO frame start, because the demapper needs two FAS to lock.
class am_tb_scoreboard;
  localparam int SINKS = 3;
  localparam int EGRESS = 2;
  localparam int REPORT_LIMIT = 20;

  am_tb_lo_stream streams[CONTEXTS];
  int unsigned next_seq[SINKS][CONTEXTS];
  bit started[SINKS][CONTEXTS];
  bit resync[SINKS][CONTEXTS];
  bit expect_zero[SINKS][CONTEXTS];
  bit ais_allowed[CONTEXTS];
  longint unsigned words[SINKS][CONTEXTS];
  longint unsigned ais_words[SINKS][CONTEXTS];
  longint unsigned lost_words[SINKS][CONTEXTS];
  longint unsigned cm_sum[PORTS][CONTEXTS];
  longint unsigned cm_data[PORTS][CONTEXTS];
  int cm_min[PORTS][CONTEXTS];
  int cm_max[PORTS][CONTEXTS];
  longint unsigned skipped_frames[CONTEXTS];
  int unsigned unaligned_resumes[CONTEXTS];
  longint unsigned egress_first_cycle[CONTEXTS];
  longint unsigned egress_last_cycle[CONTEXTS];
  int unsigned errors;
  int unsigned data_errors;
  int unsigned order_errors;
  int unsigned fill_errors;

  function new();
    for (int c = 0; c < CONTEXTS; c++) begin
      streams[c] = null;
      ais_allowed[c] = 1;
      skipped_frames[c] = 0;
      unaligned_resumes[c] = 0;
      for (int p = 0; p < PORTS; p++) begin
        cm_sum[p][c]  = 0;
        cm_data[p][c] = 0;
        cm_min[p][c]  = 1 << 30;
        cm_max[p][c]  = -1;
      end
      for (int s = 0; s < SINKS; s++) begin
        next_seq[s][c] = 0;
        started[s][c] = 0;
        resync[s][c] = 0;
        expect_zero[s][c] = 0;
        words[s][c] = 0;
        ais_words[s][c] = 0;
        lost_words[s][c] = 0;
      end
    end
    errors = 0;
    data_errors = 0;
    order_errors = 0;
    fill_errors = 0;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= REPORT_LIMIT) $display("ERROR %0t: %s", $time, message);
  endfunction

  function string sink_name(int sink);
    return (sink == EGRESS) ? "egress" : $sformatf("line%0d", sink);
  endfunction

  function void add_stream(am_tb_lo_stream stream, bit from_zero);
    streams[stream.ctx] = stream;
    for (int s = 0; s < SINKS; s++) expect_zero[s][stream.ctx] = from_zero;
  endfunction

  function void resync_all();
    for (int c = 0; c < CONTEXTS; c++) begin
      for (int s = 0; s < SINKS; s++) begin
        if (started[s][c]) resync[s][c] = 1;
        expect_zero[s][c] = 0;
      end
    end
  endfunction

  function void resync_sink(int sink);
    for (int c = 0; c < CONTEXTS; c++) if (started[sink][c]) resync[sink][c] = 1;
  endfunction

  function void resync_context(int sink, int unsigned ctx);
    if (started[sink][ctx]) resync[sink][ctx] = 1;
  endfunction

  static function bit is_ais(logic [WORD_BITS-1:0] data);
    return data[WORD_BITS-1-LANE_BITS-:LANE_BITS] == '1;
  endfunction

  function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data, bit sof_known,
                           bit sof, longint unsigned now);
    logic [LANE_BITS-1:0] id_lane;
    logic [WORD_BITS-1:0] expected;
    int unsigned seq;
    string where;
    where = $sformatf("%s ctx %0d", sink_name(sink), ctx);
    if (ctx >= CONTEXTS || streams[ctx] == null) begin
      error($sformatf("%s: word for a context that carries no traffic", where));
      return;
    end
    if (sink == EGRESS) begin
      if (words[sink][ctx] == 0) egress_first_cycle[ctx] = now;
      egress_last_cycle[ctx] = now;
    end
    if (is_ais(data)) begin
      ais_words[sink][ctx]++;
      if (started[sink][ctx] && !resync[sink][ctx] && !ais_allowed[ctx]) begin
        error($sformatf(
              "%s: ODU-AIS word after data had started (next seq %0d)", where, next_seq[sink][ctx]
              ));
      end
      return;
    end
    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    seq = id_lane[55:24];
    if (id_lane[63:56] != 8'(8'h80 | ctx)) begin
      data_errors++;
      error($sformatf("%s: word with identity byte %02h (seq field %0d)", where, id_lane[63:56], seq
            ));
      return;
    end
    if (seq >= streams[ctx].next_seq) begin
      data_errors++;
      error($sformatf(
            "%s: seq %0d was never written (next written %0d)", where, seq, streams[ctx].next_seq));
      return;
    end
    if (!started[sink][ctx]) begin
      if (sink == EGRESS && expect_zero[sink][ctx] && seq % ODU_WORDS == 0) begin
        skipped_frames[ctx] += seq / ODU_WORDS;
      end else if (expect_zero[sink][ctx] && seq != 0) begin
        order_errors++;
        lost_words[sink][ctx] += seq;
        error($sformatf("%s: first word is seq %0d, words 0 to %0d lost", where, seq, seq - 1));
      end
      started[sink][ctx] = 1;
    end else if (resync[sink][ctx] && seq != next_seq[sink][ctx]) begin
      if (sink == EGRESS && seq % ODU_WORDS != 0) unaligned_resumes[ctx]++;
      if (seq < next_seq[sink][ctx]) begin
        order_errors++;
        error($sformatf(
              "%s: seq %0d repeated after resync (next %0d)", where, seq, next_seq[sink][ctx]));
      end
      resync[sink][ctx] = 0;
    end else if (seq != next_seq[sink][ctx]) begin
      order_errors++;
      if (seq > next_seq[sink][ctx]) lost_words[sink][ctx] += seq - next_seq[sink][ctx];
      error($sformatf("%s: seq %0d where %0d was due", where, seq, next_seq[sink][ctx]));
    end
    expected = streams[ctx].word(seq);
    if (data !== expected) begin
      data_errors++;
      error($sformatf(
            "%s seq %0d (word %0d of its frame): data %h, expected %h",
            where,
            seq,
            seq % ODU_WORDS,
            data,
            expected
            ));
    end
    if (sof_known && sof != ((seq % ODU_WORDS) == 0)) begin
      error($sformatf("%s seq %0d: frame start flag %0b", where, seq, sof));
    end
    next_seq[sink][ctx] = seq + 1;
    words[sink][ctx]++;
  endfunction

  // Cm in force for one multiframe and the data positions it gave
  function void cm_event(int port, int unsigned ctx, int cm, int data_positions);
    cm_sum[port][ctx] += cm;
    cm_data[port][ctx] += data_positions;
    if (cm < cm_min[port][ctx]) cm_min[port][ctx] = cm;
    if (cm > cm_max[port][ctx]) cm_max[port][ctx] = cm;
    if (data_positions != cm) begin
      error($sformatf(
            "line%0d ctx %0d: %0d data positions under Cm %0d", port, ctx, data_positions, cm));
    end
  endfunction
endclass
