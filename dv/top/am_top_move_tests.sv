package am_top_move_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;
  import am_top_probe_tests::*;

  localparam int unsigned MOVE_SETTLE_FRAMES = 200;
  localparam int unsigned MOVE_RUN_FRAMES = 100;  // after every moved context has delivered again
  localparam int unsigned NOTE_LIMIT = 6;
  localparam int DIRECT = -1;  // parent of a direct context
  localparam int ALL_ONES = -1;  // egress record of an all-ones word
  localparam int FOREIGN = -2;  // egress record of a word that is not the context's own

  // WORDS OF ONE TOUCHED CONTEXT
  // Line words are told apart by the path that carried them: the carrier whose
  // demux model handed them over, or the line monitor for a direct context.
  // A context that restarts in place keeps its path, and its new role on a
  // line begins once its carrier has put the new bank in force there.
  class am_move_track;
    int unsigned ctx;
    string name;
    bit split;  // old and new roles travel on different paths
    int old_parent;
    int new_parent;
    bit in_place;
    bit take_bank;
    bit waiting[PORTS];
    int unsigned held[PORTS];  // words before the restart

    // NEW ROLE ON EACH LINE
    bit new_started[PORTS];
    int unsigned new_first[PORTS];
    int unsigned new_next[PORTS];
    int unsigned new_words[PORTS];
    int unsigned new_gaps[PORTS];
    int unsigned new_lost[PORTS];
    int unsigned new_repeats[PORTS];
    int unsigned new_ones[PORTS];
    int unsigned new_foreign[PORTS];

    // OLD ROLE ON EACH LINE, FROM THE TABLE WRITE ON
    int unsigned old_seqs0[$];
    int unsigned old_seqs1[$];
    int unsigned old_ones[PORTS];
    int unsigned old_foreign[PORTS];
    int unsigned other_role[PORTS];

    // EGRESS, FROM THE TABLE WRITE ON
    int egress_seqs[$];
    bit egress_flags[$];
    longint unsigned egress_cycles[$];

    int unsigned notes;

    function new(int unsigned ctx, string name, int old_parent, int new_parent);
      this.ctx = ctx;
      this.name = name;
      this.old_parent = old_parent;
      this.new_parent = new_parent;
      split = old_parent != new_parent;
      in_place = 0;
      take_bank = 0;
      notes = 0;
      for (int p = 0; p < PORTS; p++) begin
        waiting[p] = 0;
        held[p] = 0;
        new_started[p] = 0;
        new_first[p] = 0;
        new_next[p] = 0;
        new_words[p] = 0;
        new_gaps[p] = 0;
        new_lost[p] = 0;
        new_repeats[p] = 0;
        new_ones[p] = 0;
        new_foreign[p] = 0;
        old_ones[p] = 0;
        old_foreign[p] = 0;
        other_role[p] = 0;
      end
    endfunction

    function void note(string message);
      notes++;
      if (notes <= NOTE_LIMIT) $display("NOTE %0t: %s ctx %0d: %s", $time, name, ctx, message);
    endfunction

    function void restart_on(bit b);
      in_place = 1;
      take_bank = b;
      for (int p = 0; p < PORTS; p++) waiting[p] = 1;
    endfunction

    function void carrier_took(int port, int carrier, bit b);
      if (!in_place || !waiting[port] || carrier != new_parent || b != take_bank) return;
      waiting[port] = 0;
      note($sformatf("line%0d carrier %0d took bank %0d after %0d words", port, carrier, b,
                     held[port]));
    endfunction

    function bit own(logic [WORD_BITS-1:0] data, output int unsigned seq);
      logic [LANE_BITS-1:0] id_lane;
      id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
      seq = id_lane[55:24];
      return id_lane[63:56] == 8'(8'h80 | ctx);
    endfunction

    // Returns 0 for a word of the old role, which the base rules must not see
    // because the demux model hands over a carrier frame only when the next
    // one starts, long after the line monitor has passed newer words
    function bit line_word(int port, int path, logic [WORD_BITS-1:0] data);
      int unsigned seq;
      bit ones;
      bit mine;
      ones = am_tb_scoreboard::is_ais(data);
      mine = own(data, seq);
      if (!split && !in_place) return 1;
      if (in_place && waiting[port]) begin
        held[port]++;
        return 1;
      end
      if (split && path == old_parent) begin
        if (ones) old_ones[port]++;
        else if (!mine) old_foreign[port]++;
        else if (port == 0) old_seqs0.push_back(seq);
        else old_seqs1.push_back(seq);
        return 0;
      end
      if (path != new_parent) begin
        other_role[port]++;
        note($sformatf("line%0d word from carrier %0d, neither its old nor its new parent", port,
                       path));
        return 1;
      end
      if (!new_started[port]) begin
        if (ones || !mine) return 1;
        new_started[port] = 1;
        new_first[port] = seq;
        new_next[port] = seq + 1;
        new_words[port] = 1;
        note($sformatf("line%0d first word of the new role is seq %0d (word %0d of its frame)",
                       port, seq, seq % ODU_WORDS));
        return 1;
      end
      if (ones) begin
        new_ones[port]++;
        note($sformatf("line%0d all-ones word where seq %0d was due", port, new_next[port]));
        return 1;
      end
      if (!mine) begin
        new_foreign[port]++;
        return 1;
      end
      if (seq > new_next[port]) begin
        new_gaps[port]++;
        new_lost[port] += seq - new_next[port];
        note($sformatf("line%0d seq %0d where %0d was due", port, seq, new_next[port]));
      end else if (seq < new_next[port]) begin
        new_repeats[port]++;
        note($sformatf("line%0d seq %0d where %0d was due, a repeat", port, seq, new_next[port]));
      end
      new_next[port] = seq + 1;
      new_words[port]++;
      return 1;
    endfunction

    function void egress_word(logic [WORD_BITS-1:0] data, bit flag, longint unsigned now);
      int unsigned seq;
      if (am_tb_scoreboard::is_ais(data)) egress_seqs.push_back(ALL_ONES);
      else if (own(data, seq)) egress_seqs.push_back(int'(seq));
      else egress_seqs.push_back(FOREIGN);
      egress_flags.push_back(flag);
      egress_cycles.push_back(now);
    endfunction

    // Old-role words on the line at or past the first word of the new role
    function int unsigned overlap(int port);
      int unsigned count;
      count = 0;
      if (!new_started[port]) return 0;
      if (port == 0) foreach (old_seqs0[i]) if (old_seqs0[i] >= new_first[port]) count++;
      if (port == 1) foreach (old_seqs1[i]) if (old_seqs1[i] >= new_first[port]) count++;
      return count;
    endfunction

    function bit carried_by_old_role(int unsigned seq);
      foreach (old_seqs0[i]) if (old_seqs0[i] == seq) return 1;
      return 0;
    endfunction
  endclass

  // SCOREBOARD THAT KNOWS THE PATH OF EACH LINE WORD
  class am_move_scoreboard extends am_tb_amp_scoreboard;
    am_move_track track[CONTEXTS];
    int via_carrier[PORTS];  // carrier whose demux model is handing over words

    function new(am_tb_env env);
      super.new(env);
      foreach (track[c]) track[c] = null;
      foreach (via_carrier[p]) via_carrier[p] = DIRECT;
    endfunction

    function am_move_track follow(int unsigned c, string name, int old_parent, int new_parent);
      track[c] = new(c, name, old_parent, new_parent);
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
      if (ctx < CONTEXTS && track[ctx] != null) begin
        if (sink == EGRESS) track[ctx].egress_word(data, sof, now);
        else if (!track[ctx].line_word(sink, via_carrier[sink], data)) return;
      end
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction

    virtual function void carrier_took_bank(int sink, int unsigned carrier, bit bank);
      foreach (track[c]) if (track[c] != null) track[c].carrier_took(sink, int'(carrier), bank);
    endfunction
  endclass

  // SUB-TRIBUTARIES THAT LEAVE THEIR CARRIER
  // One switch, written to the idle bank, makes an ODU1 of the ODU3 carrier
  // and one of the ODU2 carrier direct ODU1s on free ODU4 slots, moves an ODU1
  // from each carrier to the other and re-slots an ODU1 inside the ODU3. Every
  // client keeps sending through the switch. On the selected port a moved
  // context may lose the words around the flip, and from the first word that
  // its new role carries it must deliver every word in order, with no
  // all-ones word and no word of its old role. The re-slot restarts in place
  // under the same rules, from a frame start, and the untouched contexts are
  // the controls.
  class am_sub_move_test extends am_probe_test;
    am_move_scoreboard sb;
    am_move_track moved[$];
    am_move_track reslotted;

    function new(am_tb_env env);
      super.new(env);
      sb = new(env);
      sb.report_limit = 200;
      amp_sb = sb;
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
    endfunction

    // PLAN CHANGES
    // Old carrier slots are given back only after every new slot is picked,
    // so no moved context lands on a slot that another one leaves.
    function am_top_context make_direct(am_amp_sub sub, ref int release_slots[$],
                                        ref am_amp_carrier release_carriers[$]);
      am_top_context entry;
      int slots[$];
      free_slots(2, slots);
      foreach (slots[k]) used_slot[slots[k]] = 1;
      foreach (sub.carrier_slots[k]) begin
        release_slots.push_back(sub.carrier_slots[k]);
        release_carriers.push_back(sub.carrier);
      end
      sub.present = 0;
      entry = new();
      entry.ctx = sub.entry.ctx;
      entry.kind = ODU1;
      entry.slots = slots;
      entry.port = 0;
      entry.client = sub.entry.client;
      entry.running_since = sub.entry.running_since;
      directs.push_back(entry);
      $display("RESULT move ctx %0d from carrier %0d slot %p to direct slots %p", entry.ctx,
               sub.carrier.ctx, sub.carrier_slots, slots);
      return entry;
    endfunction

    function void move_to(am_amp_sub sub, am_amp_carrier target, ref int release_slots[$],
                          ref am_amp_carrier release_carriers[$]);
      int old_slots[$];
      am_amp_carrier source;
      source = sub.carrier;
      old_slots = sub.carrier_slots;
      if (!pick_carrier_slots(target, sub.entry.kind, sub.carrier_slots)) begin
        $fatal(1, "no free carrier slot in ctx %0d for ctx %0d", target.ctx, sub.entry.ctx);
      end
      foreach (old_slots[k]) begin
        release_slots.push_back(old_slots[k]);
        release_carriers.push_back(source);
      end
      sub.carrier = target;
      sub.entry.slots = sub.carrier_slots;
      jc.target[sub.entry.ctx] = am_tb_amp_geometry::target(sub.entry.kind, target.kind);
      $display("RESULT move ctx %0d from carrier %0d slot %p to carrier %0d slot %p",
               sub.entry.ctx, source.ctx, old_slots, target.ctx, sub.carrier_slots);
    endfunction

    function void reslot(am_amp_sub sub, ref int release_slots[$],
                         ref am_amp_carrier release_carriers[$]);
      int old_slots[$];
      old_slots = sub.carrier_slots;
      if (!pick_carrier_slots(sub.carrier, sub.entry.kind, sub.carrier_slots)) begin
        $fatal(1, "no free carrier slot to re-slot ctx %0d", sub.entry.ctx);
      end
      foreach (old_slots[k]) begin
        release_slots.push_back(old_slots[k]);
        release_carriers.push_back(sub.carrier);
      end
      sub.entry.slots = sub.carrier_slots;
      $display("RESULT reslot ctx %0d in carrier %0d from slot %p to %p", sub.entry.ctx,
               sub.carrier.ctx, old_slots, sub.carrier_slots);
    endfunction

    // EGRESS OF A MOVED CONTEXT
    // The first egress word at or past the first word that its new role
    // carried on line 0 starts the check, and from there every word must be
    // the next one.
    function void judge_egress(am_move_track t);
      int start;
      int unsigned expected;
      int unsigned words;
      int unsigned gaps;
      int unsigned lost;
      int unsigned behind;
      int unsigned ones;
      int unsigned foreign;
      int unsigned old_words;
      int unsigned flags;
      int unsigned before_data;
      int unsigned before_ones;
      int unsigned before_foreign;
      string detail;
      bit ok;
      start = -1;
      before_data = 0;
      before_ones = 0;
      before_foreign = 0;
      if (t.new_started[0]) begin
        foreach (t.egress_seqs[i]) begin
          if (t.egress_seqs[i] >= 0 && t.egress_seqs[i] >= int'(t.new_first[0])) begin
            start = i;
            break;
          end
          if (t.egress_seqs[i] == ALL_ONES) before_ones++;
          else if (t.egress_seqs[i] == FOREIGN) before_foreign++;
          else before_data++;
        end
      end
      words = 0;
      gaps = 0;
      lost = 0;
      behind = 0;
      ones = 0;
      foreign = 0;
      old_words = 0;
      flags = 0;
      if (start >= 0) begin
        expected = t.egress_seqs[start];
        for (int i = start; i < t.egress_seqs.size(); i++) begin
          int seq;
          seq = t.egress_seqs[i];
          if (seq == ALL_ONES) begin
            ones++;
            if (ones <= 3) t.note($sformatf("egress all-ones word where seq %0d was due", expected));
            continue;
          end
          if (seq == FOREIGN) begin
            foreign++;
            continue;
          end
          if (t.egress_flags[i] != (seq % ODU_WORDS == 0)) begin
            flags++;
            if (flags <= 2) t.note($sformatf("egress seq %0d (word %0d) with frame-start flag %0b",
                                             seq, seq % ODU_WORDS, t.egress_flags[i]));
          end
          if (t.carried_by_old_role(seq)) begin
            old_words++;
            if (old_words <= 3) t.note($sformatf("egress seq %0d came by the old role", seq));
          end
          if (seq > int'(expected)) begin
            gaps++;
            lost += seq - expected;
            if (gaps <= 3) t.note($sformatf("egress seq %0d where %0d was due", seq, expected));
          end else if (seq < int'(expected)) begin
            behind++;
            if (behind <= 3) t.note($sformatf("egress seq %0d where %0d was due", seq, expected));
          end
          expected = seq + 1;
          words++;
        end
      end
      $display(
          "RESULT %s ctx%0d egress before_new_role data %0d all_ones %0d foreign %0d first_seq %0d at_cycle %0d words %0d gaps %0d lost %0d behind %0d all_ones %0d old_role %0d foreign %0d misplaced_flags %0d",
          t.name, t.ctx, before_data, before_ones, before_foreign,
          (start >= 0) ? t.egress_seqs[start] : -1, (start >= 0) ? t.egress_cycles[start] : 0,
          words, gaps, lost, behind, ones, old_words, foreign, flags);

      // Only the restart in place is held to its frame-start flags
      ok = start >= 0 && words >= ODU_WORDS && gaps == 0 && behind == 0 && ones == 0 &&
          foreign == 0 && old_words == 0 && (!t.in_place || flags == 0);
      detail = $sformatf(
          "ctx %0d egress from seq %0d: %0d words, %0d gaps (%0d words lost), %0d steps back, %0d all-ones words, %0d words of the old role, %0d foreign words, %0d misplaced frame-start flags",
          t.ctx, (start >= 0) ? t.egress_seqs[start] : -1, words, gaps, lost, behind, ones,
          old_words, foreign, flags);
      verdict({t.name, "_egress"}, ok, detail);
    endfunction

    function void judge_lines(am_move_track t);
      for (int p = 0; p < PORTS; p++) begin
        int unsigned overlap;
        int unsigned old_words;
        bit ok;
        overlap = t.overlap(p);
        old_words = (p == 0) ? t.old_seqs0.size() : t.old_seqs1.size();
        $display(
            "RESULT %s ctx%0d line%0d new_role first_seq %0d words %0d gaps %0d lost %0d repeats %0d all_ones %0d foreign %0d old_role words %0d all_ones %0d foreign %0d past_new_first %0d other_paths %0d",
            t.name, t.ctx, p, t.new_first[p], t.new_words[p], t.new_gaps[p], t.new_lost[p],
            t.new_repeats[p], t.new_ones[p], t.new_foreign[p], old_words, t.old_ones[p],
            t.old_foreign[p], overlap, t.other_role[p]);
        if (t.in_place) begin
          $display("RESULT %s ctx%0d line%0d words_before_restart %0d carrier_took_bank %0b", t.name,
                   t.ctx, p, t.held[p], !t.waiting[p]);
        end
        ok = t.new_started[p] && t.new_words[p] >= ODU_WORDS && t.new_gaps[p] == 0 &&
            t.new_repeats[p] == 0 && t.new_ones[p] == 0 && t.new_foreign[p] == 0 &&
            t.old_foreign[p] == 0 && overlap == 0 && t.other_role[p] == 0;

        // A restart in place begins at a frame start, as a new sub-tributary does
        if (t.in_place) ok &= !t.waiting[p] && t.new_first[p] % ODU_WORDS == 0;
        verdict($sformatf("%s_line%0d", t.name, p), ok, $sformatf(
                "ctx %0d new role from seq %0d: %0d words, %0d gaps (%0d lost), %0d repeats, %0d all-ones words, %0d foreign; old role carried %0d words at or past that seq",
                t.ctx, t.new_first[p], t.new_words[p], t.new_gaps[p], t.new_lost[p],
                t.new_repeats[p], t.new_ones[p], t.new_foreign[p], overlap));
      end
    endfunction

    function void judge_untouched();
      int unsigned count;
      int unsigned byte_errors;
      int unsigned bip_errors;
      count = 0;
      byte_errors = 0;
      bip_errors = 0;
      foreach (subs[i]) begin
        if (!subs[i].present || !subs[i].untouched) continue;
        count++;
        byte_errors += env.scoreboard.ctx_errors[subs[i].entry.ctx];
        bip_errors += env.scoreboard.bip_ctx_errors[subs[i].entry.ctx];
      end
      foreach (directs[i]) begin
        if (!untouched_direct[directs[i].ctx]) continue;
        count++;
        byte_errors += env.scoreboard.ctx_errors[directs[i].ctx];
        bip_errors += env.scoreboard.bip_ctx_errors[directs[i].ctx];
      end
      verdict("untouched", count > 0 && byte_errors == 0 && bip_errors == 0,
              $sformatf("%0d contexts, %0d byte errors, %0d BIP-8 errors", count, byte_errors,
                        bip_errors));
    endfunction

    task run();
      am_amp_carrier big;
      am_amp_carrier compact;
      am_amp_sub big_subs[$];
      am_amp_sub compact_subs[$];
      int release_slots[$];
      am_amp_carrier release_carriers[$];
      int watched[$];
      am_top_context entry;
      int n;
      env.watchdog_cycles = longint'((MOVE_SETTLE_FRAMES + DELIVERY_LIMIT_FRAMES + MOVE_RUN_FRAMES +
                                      900) * OTU_BEATS / LINE_RATE);
      n = 0;

      // PLAN
      big = add_carrier(ODU3);
      compact = add_carrier(ODU2);
      void'(add_sub(big, ODU2, pick_ppm(n++)));
      repeat (6) big_subs.push_back(add_sub(big, ODU1, pick_ppm(n++)));
      repeat (3) compact_subs.push_back(add_sub(compact, ODU1, pick_ppm(n++)));
      void'(add_direct(ODU2, 8, pick_ppm(n++), 0));
      void'(add_direct(ODU1, 2, pick_ppm(n++), 0));
      repeat (2) void'(add_direct(ODU0, 1, pick_ppm(n++), 0));
      bring_up_amp(REG_AMP_STATUS, 32'h0);
      env.wait_frames(MOVE_SETTLE_FRAMES);
      begin_measure();
      watch_untouched();
      expect_entries(2, "settled");

      // ONE SWITCH
      // big_subs 0 and 1 and compact_subs 0 and 1 move, big_subs 2 is
      // re-slotted, and the rest stay untouched
      entry = make_direct(big_subs[0], release_slots, release_carriers);
      moved.push_back(sb.follow(entry.ctx, "odu3_to_direct", big.ctx, DIRECT));
      entry = make_direct(compact_subs[0], release_slots, release_carriers);
      moved.push_back(sb.follow(entry.ctx, "odu2_to_direct", compact.ctx, DIRECT));
      move_to(compact_subs[1], big, release_slots, release_carriers);
      moved.push_back(sb.follow(compact_subs[1].entry.ctx, "odu2_to_odu3", compact.ctx, big.ctx));
      move_to(big_subs[1], compact, release_slots, release_carriers);
      moved.push_back(sb.follow(big_subs[1].entry.ctx, "odu3_to_odu2", big.ctx, compact.ctx));
      reslot(big_subs[2], release_slots, release_carriers);
      reslotted = sb.follow(big_subs[2].entry.ctx, "reslot_in_odu3", big.ctx, big.ctx);
      reslotted.restart_on(!bank);
      foreach (release_slots[i]) release_carriers[i].used[release_slots[i]] = 0;
      foreach (moved[i]) touch_context(moved[i].ctx);
      touch_context(reslotted.ctx);
      change_tables(2'b11);
      $display("RESULT switch tx_bank_seen_at_cycle %0d carriers_in_force_at_cycle %0d", switched_at,
               env.cycle_count);
      expect_entries(2, "switched");
      foreach (moved[i]) watched.push_back(moved[i].ctx);
      watched.push_back(reslotted.ctx);
      wait_delivery(watched, "move");
      env.wait_frames(MOVE_RUN_FRAMES);

      // CHECKS
      foreach (moved[i]) begin
        judge_lines(moved[i]);
        judge_egress(moved[i]);
      end
      judge_lines(reslotted);
      judge_egress(reslotted);
      judge_untouched();
      $display("RESULT checks %0d failed %0d", checks, failures);
      finish_amp();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "sub_move";
  endfunction

  task automatic run(am_tb_env env);
    am_sub_move_test test;
    test = new(env);
    test.run();
  endtask
endpackage
