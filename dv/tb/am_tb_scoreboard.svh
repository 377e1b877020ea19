// SCOREBOARD
// Sinks 0 and 1 are the transmitted lines as the monitors demap them, sink 2
// is the egress stream. Every sink must see each context's words in order and
// unchanged. A resync (armed at a reset or a failure) accepts one forward jump,
// and words in order before it leave the resync armed. Egress may
// start at any LO frame start, because the demapper needs two FAS to lock.
// A selector switch lets the switched context's egress jump once, within the
// bounds that the environment gives (see selector_moved).
class am_tb_scoreboard;
  localparam int SINKS = 3;
  localparam int EGRESS = 2;
  localparam int REPORT_LIMIT = 20;
  // Words read by the pacer before a flush that still leave in order
  localparam int unsigned SWITCH_OLD_WORDS = 24;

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
  int unsigned cm_count[PORTS][CONTEXTS];
  int cm_min[PORTS][CONTEXTS];
  int cm_max[PORTS][CONTEXTS];
  longint unsigned skipped_frames[CONTEXTS];
  int unsigned unaligned_resumes[CONTEXTS];
  longint unsigned egress_first_cycle[CONTEXTS];
  longint unsigned egress_last_cycle[CONTEXTS];
  int unsigned errors;
  int unsigned report_limit;
  int unsigned data_errors;
  int unsigned order_errors;
  int unsigned fill_errors;
  int unsigned ctx_errors[CONTEXTS];
  bit lenient[CONTEXTS];  // forward jumps and frame start flags only counted
  bit foreign_allowed[CONTEXTS];  // random words of a failing line before its failure is declared
  longint unsigned foreign_words[CONTEXTS];
  longint unsigned misrouted_words[CONTEXTS];
  int unsigned sof_errors[CONTEXTS];
  int unsigned jumps[CONTEXTS];
  bit after_foreign[SINKS][CONTEXTS];  // name the next good word

  // SELECTOR SWITCHES
  bit switch_expected[CONTEXTS];  // the test allows this selector to move
  bit switch_armed[CONTEXTS];
  int unsigned switch_ahead_limit[CONTEXTS];
  int unsigned switch_behind_limit[CONTEXTS];
  int unsigned switch_first_low[CONTEXTS];
  int unsigned switch_first_high[CONTEXTS];
  int unsigned switch_window[CONTEXTS];  // in-order words left before the arm lapses
  int unsigned switches[CONTEXTS];
  int unsigned switch_resumes[CONTEXTS];
  int unsigned switch_errors[CONTEXTS];
  int switch_step_min[CONTEXTS];
  int switch_step_max[CONTEXTS];

  // LO PM BIP-8, recomputed per sink
  logic [WORD_BITS-1:0] bip_sum[SINKS][CONTEXTS];
  bit bip_open[SINKS][CONTEXTS];
  int unsigned bip_next_seq[SINKS][CONTEXTS];
  bit [7:0] bip_last[SINKS][CONTEXTS];
  int bip_last_frame[SINKS][CONTEXTS];
  longint unsigned bip_checks[SINKS];
  longint unsigned bip_errors[SINKS];
  int unsigned bip_ctx_errors[CONTEXTS];

  // Message prefix of each sink and context, formatted once because check_word sees every word
  string where_name[SINKS][CONTEXTS];

  function new();
    for (int c = 0; c < CONTEXTS; c++) begin
      streams[c] = null;
      ais_allowed[c] = 1;
      skipped_frames[c] = 0;
      unaligned_resumes[c] = 0;
      ctx_errors[c] = 0;
      bip_ctx_errors[c] = 0;
      lenient[c] = 0;
      foreign_allowed[c] = 0;
      foreign_words[c] = 0;
      misrouted_words[c] = 0;
      sof_errors[c] = 0;
      jumps[c] = 0;
      switch_expected[c] = 0;
      switch_armed[c] = 0;
      switches[c] = 0;
      switch_resumes[c] = 0;
      switch_errors[c] = 0;
      switch_step_min[c] = 0;
      switch_step_max[c] = 0;
      for (int p = 0; p < PORTS; p++) begin
        cm_sum[p][c] = 0;
        cm_clear(p, c);
      end
      for (int s = 0; s < SINKS; s++) begin
        where_name[s][c] = $sformatf("%s ctx %0d", sink_name(s), c);
        next_seq[s][c] = 0;
        started[s][c] = 0;
        resync[s][c] = 0;
        expect_zero[s][c] = 0;
        words[s][c] = 0;
        ais_words[s][c] = 0;
        lost_words[s][c] = 0;
        bip_open[s][c] = 0;
        after_foreign[s][c] = 0;
        bip_next_seq[s][c] = 0;
        bip_last_frame[s][c] = -2;
      end
    end
    foreach (bip_checks[s]) begin
      bip_checks[s] = 0;
      bip_errors[s] = 0;
    end
    errors = 0;
    report_limit = REPORT_LIMIT;
    data_errors = 0;
    order_errors = 0;
    fill_errors = 0;
  endfunction

  function void error(string message);
    errors++;
    if (errors <= report_limit) $display("ERROR %0t: %s", $time, message);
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

  // The sink passed over words of the context without knowing where they were,
  // which matters only once its client has written some
  virtual function void blind_multiframe(int sink, int unsigned ctx);
    if (streams[ctx] == null || streams[ctx].next_seq == 0) return;
    expect_zero[sink][ctx] = 0;
    if (started[sink][ctx]) resync[sink][ctx] = 1;
  endfunction

  function void resync_context(int sink, int unsigned ctx);
    if (started[sink][ctx]) resync[sink][ctx] = 1;
  endfunction

  // A carrier model on a line put a sub-tributary back to waiting as ODU-AIS,
  // so the sub-tributary's LO frame is hunted afresh there
  virtual function void sub_restart(int sink, int unsigned ctx);
    resync_context(sink, ctx);
  endfunction

  // A carrier model on a line put a new carrier bank in force
  virtual function void carrier_took_bank(int sink, int unsigned carrier, bit bank);
  endfunction

  // The selector of the context moved. Its egress buffer is flushed and
  // refilled from the new port's next word, so egress may still carry old
  // words in order, then resumes once at a word no more than ahead words
  // past the one due or behind words before it. A context that had no
  // egress word yet starts at a word from first_low to first_high.
  function void selector_moved(int unsigned ctx, int unsigned ahead, int unsigned behind,
                               int unsigned first_low, int unsigned first_high);
    if (ctx >= CONTEXTS || streams[ctx] == null) return;
    if (!switch_expected[ctx]) begin
      switch_errors[ctx]++;
      error($sformatf("egress ctx %0d: the selector moved where nothing should move it", ctx));
    end
    switches[ctx]++;
    switch_armed[ctx] = 1;
    switch_ahead_limit[ctx] = ahead;
    switch_behind_limit[ctx] = behind;
    switch_first_low[ctx] = first_low;
    switch_first_high[ctx] = first_high;
    switch_window[ctx] = ahead + SWITCH_OLD_WORDS;
  endfunction

  // Checks the resume of a switched context. A context that is already
  // allowed forward jumps (after a failure of its old copy, a reset or a
  // table change) keeps that allowance, and only its repeat is bounded.
  function bit switch_step(int unsigned ctx, int unsigned seq, bit forward_free, string where);
    int step;
    if (!started[EGRESS][ctx]) begin
      if (seq >= switch_first_low[ctx] && seq <= switch_first_high[ctx]) return 1;
      switch_errors[ctx]++;
      error($sformatf(
            "%s: first word after a switch is seq %0d, the new port allows %0d to %0d",
            where,
            seq,
            switch_first_low[ctx],
            switch_first_high[ctx]
            ));
      return 0;
    end
    step = int'(seq) - int'(next_seq[EGRESS][ctx]);
    if ((step > int'(switch_ahead_limit[ctx]) && !forward_free) ||
        -step > int'(switch_behind_limit[ctx])) begin
      switch_errors[ctx]++;
      error($sformatf(
            "%s: seq %0d where %0d was due, a switch allows %0d ahead and %0d behind",
            where,
            seq,
            next_seq[EGRESS][ctx],
            switch_ahead_limit[ctx],
            switch_behind_limit[ctx]
            ));
      return 0;
    end
    if (switch_resumes[ctx] == 0 || step < switch_step_min[ctx]) switch_step_min[ctx] = step;
    if (switch_resumes[ctx] == 0 || step > switch_step_max[ctx]) switch_step_max[ctx] = step;
    return 1;
  endfunction

  // A word that another context wrote, as opposed to random line data. It is
  // never allowed, also where random words are.
  function bit misrouted(logic [WORD_BITS-1:0] data);
    logic [LANE_BITS-1:0] id_lane;
    int unsigned other;
    int unsigned seq;
    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    if (!id_lane[63]) return 0;
    other = int'(id_lane[62:56]);
    seq   = id_lane[55:24];
    if (other >= CONTEXTS || streams[other] == null || seq >= streams[other].next_seq) return 0;
    return data === streams[other].word(seq);
  endfunction

  static function bit is_ais(logic [WORD_BITS-1:0] data);
    return data[WORD_BITS-1-LANE_BITS-:LANE_BITS] == '1;
  endfunction

  virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                   bit sof_known, bit sof, longint unsigned now);
    logic [LANE_BITS-1:0] id_lane;
    logic [WORD_BITS-1:0] expected;
    int unsigned seq;
    string where;
    where = (ctx < CONTEXTS) ? where_name[sink][ctx] :
        $sformatf("%s ctx %0d", sink_name(sink), ctx);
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
      bip_open[sink][ctx] = 0;
      if (started[sink][ctx] && !resync[sink][ctx] && !ais_allowed[ctx]) begin
        error($sformatf(
              "%s: ODU-AIS word after data had started (next seq %0d)", where, next_seq[sink][ctx]
              ));
      end
      return;
    end
    id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    seq = id_lane[55:24];
    if (id_lane[63:56] != 8'(8'h80 | ctx) && misrouted(data)) begin
      data_errors++;
      ctx_errors[ctx]++;
      misrouted_words[ctx]++;
      error(
          $sformatf(
          "%s: word %0d of ctx %0d (next due %0d)", where, seq, id_lane[62:56], next_seq[sink][ctx]
          ));
      after_foreign[sink][ctx] = 1;
      return;
    end
    if (id_lane[63:56] != 8'(8'h80 | ctx) && foreign_allowed[ctx]) begin
      foreign_words[ctx]++;
      after_foreign[sink][ctx] = 1;
      return;
    end
    if (id_lane[63:56] != 8'(8'h80 | ctx)) begin
      data_errors++;
      ctx_errors[ctx]++;
      error($sformatf(
            "%s: word with identity byte %02h (seq field %0d, next due %0d): %h",
            where,
            id_lane[63:56],
            seq,
            next_seq[sink][ctx],
            data
            ));
      after_foreign[sink][ctx] = 1;
      return;
    end
    if (seq >= streams[ctx].next_seq && foreign_allowed[ctx]) begin
      foreign_words[ctx]++;
      after_foreign[sink][ctx] = 1;
      return;
    end
    if (seq >= streams[ctx].next_seq) begin
      data_errors++;
      ctx_errors[ctx]++;
      error($sformatf(
            "%s: seq %0d was never written (next written %0d)", where, seq, streams[ctx].next_seq));
      return;
    end
    if (sink == EGRESS && switch_armed[ctx] && (started[sink][ctx] || !lenient[ctx]) &&
        (!started[sink][ctx] || seq != next_seq[sink][ctx])) begin
      // The one resume that the switch allows
      if (!switch_step(ctx, seq, lenient[ctx] || resync[sink][ctx], where)) begin
        order_errors++;
        ctx_errors[ctx]++;
      end else if (started[sink][ctx]) begin
        jumps[ctx]++;
        if (seq % ODU_WORDS != 0) unaligned_resumes[ctx]++;
      end
      switch_armed[ctx] = 0;
      switch_resumes[ctx]++;
      started[sink][ctx] = 1;
      resync[sink][ctx]  = 0;
    end else if (!started[sink][ctx]) begin
      if (sink == EGRESS && expect_zero[sink][ctx] && seq % ODU_WORDS == 0) begin
        skipped_frames[ctx] += seq / ODU_WORDS;
      end else if (expect_zero[sink][ctx] && seq != 0) begin
        order_errors++;
        ctx_errors[ctx]++;
        lost_words[sink][ctx] += seq;
        error($sformatf("%s: first word is seq %0d, words 0 to %0d lost", where, seq, seq - 1));
      end
      started[sink][ctx] = 1;
    end else if ((resync[sink][ctx] || lenient[ctx]) && seq != next_seq[sink][ctx]) begin
      jumps[ctx]++;
      if (sink == EGRESS && seq % ODU_WORDS != 0) unaligned_resumes[ctx]++;
      if (seq < next_seq[sink][ctx]) begin
        order_errors++;
        ctx_errors[ctx]++;
        error($sformatf(
              "%s: seq %0d repeated after resync (next %0d)", where, seq, next_seq[sink][ctx]));
      end
      resync[sink][ctx] = 0;
    end else if (seq != next_seq[sink][ctx]) begin
      order_errors++;
      ctx_errors[ctx]++;
      if (seq > next_seq[sink][ctx]) lost_words[sink][ctx] += seq - next_seq[sink][ctx];
      error($sformatf("%s: seq %0d where %0d was due", where, seq, next_seq[sink][ctx]));
    end
    if (sink == EGRESS && switch_armed[ctx] && seq == next_seq[sink][ctx]) begin
      if (switch_window[ctx] > 0) switch_window[ctx]--;
      else switch_armed[ctx] = 0;
    end
    if (after_foreign[sink][ctx]) begin
      $display("NOTE %0t: %s: next good word is seq %0d", $time, where, seq);
      after_foreign[sink][ctx] = 0;
    end
    bip_word(sink, ctx, seq, data);
    expected = streams[ctx].word(seq);
    if (data !== expected) begin
      data_errors++;
      ctx_errors[ctx]++;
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
      sof_errors[ctx]++;
      if (lenient[ctx] && sof_errors[ctx] <= 3) begin
        $display("NOTE %0t: %s seq %0d: frame start flag %0b (counted)", $time, where, seq, sof);
      end
    end
    if (sof_known && sof != ((seq % ODU_WORDS) == 0) && !lenient[ctx]) begin
      error($sformatf("%s seq %0d: frame start flag %0b", where, seq, sof));
    end
    next_seq[sink][ctx] = seq + 1;
    words[sink][ctx]++;
  endfunction

  // The PM BIP-8 of frame N is rebuilt from the words seen, and compared with
  // the byte carried in frame N+1. A frame counts only when all its words
  // arrived in order.
  function void bip_word(int sink, int unsigned ctx, int unsigned seq, logic [WORD_BITS-1:0] data);
    int unsigned w;
    int frame;
    bit [7:0] carried;
    w = seq % ODU_WORDS;
    frame = int'(seq / ODU_WORDS);
    if (w == 0) begin
      bip_open[sink][ctx] = 1;
      bip_sum[sink][ctx]  = '0;
    end else if (seq != bip_next_seq[sink][ctx]) begin
      bip_open[sink][ctx] = 0;
    end
    bip_next_seq[sink][ctx] = seq + 1;
    if (w == ODU_ROW_WORD[2]) begin
      carried = data[WORD_BITS-1-LANE_BITS*int'(ROW_LANE[2])-:8];
      if (bip_last_frame[sink][ctx] == frame - 1) begin
        bip_checks[sink]++;
        if (carried != bip_last[sink][ctx]) begin
          bip_errors[sink]++;
          bip_ctx_errors[ctx]++;
          error($sformatf(
                "%s ctx %0d frame %0d: PM BIP-8 %02h carried, %02h recomputed",
                sink_name(
                    sink
                ),
                ctx,
                frame,
                carried,
                bip_last[sink][ctx]
                ));
        end
      end
    end
    if (bip_open[sink][ctx]) bip_sum[sink][ctx] ^= streams[ctx].bip_part(data, w);
    if (w == ODU_WORDS - 1 && bip_open[sink][ctx]) begin
      bip_last[sink][ctx] = am_tb_line_code::fold_bip(bip_sum[sink][ctx]);
      bip_last_frame[sink][ctx] = frame;
      bip_open[sink][ctx] = 0;
    end
  endfunction

  function void report_switches(string name);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (switches[c] == 0) continue;
      $display("RESULT %s_ctx%0d switches %0d resumes %0d step %0d to %0d errors %0d", name, c,
               switches[c], switch_resumes[c], switch_step_min[c], switch_step_max[c],
               switch_errors[c]);
    end
  endfunction

  function void cm_clear(int port, int unsigned ctx);
    cm_sum[port][ctx]   = 0;
    cm_data[port][ctx]  = 0;
    cm_count[port][ctx] = 0;
    cm_min[port][ctx]   = 1 << 30;
    cm_max[port][ctx]   = -1;
  endfunction

  // Cm in force for one multiframe and the data positions it gave
  virtual function void cm_event(int port, int unsigned ctx, int cm, int data_positions);
    cm_sum[port][ctx] += cm;
    cm_data[port][ctx] += data_positions;
    cm_count[port][ctx]++;
    if (cm < cm_min[port][ctx]) cm_min[port][ctx] = cm;
    if (cm > cm_max[port][ctx]) cm_max[port][ctx] = cm;
    if (data_positions != cm) begin
      error($sformatf(
            "line%0d ctx %0d: %0d data positions under Cm %0d", port, ctx, data_positions, cm));
    end
  endfunction
endclass
