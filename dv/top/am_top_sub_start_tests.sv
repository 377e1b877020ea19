package am_top_sub_start_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;

  localparam int unsigned IRQ_INGRESS_OVERFLOW = 8;
  localparam real CLIENT_PPM = 50.0;
  localparam int unsigned RUN_CYCLES = 220_000;  // from the switch request
  localparam int unsigned POLL_CYCLES = 2_000;
  localparam int unsigned NOTE_LIMIT = 4;

  // LINE CHECK OF ONE SUB-TRIBUTARY
  // From its first data word on each line, which must be a frame start, the
  // sub-tributary must carry every word in order, with no all-ones word in
  // between. The base rules stay lenient for it, so these counts are the check.
  class am_sub_start_scoreboard extends am_tb_amp_scoreboard;
    int watched;
    int unsigned carrier;
    bit line_started[PORTS];
    int unsigned first_seq[PORTS];
    longint signed first_cycle[PORTS];
    int unsigned line_next[PORTS];
    int unsigned ones_words[PORTS];
    int unsigned gaps[PORTS];
    int unsigned lost[PORTS];
    int unsigned repeats[PORTS];
    int unsigned foreign[PORTS];
    int unsigned blind_after[PORTS];
    int unsigned notes[PORTS];

    function new(am_tb_env env);
      super.new(env);
      watched = -1;
      carrier = 0;
      clear_line();
    endfunction

    function void clear_line();
      for (int p = 0; p < PORTS; p++) begin
        line_started[p] = 0;
        first_seq[p] = 0;
        first_cycle[p] = 0;
        line_next[p] = 0;
        ones_words[p] = 0;
        gaps[p] = 0;
        lost[p] = 0;
        repeats[p] = 0;
        foreign[p] = 0;
        blind_after[p] = 0;
        notes[p] = 0;
      end
    endfunction

    function void watch(int unsigned ctx, int unsigned carrier_ctx);
      watched = int'(ctx);
      carrier = carrier_ctx;
      clear_line();
    endfunction

    // Transmit cycle of the carrier frame that the demux is taking apart
    function longint signed frame_cycle(int port);
      if (demux[port][carrier] == null) return 0;
      return demux[port][carrier].start_cycle;
    endfunction

    // The first gap is always shown, because it names the recenter
    function void line_note(int port, string message, bit always_show = 0);
      notes[port]++;
      if (notes[port] <= NOTE_LIMIT || always_show) begin
        $display("NOTE %0t: line%0d ctx %0d (carrier frame sent at cycle %0d): %s", $time, port,
                 watched, frame_cycle(port), message);
      end
    endfunction

    function void line_word(int port, logic [WORD_BITS-1:0] data);
      logic [LANE_BITS-1:0] id_lane;
      int unsigned seq;
      id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
      seq = id_lane[55:24];
      if (!line_started[port]) begin
        if (is_ais(data)) return;
        line_started[port] = 1;
        first_seq[port] = seq;
        first_cycle[port] = frame_cycle(port);
        line_next[port] = seq + 1;
        $display("NOTE %0t: line%0d ctx %0d: first data word is seq %0d (carrier frame sent at cycle %0d)",
                 $time, port, watched, seq, first_cycle[port]);
        if (seq % ODU_WORDS != 0) line_note(port, "the first data word is not a frame start");
        return;
      end
      if (is_ais(data)) begin
        ones_words[port]++;
        line_note(port, $sformatf("all-ones word where seq %0d was due", line_next[port]));
        return;
      end
      if (id_lane[63:56] != 8'(8'h80 | watched)) begin
        foreign[port]++;
        line_note(port, $sformatf("word with identity byte %02h where seq %0d was due",
                                  id_lane[63:56], line_next[port]));
        return;
      end
      if (seq > line_next[port]) begin
        gaps[port]++;
        lost[port] += seq - line_next[port];
        line_note(port, $sformatf("seq %0d where %0d was due, %0d words lost", seq, line_next[port],
                                  seq - line_next[port]), gaps[port] == 1);
      end else if (seq < line_next[port]) begin
        repeats[port]++;
        line_note(port, $sformatf("seq %0d where %0d was due, a repeat", seq, line_next[port]));
      end
      line_next[port] = seq + 1;
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      if (sink != EGRESS && int'(ctx) == watched) line_word(sink, data);
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction

    // On a clean loopback the demux model loses a sub-tributary's place only
    // where the carrier frame, multiframe or JC is wrong on the line
    virtual function void blind_multiframe(int sink, int unsigned ctx);
      if (sink != EGRESS && int'(ctx) == watched && line_started[sink]) begin
        if (blind_after[sink] == 0) line_note(sink, "the line model lost its place in the carrier");
        blind_after[sink]++;
      end
      super.blind_multiframe(sink, ctx);
    endfunction
  endclass

  // SUB-TRIBUTARY WHOSE CLIENT STARTS WITH THE TABLE SWITCH
  // From reset each case writes a carrier and one sub-tributary into bank 1
  // and requests the switch while the sub-tributary's client starts at
  // +50 ppm. The sub-tributary must never overflow its ingress buffer, and
  // from its first data frame on both lines must carry every word.
  class am_sub_start_test extends am_amp_test;
    am_sub_start_scoreboard sb;
    bit first_case;

    function new(am_tb_env env);
      super.new(env);
      sb = new(env);
      sb.report_limit = 200;
      amp_sb = sb;
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
      env.sink.stall_percent = 2;
      env.sink.burst_percent_x10 = 0;
      first_case = 1;
    endfunction

    function am_amp_sub add_sub_at(am_amp_carrier carrier, am_odu_kind_e kind, int first);
      am_amp_sub sub;
      sub = new();
      sub.carrier = carrier;
      sub.ppm = CLIENT_PPM;
      sub.untouched = 1;
      sub.present = 1;
      for (int s = first; s < first + ((kind == ODU2) ? 4 : 1); s++) begin
        carrier.used[s] = 1;
        sub.carrier_slots.push_back(s);
      end
      sub.entry = new();
      sub.entry.ctx = free_context();
      sub.entry.kind = kind;
      sub.entry.slots = sub.carrier_slots;
      sub.entry.port = 0;
      sub.entry.client = env.add_client(sub.entry.ctx, kind, CLIENT_PPM);
      subs.push_back(sub);
      $display("RESULT sub ctx %0d kind %s carrier %0d carrier_slots %p ppm %0.0f", sub.entry.ctx,
               kind.name(), carrier.ctx, sub.carrier_slots, CLIENT_PPM);
      return sub;
    endfunction

    function int pick_first(am_odu_kind_e kind, am_odu_kind_e carrier_kind);
      if (kind == ODU2) return 4 * $urandom_range(3);
      return $urandom_range(am_tb_amp_geometry::slots_of(carrier_kind) - 1);
    endfunction

    task run_case(string name, am_odu_kind_e kind, am_odu_kind_e carrier_kind);
      am_amp_carrier carrier;
      am_amp_sub sub;
      bit [31:0] control;
      bit [31:0] events;
      bit [31:0] counters[CTX_COUNTERS];
      longint unsigned switch_cycle;
      longint unsigned overflow_cycle;
      int unsigned c;
      int unsigned written;
      int unsigned line_words;
      string line_detail;
      bit line_ok;

      // RESET AND LOCK ON THE EMPTY BANK
      note($sformatf("case %s", name));
      carriers.delete();
      subs.delete();
      directs.delete();
      foreach (used_slot[s]) used_slot[s] = 0;
      if (first_case) env.wait_cycles(3);
      first_case = 0;
      env.reset_dut(20, REG_ID, ID_VALUE);
      configure_lines();
      env.reg_read(REG_TABLE_CTRL, control);
      bank = control[8];
      if (bank != 0) abort($sformatf("TX_BANK %0d after reset", bank));
      for (int p = 0; p < PORTS; p++) wait_port_bank(p);

      // BANK 1
      carrier = add_carrier(carrier_kind);
      sub = add_sub_at(carrier, kind, pick_first(kind, carrier_kind));
      c = sub.entry.ctx;
      sb.watch(c, carrier.ctx);
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) sb.expect_zero[s][c] = 0;
      sb.lenient[c] = 1;
      sb.ais_allowed[c] = 1;
      write_plan(1);

      // CLIENT STARTS WITH THE SWITCH REQUEST
      start(sub.entry);
      switch_cycle = env.cycle_count;
      note($sformatf("ctx %0d client starts, TABLE_CTRL 0x11 written at cycle %0d", c, switch_cycle));
      switch_to(1);
      note($sformatf("TX_BANK 1 at cycle %0d", env.cycle_count));
      for (int p = 0; p < PORTS; p++) wait_port_bank(p);
      wait_carriers(1, 2'b11);
      note($sformatf("carrier %0d in force with bank 1 on transmit and both ports at cycle %0d",
                     carrier.ctx, env.cycle_count));

      // RUN
      overflow_cycle = 0;
      while (env.cycle_count < switch_cycle + RUN_CYCLES) begin
        env.reg_read(REG_IRQ_STATUS, events);
        if (events[IRQ_INGRESS_OVERFLOW] && overflow_cycle == 0) begin
          overflow_cycle = env.cycle_count;
          note($sformatf("IRQ_STATUS bit 8 seen set at cycle %0d (ingress fill of ctx %0d up to %0d)",
                         overflow_cycle, c, env.fill_max[0][c]));
        end
        env.wait_cycles(POLL_CYCLES);
      end

      // CHECKS
      read_context_counters(c, counters);
      env.reg_read(REG_IRQ_STATUS, events);
      $display("RESULT %s ctx %0d first_slot %0d ingress_fill_max %0d egress_fill_max %0d", name, c,
               sub.carrier_slots[0], env.fill_max[0][c], env.fill_max[1][c]);
      verdict(name, counters[0] == 0 && !events[IRQ_INGRESS_OVERFLOW],
              $sformatf("ctx %0d counts %0d ingress overflows, IRQ_STATUS bit 8 %0b%s", c,
                        counters[0], events[IRQ_INGRESS_OVERFLOW],
                        (overflow_cycle == 0) ? "" :
                            $sformatf(" (first seen set at cycle %0d)", overflow_cycle)));
      written = sub.entry.client.stream.next_seq;
      for (int p = 0; p < PORTS; p++) begin
        line_words = sb.line_started[p] ? sb.line_next[p] - sb.first_seq[p] : 0;
        line_ok = sb.line_started[p] && sb.first_seq[p] % ODU_WORDS == 0 && sb.gaps[p] == 0 &&
            sb.repeats[p] == 0 && sb.ones_words[p] == 0 && sb.foreign[p] == 0 &&
            sb.blind_after[p] == 0;
        line_detail = $sformatf(
            "line %0d carries ctx %0d from seq %0d to %0d of %0d written, %0d gaps (%0d words lost), %0d repeats, %0d all-ones words, %0d foreign words, %0d lost places",
            p, c, sb.first_seq[p], sb.line_next[p], written, sb.gaps[p], sb.lost[p],
            sb.repeats[p], sb.ones_words[p], sb.foreign[p], sb.blind_after[p]);
        verdict(name, line_ok, line_detail);
        $display("RESULT %s line%0d first_seq %0d first_cycle %0d words %0d", name, p,
                 sb.first_seq[p], sb.first_cycle[p], line_words);
      end
      balance_sub(sub);
      sub.entry.client.running = 0;
      sb.watched = -1;
      while (env.ingress.offer_valid) env.wait_cycles(1);
    endtask

    task run();
      env.watchdog_cycles = 3 * (RUN_CYCLES + 100_000);
      run_case("odu1_in_odu2", ODU1, ODU2);
      run_case("odu1_in_odu3", ODU1, ODU3);
      run_case("odu2_in_odu3", ODU2, ODU3);
      for (int p = 0; p < PORTS; p++) check_line_errors(p);
      $display("RESULT checks %0d failed %0d", checks, failures);
      report_verdict();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "sub_switch_start";
  endfunction

  task automatic run(am_tb_env env);
    am_sub_start_test test;
    test = new(env);
    test.run();
  endtask
endpackage
