package am_top_restart_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;
  import am_top_probe_tests::*;

  localparam bit [15:0] REG_GMX_CFG = 16'h0030;
  localparam bit [31:0] IDLE_CYCLES_MAX = 32'd65535;
  localparam int unsigned IRQ_INGRESS_OVERFLOW = 8;
  localparam int unsigned RESTART_SETTLE_FRAMES = 200;
  localparam int unsigned RESTART_RUN_FRAMES = 150;  // after both returned contexts delivered
  localparam int unsigned NOTE_LIMIT = 6;
  localparam int DIRECT = -1;  // path of a word that the line monitor demapped itself
  localparam int ALL_ONES = -1;  // egress record of an all-ones word
  localparam int FOREIGN = -2;  // egress record of a word that is not the context's own
  localparam int ALL_ZEROS = -3;  // egress record of an all-zero word
  localparam int unsigned JC_SETTLE_FRAMES = 50;  // a carrier multiframe and a margin

  // WORDS OF ONE WATCHED CONTEXT
  // A returning context (restart) is judged from its first data word on the
  // path of its new parent. One that restarts in place (a re-slot or a
  // change of its carrier) is judged on each line from the first data word
  // after its carrier has taken the new bank there, and its words before
  // that are only counted.
  class am_restart_track;
    int unsigned ctx;
    string name;
    bit restart;
    int parent;
    bit armed;
    longint unsigned armed_at;
    bit in_place;
    bit take_bank;  // the carrier bank that restarts it in place
    int unsigned flip_seq;  // words its client had written when the ODU4 flip was seen

    // LINES
    bit started[PORTS];
    int unsigned first[PORTS];
    int unsigned next[PORTS];
    int unsigned words[PORTS];
    int unsigned words_after_jump[PORTS];
    int unsigned jumps[PORTS];
    int unsigned lost[PORTS];
    int unsigned repeats[PORTS];
    int unsigned ones[PORTS];
    int unsigned ones_before[PORTS];
    int unsigned foreign[PORTS];
    int unsigned zeros[PORTS];
    int unsigned other_path[PORTS];
    int unsigned blind[PORTS];
    longint unsigned first_cycle[PORTS];
    longint unsigned last_cycle[PORTS];
    longint unsigned first_ones_cycle[PORTS];
    longint unsigned last_ones_cycle[PORTS];

    // LINES BEFORE AN IN-PLACE RESTART
    bit waiting[PORTS];
    int unsigned old_words[PORTS];
    int unsigned old_ones[PORTS];
    int unsigned old_other[PORTS];
    int unsigned old_last[PORTS];
    longint unsigned take_cycle[PORTS];

    // EGRESS, FROM THE ARMING ON
    int egress_seqs[$];
    bit egress_flags[$];
    longint unsigned egress_cycles[$];

    int unsigned notes;

    function new(int unsigned ctx, string name, bit restart, int parent);
      this.ctx = ctx;
      this.name = name;
      this.restart = restart;
      this.parent = parent;
      armed = 0;
      armed_at = 0;
      in_place = 0;
      take_bank = 0;
      flip_seq = 0;
      notes = 0;
      for (int p = 0; p < PORTS; p++) begin
        started[p] = 0;
        first[p] = 0;
        next[p] = 0;
        words[p] = 0;
        words_after_jump[p] = 0;
        jumps[p] = 0;
        lost[p] = 0;
        repeats[p] = 0;
        ones[p] = 0;
        ones_before[p] = 0;
        foreign[p] = 0;
        zeros[p] = 0;
        other_path[p] = 0;
        blind[p] = 0;
        first_cycle[p] = 0;
        last_cycle[p] = 0;
        first_ones_cycle[p] = 0;
        last_ones_cycle[p] = 0;
        waiting[p] = 0;
        old_words[p] = 0;
        old_ones[p] = 0;
        old_other[p] = 0;
        old_last[p] = 0;
        take_cycle[p] = 0;
      end
    endfunction

    // Restart in place once the carrier puts the bank in force on each line
    function void restart_on(bit b);
      in_place = 1;
      take_bank = b;
      for (int p = 0; p < PORTS; p++) waiting[p] = 1;
    endfunction

    function void carrier_took(int port, bit b, longint unsigned now);
      if (!armed || !in_place || !waiting[port] || b != take_bank) return;
      waiting[port] = 0;
      take_cycle[port] = now;
      note($sformatf("line%0d carrier %0d took bank %0d at cycle %0d after %0d old words (last seq %0d)",
                     port, parent, b, now, old_words[port], old_last[port]));
    endfunction

    function void note(string message);
      notes++;
      if (notes <= NOTE_LIMIT) $display("NOTE %0t: %s ctx %0d: %s", $time, name, ctx, message);
    endfunction

    function bit own(logic [WORD_BITS-1:0] data, output int unsigned seq);
      logic [LANE_BITS-1:0] id_lane;
      id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
      seq = id_lane[55:24];
      return id_lane[63:56] == 8'(8'h80 | ctx);
    endfunction

    function void line_word(int port, int path, logic [WORD_BITS-1:0] data, longint unsigned now);
      int unsigned seq;
      bit is_ones;
      bit mine;
      if (!armed) return;
      is_ones = am_tb_scoreboard::is_ais(data);
      mine = own(data, seq);

      // A returning context may still leave on its old path before the flip
      if (path != parent) begin
        if (!restart) begin
          other_path[port]++;
          note($sformatf("line%0d word on path %0d, its carrier is %0d", port, path, parent));
        end
        return;
      end
      if (waiting[port]) begin
        if (is_ones) old_ones[port]++;
        else if (!mine) old_other[port]++;
        else begin
          old_words[port]++;
          old_last[port] = seq;
        end
        return;
      end
      if (started[port]) last_cycle[port] = now;
      if (!started[port]) begin
        if (is_ones) begin
          ones_before[port]++;
          return;
        end
        if (!mine) begin
          foreign[port]++;
          if (data == '0) zeros[port]++;
          return;
        end
        started[port] = 1;
        first[port] = seq;
        next[port] = seq + 1;
        words[port] = 1;
        first_cycle[port] = now;
        last_cycle[port] = now;
        if (restart || in_place) begin
          note($sformatf("line%0d first data word is seq %0d (word %0d of its frame) at cycle %0d",
                         port, seq, seq % ODU_WORDS, now));
        end
        return;
      end
      if (is_ones) begin
        if (ones[port] == 0) first_ones_cycle[port] = now;
        ones[port]++;
        last_ones_cycle[port] = now;
        if (ones[port] <= 2) begin
          note($sformatf("line%0d all-ones word where seq %0d was due, cycle %0d", port, next[port],
                         now));
        end
        return;
      end
      if (data == '0) begin
        zeros[port]++;
        note($sformatf("line%0d all-zero word where seq %0d was due, cycle %0d", port, next[port],
                       now));
        return;
      end
      if (!mine) begin
        foreign[port]++;
        note($sformatf("line%0d foreign word where seq %0d was due", port, next[port]));
        return;
      end
      if (seq > next[port]) begin
        jumps[port]++;
        lost[port] += seq - next[port];
        words_after_jump[port] = 0;
        note($sformatf("line%0d seq %0d where %0d was due, cycle %0d", port, seq, next[port], now));
      end else if (seq < next[port]) begin
        repeats[port]++;
        note($sformatf("line%0d seq %0d where %0d was due, a repeat", port, seq, next[port]));
      end
      next[port] = seq + 1;
      words[port]++;
      words_after_jump[port]++;
    endfunction

    function void egress_word(logic [WORD_BITS-1:0] data, bit flag, longint unsigned now);
      int unsigned seq;
      if (!armed) return;
      if (am_tb_scoreboard::is_ais(data)) egress_seqs.push_back(ALL_ONES);
      else if (data == '0) egress_seqs.push_back(ALL_ZEROS);
      else if (own(data, seq)) egress_seqs.push_back(int'(seq));
      else egress_seqs.push_back(FOREIGN);
      egress_flags.push_back(flag);
      egress_cycles.push_back(now);
    endfunction

    function void lost_place(int port);
      if (!armed || !started[port]) return;
      if (blind[port] == 0) note($sformatf("line%0d the line model lost its place in the carrier", port));
      blind[port]++;
    endfunction
  endclass

  // SCOREBOARD THAT KNOWS THE PATH OF EACH LINE WORD
  // A context set quiet reaches neither the base rules nor a track, and its
  // words are only counted. The Cm of one watched carrier is kept per line
  // multiframe with the ODU4 bank of that multiframe.
  class am_restart_scoreboard extends am_tb_amp_scoreboard;
    am_restart_track track[CONTEXTS];
    int via_carrier[PORTS];
    bit quiet[CONTEXTS];
    longint unsigned quiet_words[SINKS][CONTEXTS];
    longint unsigned quiet_ones[SINKS][CONTEXTS];
    int cm_carrier;
    int cm_values[PORTS][$];
    bit cm_banks[PORTS][$];

    function new(am_tb_env env);
      super.new(env);
      cm_carrier = -1;
      foreach (track[c]) begin
        track[c] = null;
        quiet[c] = 0;
        for (int s = 0; s < SINKS; s++) begin
          quiet_words[s][c] = 0;
          quiet_ones[s][c] = 0;
        end
      end
      foreach (via_carrier[p]) via_carrier[p] = DIRECT;
    endfunction

    function am_restart_track follow(int unsigned c, string name, bit restart, int parent);
      track[c] = new(c, name, restart, parent);
      return track[c];
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      int outer;
      if (sink != EGRESS && ctx < CONTEXTS && demux[sink][ctx] != null) begin
        outer = via_carrier[sink];
        via_carrier[sink] = int'(ctx);
        super.check_word(sink, ctx, data, sof_known, sof, now);
        via_carrier[sink] = outer;
        return;
      end
      if (ctx < CONTEXTS && quiet[ctx]) begin
        quiet_words[sink][ctx]++;
        if (is_ais(data)) quiet_ones[sink][ctx]++;
        return;
      end
      if (ctx < CONTEXTS && track[ctx] != null) begin
        if (sink == EGRESS) track[ctx].egress_word(data, sof, now);
        else track[ctx].line_word(sink, via_carrier[sink], data, env.cycle_count);
      end
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction

    virtual function void blind_multiframe(int sink, int unsigned ctx);
      if (sink != EGRESS && ctx < CONTEXTS && track[ctx] != null && demux[sink][ctx] == null) begin
        track[ctx].lost_place(sink);
      end
      super.blind_multiframe(sink, ctx);
    endfunction

    virtual function void carrier_took_bank(int sink, int unsigned carrier, bit bank);
      foreach (track[c]) begin
        if (track[c] != null && track[c].parent == int'(carrier)) begin
          track[c].carrier_took(sink, bank, env.cycle_count);
        end
      end
    endfunction

    // The monitor reports a multiframe's Cm before it takes the next bank
    virtual function void cm_event(int port, int unsigned ctx, int cm, int data_positions);
      super.cm_event(port, ctx, cm, data_positions);
      if (int'(ctx) != cm_carrier) return;
      cm_values[port].push_back(cm);
      cm_banks[port].push_back(env.monitor[port].bank);
    endfunction
  endclass

  // SUB-TRIBUTARIES AFTER A FLUSH, A RETURN OR A CARRIER CHANGE
  // Three carriers run with GMX_CFG.AIS_IDLE_CYCLES at 65,535. The first
  // switch removes an ODU1 from the ODU3 carrier, re-slots another one there,
  // makes an ODU1 of the ODU2 carrier direct and turns the second ODU3 carrier
  // into an ODU2 on 8 of its slots, with its ODU1 on the same carrier slot
  // (below 4). The second switch brings both ODU1 back as sub-tributaries.
  // Every client sends through both switches, except that the removed one
  // stops once the first switch is done and starts again at the second
  // request.
  class am_sub_restart_test extends am_probe_test;
    am_restart_scoreboard sb;
    am_restart_track returning[$];
    am_restart_track flushed[$];
    bit [31:0] base[CONTEXTS][CTX_COUNTERS];
    bit [31:0] carrier_base[CTX_COUNTERS];
    bit [31:0] carrier_after[CTX_COUNTERS];

    function new(am_tb_env env);
      super.new(env);
      sb = new(env);
      sb.report_limit = 200;
      amp_sb = sb;
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
    endfunction

    // PLAN
    function am_amp_sub add_sub_on(am_amp_carrier carrier, am_odu_kind_e kind, int first, real ppm);
      am_amp_sub sub;
      sub = new();
      sub.carrier = carrier;
      sub.ppm = ppm;
      sub.untouched = 1;
      sub.present = 1;
      carrier.used[first] = 1;
      sub.carrier_slots.push_back(first);
      sub.entry = new();
      sub.entry.ctx = free_context();
      sub.entry.kind = kind;
      sub.entry.slots = sub.carrier_slots;
      sub.entry.port = 0;
      sub.entry.client = env.add_client(sub.entry.ctx, kind, ppm);
      jc.target[sub.entry.ctx] = am_tb_amp_geometry::target(kind, carrier.kind);
      subs.push_back(sub);
      $display("RESULT sub ctx %0d kind %s carrier %0d carrier_slots %p ppm %0.0f", sub.entry.ctx,
               kind.name(), carrier.ctx, sub.carrier_slots, ppm);
      return sub;
    endfunction

    function void release_carrier_slots(am_amp_sub sub);
      foreach (sub.carrier_slots[k]) sub.carrier.used[sub.carrier_slots[k]] = 0;
    endfunction

    function void remove_sub(am_amp_sub sub);
      release_carrier_slots(sub);
      sub.present = 0;
      $display("RESULT remove ctx %0d from carrier %0d slot %p", sub.entry.ctx, sub.carrier.ctx,
               sub.carrier_slots);
    endfunction

    function void return_sub(am_amp_sub sub);
      if (!pick_carrier_slots(sub.carrier, sub.entry.kind, sub.carrier_slots)) begin
        $fatal(1, "no free carrier slot for ctx %0d in ctx %0d", sub.entry.ctx, sub.carrier.ctx);
      end
      sub.entry.slots = sub.carrier_slots;
      sub.present = 1;
      $display("RESULT return ctx %0d to carrier %0d slot %p", sub.entry.ctx, sub.carrier.ctx,
               sub.carrier_slots);
    endfunction

    function void reslot_sub(am_amp_sub sub);
      int old_slots[$];
      old_slots = sub.carrier_slots;
      if (!pick_carrier_slots(sub.carrier, sub.entry.kind, sub.carrier_slots)) begin
        $fatal(1, "no free carrier slot to re-slot ctx %0d", sub.entry.ctx);
      end
      foreach (old_slots[k]) sub.carrier.used[old_slots[k]] = 0;
      sub.entry.slots = sub.carrier_slots;
      $display("RESULT reslot ctx %0d in carrier %0d from slot %p to %p", sub.entry.ctx,
               sub.carrier.ctx, old_slots, sub.carrier_slots);
    endfunction

    function am_top_context make_direct(am_amp_sub sub);
      am_top_context entry;
      int slots[$];
      free_slots(2, slots);
      foreach (slots[k]) used_slot[slots[k]] = 1;
      release_carrier_slots(sub);
      sub.present = 0;
      entry = new();
      entry.ctx = sub.entry.ctx;
      entry.kind = sub.entry.kind;
      entry.slots = slots;
      entry.port = 0;
      entry.client = sub.entry.client;
      entry.running_since = sub.entry.running_since;
      directs.push_back(entry);
      $display("RESULT direct ctx %0d from carrier %0d slot %p to ODU4 slots %p", entry.ctx,
               sub.carrier.ctx, sub.carrier_slots, slots);
      return entry;
    endfunction

    function void drop_direct(int c);
      for (int i = 0; i < directs.size(); i++) begin
        if (directs[i].ctx != c) continue;
        foreach (directs[i].slots[k]) used_slot[directs[i].slots[k]] = 0;
        directs.delete(i);
        return;
      end
    endfunction

    // The carrier keeps the first 8 of its ODU4 slots and its clients' entries
    function void make_odu2(am_amp_carrier carrier);
      int kept[$];
      foreach (carrier.slots[k]) begin
        if (k < 8) kept.push_back(carrier.slots[k]);
        else used_slot[carrier.slots[k]] = 0;
      end
      carrier.kind = ODU2;
      carrier.slots = kept;
      carrier.entry.kind = ODU2;
      carrier.entry.slots = kept;
      foreach (subs[i]) begin
        if (subs[i].carrier != carrier) continue;
        jc.target[subs[i].entry.ctx] = am_tb_amp_geometry::target(subs[i].entry.kind, ODU2);
      end
      $display("RESULT carrier ctx %0d becomes an ODU2 on slots %p", carrier.ctx, kept);
    endfunction

    // One table change with a hook at the request
    task change(string name, am_amp_sub start_sub);
      write_plan(!bank);
      if (start_sub != null) start(start_sub.entry);
      switch_to(!bank);
      note($sformatf("%s: TX_BANK %0d at cycle %0d", name, bank, env.cycle_count));
      foreach (flushed[i]) begin
        if (flushed[i].in_place && flushed[i].take_bank == bank && flushed[i].flip_seq == 0) begin
          flushed[i].flip_seq = env.ingress.accepted[flushed[i].ctx];
        end
      end
      for (int p = 0; p < PORTS; p++) wait_port_bank(p);
      wait_carriers(bank, 2'b11);
      note($sformatf("%s: every carrier in bank %0d at cycle %0d", name, bank, env.cycle_count));
      write_plan(!bank);
    endtask

    task arm(am_restart_track t);
      t.armed = 1;
      t.armed_at = env.cycle_count;
      read_context_counters(t.ctx, base[t.ctx]);
    endtask

    // CHECKS
    task judge_counters(am_restart_track t, bit overflow_free);
      bit [31:0] value[CTX_COUNTERS];
      int unsigned moved[CTX_COUNTERS];
      read_context_counters(t.ctx, value);
      for (int k = 0; k < CTX_COUNTERS; k++) moved[k] = value[k] - base[t.ctx][k];
      $display(
          "RESULT %s ctx%0d counters ingress_overflows %0d egress_overflows %0d jc_errors %0d egress_underflows %0d",
          t.name, t.ctx, moved[0], moved[1], moved[2], moved[3]);
      if (!overflow_free) return;
      verdict({t.name, "_overflows"}, moved[0] == 0 && moved[1] == 0, $sformatf(
              "ctx %0d counted %0d ingress and %0d egress overflows", t.ctx, moved[0], moved[1]));
    endtask

    function void line_figures(am_restart_track t, int p);
      if (t.in_place) begin
        $display(
            "RESULT %s ctx%0d line%0d before_restart words %0d last_seq %0d all_ones %0d other %0d, carrier took bank %0d at cycle %0d, written at the flip %0d",
            t.name, t.ctx, p, t.old_words[p], t.old_last[p], t.old_ones[p], t.old_other[p],
            t.take_bank, t.take_cycle[p], t.flip_seq);
      end
      $display(
          "RESULT %s ctx%0d line%0d first_seq %0d (word %0d) first_cycle %0d data_cycles %0d words %0d jumps %0d lost %0d repeats %0d all_ones %0d all_zeros %0d all_ones_before %0d foreign %0d other_path %0d lost_places %0d",
          t.name, t.ctx, p, t.first[p], t.first[p] % ODU_WORDS, t.first_cycle[p],
          t.last_cycle[p] - t.first_cycle[p], t.words[p], t.jumps[p], t.lost[p], t.repeats[p],
          t.ones[p], t.zeros[p], t.ones_before[p], t.foreign[p], t.other_path[p], t.blind[p]);
      if (t.ones[p] != 0) begin
        $display("RESULT %s ctx%0d line%0d all_ones from cycle %0d to %0d (armed at %0d)", t.name,
                 t.ctx, p, t.first_ones_cycle[p], t.last_ones_cycle[p], t.armed_at);
      end
    endfunction

    // From its first data word each line must carry a frame start and then
    // every word in order, with no all-ones word
    function void judge_restart_lines(am_restart_track t);
      for (int p = 0; p < PORTS; p++) begin
        bit ok;
        line_figures(t, p);
        ok = t.started[p] && t.first[p] % ODU_WORDS == 0 && t.words[p] >= ODU_WORDS &&
            t.jumps[p] == 0 && t.repeats[p] == 0 && t.ones[p] == 0 && t.zeros[p] == 0 &&
            t.foreign[p] == 0 && t.blind[p] == 0 && !t.waiting[p];
        verdict($sformatf("%s_line%0d", t.name, p), ok, $sformatf(
                "ctx %0d from seq %0d (word %0d of its frame): %0d words, %0d gaps (%0d lost), %0d repeats, %0d all-ones words, %0d all-zero words, %0d foreign, %0d lost places%s",
                t.ctx, t.first[p], t.first[p] % ODU_WORDS, t.words[p], t.jumps[p], t.lost[p],
                t.repeats[p], t.ones[p], t.zeros[p], t.foreign[p], t.blind[p],
                t.waiting[p] ? ", its carrier never took the new bank" : ""));
      end
    endfunction

    // Egress starts with the first word of line 0 and then carries every
    // word in order, each with its frame-start flag in place
    function void judge_restart_egress(am_restart_track t);
      int start;
      int unsigned expected;
      int unsigned words;
      int unsigned gaps;
      int unsigned behind;
      int unsigned ones;
      int unsigned zeros;
      int unsigned foreign;
      int unsigned flags;
      int unsigned before_data;
      int unsigned before_ones;
      bit ok;
      start = -1;
      before_data = 0;
      before_ones = 0;
      if (t.started[0]) begin
        foreach (t.egress_seqs[i]) begin
          if (t.egress_seqs[i] >= 0 && t.egress_seqs[i] >= int'(t.first[0])) begin
            start = i;
            break;
          end
          if (t.egress_seqs[i] == ALL_ONES) before_ones++;
          else before_data++;
        end
      end
      words = 0;
      gaps = 0;
      behind = 0;
      ones = 0;
      zeros = 0;
      foreign = 0;
      flags = 0;
      if (start >= 0) begin
        expected = t.egress_seqs[start];
        for (int i = start; i < t.egress_seqs.size(); i++) begin
          int seq;
          seq = t.egress_seqs[i];
          if (seq == ALL_ONES) begin
            ones++;
            if (ones <= 2) t.note($sformatf("egress all-ones word where seq %0d was due, cycle %0d",
                                            expected, t.egress_cycles[i]));
            continue;
          end
          if (seq == ALL_ZEROS) begin
            zeros++;
            if (zeros <= 2) t.note($sformatf("egress all-zero word where seq %0d was due, cycle %0d",
                                             expected, t.egress_cycles[i]));
            continue;
          end
          if (seq == FOREIGN) begin
            foreign++;
            continue;
          end
          if (seq > int'(expected)) gaps++;
          if (seq < int'(expected)) behind++;
          if (t.egress_flags[i] != (seq % ODU_WORDS == 0)) begin
            flags++;
            if (flags <= 2) t.note($sformatf("egress seq %0d (word %0d) with frame-start flag %0b",
                                             seq, seq % ODU_WORDS, t.egress_flags[i]));
          end
          expected = seq + 1;
          words++;
        end
      end
      $display(
          "RESULT %s ctx%0d egress before data %0d all_ones %0d, first_seq %0d at_cycle %0d words %0d gaps %0d behind %0d all_ones %0d all_zeros %0d foreign %0d misplaced_flags %0d",
          t.name, t.ctx, before_data, before_ones, (start >= 0) ? t.egress_seqs[start] : -1,
          (start >= 0) ? t.egress_cycles[start] : 0, words, gaps, behind, ones, zeros, foreign,
          flags);
      ok = start >= 0 && t.egress_seqs[start] == int'(t.first[0]) && words >= ODU_WORDS &&
          gaps == 0 && behind == 0 && ones == 0 && zeros == 0 && foreign == 0 && flags == 0;
      verdict({t.name, "_egress"}, ok, $sformatf(
              "ctx %0d egress from seq %0d (line 0 from %0d): %0d words, %0d gaps, %0d steps back, %0d all-ones words, %0d all-zero words, %0d foreign, %0d misplaced frame-start flags",
              t.ctx, (start >= 0) ? t.egress_seqs[start] : -1, t.first[0], words, gaps, behind,
              ones, zeros, foreign, flags));
    endfunction

    // Nothing that the client wrote up to the ODU4 flip may come back after
    // an in-place restart, because its ring is flushed at the flip and its
    // words are dropped from there until the carrier takes the new bank
    function void judge_flushed(am_restart_track t);
      for (int p = 0; p < PORTS; p++) begin
        verdict($sformatf("%s_line%0d_flushed", t.name, p), t.started[p] && t.first[p] >= t.flip_seq,
                $sformatf("ctx %0d restarts from seq %0d, %0d words written when the flip was seen",
                          t.ctx, t.first[p], t.flip_seq));
      end
    endfunction

    // Justification is judged from a carrier multiframe after the first data
    // word on line 0, because the model takes the fill as written minus
    // carried words, which holds only once data flows again
    task watch_jc(am_restart_track t);
      int frames;
      frames = 0;
      while (!t.started[0] && frames < int'(DELIVERY_LIMIT_FRAMES)) begin
        env.wait_frames(1);
        frames++;
      end
      if (!t.started[0]) return;
      env.wait_frames(JC_SETTLE_FRAMES);
      jc.clear(t.ctx);
      jc.checking[t.ctx] = 1;
      t.note($sformatf("JC judged from cycle %0d", env.cycle_count));
    endtask

    // JC against the fill rule
    function void judge_jc(am_restart_track t);
      int c;
      c = t.ctx;
      $display("RESULT %s ctx%0d jc checked %0d njo %0d pjo %0d nominal %0d mismatches %0d fill %0d..%0d",
               t.name, c, jc.checked[c], jc.njo[c], jc.pjo[c], jc.nominal[c], jc.mismatches[c],
               jc.fill_low[c], jc.fill_high[c]);
      verdict({t.name, "_jc"}, jc.checked[c] >= 4 && jc.mismatches[c] == 0, $sformatf(
              "ctx %0d: %0d of %0d JC outside the fill rule (target %0d)", c, jc.mismatches[c],
              jc.checked[c], jc.target[c]));
    endfunction

    task judge_carrier_cm(am_amp_carrier carrier);
      real nominal;
      int low;
      int high;
      nominal = real'(am_tb_line_code::cm_nominal(carrier.kind)) / 65536.0;
      low = int'($floor(nominal));
      high = int'($ceil(nominal));
      for (int p = 0; p < PORTS; p++) begin
        int c;
        c = carrier.ctx;
        verdict($sformatf("carrier%0d_line%0d_cm", c, p), env.scoreboard.cm_count[p][c] != 0 &&
                env.scoreboard.cm_min[p][c] >= low && env.scoreboard.cm_max[p][c] <= high,
                $sformatf("Cm from %0d to %0d over %0d multiframes (nominal %0.2f)",
                          env.scoreboard.cm_min[p][c], env.scoreboard.cm_max[p][c],
                          env.scoreboard.cm_count[p][c], nominal));
      end
    endtask

    // Cm of a carrier in every line multiframe from the first one of the new
    // bank on, against the nominal of its new kind
    function void judge_changed_cm(am_amp_carrier carrier, bit new_bank, int unsigned least);
      real nominal;
      int low;
      int high;
      nominal = real'(am_tb_line_code::cm_nominal(carrier.kind)) / 65536.0;
      low = int'($floor(nominal));
      high = int'($ceil(nominal));
      for (int p = 0; p < PORTS; p++) begin
        int unsigned earlier;
        int unsigned judged;
        int unsigned outside;
        int before_min;
        int before_max;
        int judged_min;
        int judged_max;
        bit flipped;
        earlier = 0;
        judged = 0;
        outside = 0;
        before_min = 1 << 30;
        before_max = -1;
        judged_min = 1 << 30;
        judged_max = -1;
        flipped = 0;
        for (int i = 0; i < sb.cm_values[p].size(); i++) begin
          int cm;
          cm = sb.cm_values[p][i];
          if (sb.cm_banks[p][i] == new_bank) flipped = 1;
          if (!flipped) begin
            earlier++;
            if (cm < before_min) before_min = cm;
            if (cm > before_max) before_max = cm;
            continue;
          end
          judged++;
          if (cm < judged_min) judged_min = cm;
          if (cm > judged_max) judged_max = cm;
          if (cm < low || cm > high) begin
            outside++;
            if (outside <= 3) note($sformatf("carrier %0d line%0d: Cm %0d in multiframe %0d of the new bank",
                                             carrier.ctx, p, cm, judged));
          end
        end
        $display(
            "RESULT carrier%0d_line%0d_cm old_bank multiframes %0d min %0d max %0d, new_bank multiframes %0d min %0d max %0d outside %0d (nominal %0.2f)",
            carrier.ctx, p, earlier, before_min, before_max, judged, judged_min, judged_max,
            outside, nominal);
        verdict($sformatf("carrier%0d_line%0d_new_cm", carrier.ctx, p),
                judged >= least && outside == 0, $sformatf(
                "%0d of %0d multiframes of the new bank outside Cm %0d to %0d (at least %0d judged)",
                outside, judged, low, high, least));
      end
    endfunction

    task run();
      am_amp_carrier odu3;
      am_amp_carrier odu2;
      am_amp_carrier changing;
      am_amp_sub removed;
      am_amp_sub reslotted;
      am_amp_sub detour;
      am_amp_sub riding;
      am_restart_track removed_track;
      am_restart_track detour_track;
      am_restart_track reslot_track;
      am_restart_track riding_track;
      am_top_context direct_entry;
      bit [31:0] value;
      int watched[$];
      int n;
      env.watchdog_cycles = longint'((RESTART_SETTLE_FRAMES + DELIVERY_LIMIT_FRAMES +
                                      RESTART_RUN_FRAMES + 1600) * OTU_BEATS / LINE_RATE);
      n = 0;

      // PLAN
      odu3 = add_carrier(ODU3);
      odu2 = add_carrier(ODU2);
      changing = add_carrier(ODU3);
      void'(add_sub(odu3, ODU2, pick_ppm(n++)));
      void'(add_sub(odu3, ODU1, pick_ppm(n++)));
      removed = add_sub(odu3, ODU1, pick_ppm(n++));
      reslotted = add_sub(odu3, ODU1, pick_ppm(n++));
      detour = add_sub(odu2, ODU1, pick_ppm(n++));
      void'(add_sub(odu2, ODU1, pick_ppm(n++)));
      riding = add_sub_on(changing, ODU1, $urandom_range(3), pick_ppm(n++));
      void'(add_direct(ODU1, 2, pick_ppm(n++), 0));
      void'(add_direct(ODU0, 1, pick_ppm(n++), 0));
      bring_up_amp(REG_ID, ID_VALUE);
      env.reg_write(REG_GMX_CFG, IDLE_CYCLES_MAX);
      env.reg_read(REG_GMX_CFG, value);
      $display("RESULT gmx_cfg %08h", value);
      env.wait_frames(RESTART_SETTLE_FRAMES);
      begin_measure();
      watch_untouched();

      // FIRST SWITCH
      removed_track = sb.follow(removed.entry.ctx, "returned_after_removal", 1, odu3.ctx);
      detour_track = sb.follow(detour.entry.ctx, "returned_after_direct", 1, odu2.ctx);
      reslot_track = sb.follow(reslotted.entry.ctx, "restarted_by_reslot", 0, odu3.ctx);
      riding_track = sb.follow(riding.entry.ctx, "restarted_by_carrier_kind", 0, changing.ctx);
      flushed.push_back(reslot_track);
      flushed.push_back(riding_track);
      returning.push_back(removed_track);
      returning.push_back(detour_track);
      foreach (returning[i]) touch_context(returning[i].ctx);
      foreach (flushed[i]) begin
        touch_context(flushed[i].ctx);
        flushed[i].restart_on(!bank);
        arm(flushed[i]);
      end
      sb.cm_carrier = changing.ctx;
      remove_sub(removed);
      reslot_sub(reslotted);
      direct_entry = make_direct(detour);
      make_odu2(changing);
      read_context_counters(changing.ctx, carrier_base);
      env.reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_INGRESS_OVERFLOW);

      // The switch that makes a context direct is not judged here, only its return
      sb.quiet[detour.entry.ctx] = 1;
      change("first_switch", null);
      removed.entry.client.running = 0;
      read_context_counters(changing.ctx, carrier_after);
      for (int k = 0; k < CTX_COUNTERS; k++) begin
        $display("RESULT changed_carrier ctx%0d counter %0d moved %0d", changing.ctx, k,
                 carrier_after[k] - carrier_base[k]);
      end
      counter_base[changing.ctx] = carrier_after;
      env.reg_read(REG_IRQ_STATUS, value);
      $display("RESULT irq_ingress_overflow_after_first_switch %0b", value[IRQ_INGRESS_OVERFLOW]);
      verdict("irq_ingress_overflow_first_switch", !value[IRQ_INGRESS_OVERFLOW],
              $sformatf("IRQ_STATUS %08h after the first switch", value));
      foreach (flushed[i]) begin
        automatic am_restart_track t = flushed[i];
        fork
          watch_jc(t);
        join_none
      end

      // SECOND SWITCH
      drop_direct(detour.entry.ctx);
      return_sub(removed);
      return_sub(detour);
      sb.quiet[detour.entry.ctx] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.resync_context(s, detour.entry.ctx);
      foreach (returning[i]) arm(returning[i]);
      $display("RESULT detour_ctx%0d words_while_direct line0 %0d line1 %0d egress %0d all_ones %0d %0d %0d",
               detour.entry.ctx, sb.quiet_words[0][detour.entry.ctx],
               sb.quiet_words[1][detour.entry.ctx],
               sb.quiet_words[am_tb_scoreboard::EGRESS][detour.entry.ctx],
               sb.quiet_ones[0][detour.entry.ctx], sb.quiet_ones[1][detour.entry.ctx],
               sb.quiet_ones[am_tb_scoreboard::EGRESS][detour.entry.ctx]);
      change("second_switch", removed);
      foreach (returning[i]) begin
        command(returning[i].ctx, 1);
        watched.push_back(returning[i].ctx);
      end
      wait_delivery(watched, "return");
      env.wait_frames(RESTART_RUN_FRAMES);

      // CHECKS
      foreach (returning[i]) begin
        judge_restart_lines(returning[i]);
        judge_restart_egress(returning[i]);
        judge_counters(returning[i], 1);
      end
      foreach (flushed[i]) begin
        judge_restart_lines(flushed[i]);
        judge_restart_egress(flushed[i]);
        judge_flushed(flushed[i]);
        judge_counters(flushed[i], 1);
        judge_jc(flushed[i]);
      end
      env.reg_read(REG_IRQ_STATUS, value);
      $display("RESULT irq_ingress_overflow_at_end %0b", value[IRQ_INGRESS_OVERFLOW]);
      verdict("irq_ingress_overflow_end", !value[IRQ_INGRESS_OVERFLOW],
              $sformatf("IRQ_STATUS %08h at the end", value));
      judge_carrier_cm(odu3);
      judge_carrier_cm(odu2);
      judge_changed_cm(changing, reslot_track.take_bank, 3);
      check_justification();
      $display("RESULT checks %0d failed %0d", checks, failures);
      finish_amp();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "sub_restart";
  endfunction

  task automatic run(am_tb_env env);
    am_sub_restart_test test;
    test = new(env);
    test.run();
  endtask
endpackage
