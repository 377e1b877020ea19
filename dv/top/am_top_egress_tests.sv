package am_top_egress_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;

  // EGRESS STALLS
  // Five ODU0 run through port 0 with TREADY high except for the stalls of the test. Stalls up to
  // the longest that the egress buffer absorbs must cost nothing, and a longer one overflows and
  // recenters each context on its own.
  class am_top_egress_stall_test extends am_top_test;
    localparam int unsigned CONTEXT_COUNT = 5;
    localparam real SLOT_RATE = 477.0 / 42038.0;  // words per cycle of one slot at Cm = P
    localparam int unsigned MARGIN_WORDS = 12 - 2 + 64;  // ring above the target, and the pool cap
    localparam real IDEAL_TOLERANCE = 2.0;
    localparam int unsigned SHORT_STALL = 45;  // 100 ns
    localparam int unsigned LONG_STALL = 20000;
    localparam int unsigned SETTLE_FRAMES = 220;
    localparam int unsigned RECENTER_FRAMES = 120;
    localparam int unsigned WINDOW_FRAMES = 20;
    localparam int unsigned COUNTER_EGRESS_OVERFLOW = 1;
    localparam int unsigned COUNTER_EGRESS_UNDERFLOW = 3;

    int unsigned stall_max;

    // Deviation from the ideal clock in each band. A recenter moves the ideal clock, so the
    // long stall opens a new band.
    bit band_seen[2][CONTEXTS];
    real band_half[2][CONTEXTS];
    longint unsigned band_words[2][CONTEXTS];

    function new(am_tb_env env);
      super.new(env);
      foreach (band_seen[b, c]) band_seen[b][c] = 0;
    endfunction

    // Egress count against the ideal clock of each client, at every word while measuring
    function void measure(bit on);
      foreach (plan[i]) begin
        if (on) env.pace_meter.start(plan[i].ctx, plan[i].client.words_per_cycle);
        else env.pace_meter.pause(plan[i].ctx);
      end
    endfunction

    function void close_band(int b);
      foreach (plan[i]) begin
        int unsigned c;
        c = plan[i].ctx;
        env.pace_meter.pause(c);
        band_seen[b][c] = env.pace_meter.seen[c];
        band_half[b][c] = env.pace_meter.half_range(c);
        band_words[b][c] = env.pace_meter.words[c];
        env.pace_meter.clear(c);
      end
    endfunction

    task read_events(output bit [31:0] value[CONTEXTS][4]);
      foreach (plan[i]) begin
        for (int k = 0; k < 4; k++) begin
          env.reg_read(REG_CTX_COUNTER_LIVE + 16'(16 * plan[i].ctx + 4 * k), value[plan[i].ctx][k]);
        end
      end
    endtask

    // TREADY low for the given cycles, then the catch-up and a measuring window
    task stall(int unsigned cycles, real load);
      measure(0);
      note($sformatf("egress TREADY low for %0d cycles", cycles));
      env.sink.stall_left = cycles;
      env.wait_cycles(cycles + int'(real'(cycles) / (1.0 - load)));
      env.wait_frames(10);
      measure(1);
      env.wait_frames(WINDOW_FRAMES);
    endtask

    task absorbed_stall(int unsigned cycles, real load);
      bit [31:0] first[CONTEXTS][4];
      bit [31:0] last [CONTEXTS][4];
      read_events(first);
      stall(cycles, load);
      read_events(last);
      foreach (plan[i]) begin
        int unsigned c;
        c = plan[i].ctx;
        for (int k = 0; k < 4; k++) begin
          if (last[c][k] != first[c][k]) begin
            env.scoreboard.error($sformatf(
                                 "stall of %0d cycles: ctx %0d counter %0d moved from %0d to %0d",
                                 cycles,
                                 c,
                                 k,
                                 first[c][k],
                                 last[c][k]
                                 ));
          end
        end
      end
      $display("RESULT absorbed_stall_cycles %0d", cycles);
    endtask

    // Every context must lose words here. A context can overflow again while it refills during
    // the stall, and each overflow lets its egress jump forward once, to a frame start.
    task overflowing_stall(real load);
      bit [31:0] first[CONTEXTS][4];
      bit [31:0] last[CONTEXTS][4];
      int unsigned jumps_first[CONTEXTS];
      int unsigned unaligned_first[CONTEXTS];
      read_events(first);
      foreach (plan[i]) begin
        jumps_first[plan[i].ctx] = env.scoreboard.jumps[plan[i].ctx];
        unaligned_first[plan[i].ctx] = env.scoreboard.unaligned_resumes[plan[i].ctx];
      end
      close_band(0);
      note($sformatf("egress TREADY low for %0d cycles", LONG_STALL));
      env.sink.stall_left = LONG_STALL;

      // A recenter waits for the next LO frame start, at most about 84 ODU4 frames for an ODU0
      // after its overflow, and the last overflow comes before the stall ends
      for (int f = 0; f < int'(RECENTER_FRAMES) + LONG_STALL / 525; f++) begin
        foreach (plan[i]) env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, plan[i].ctx);
        env.wait_frames(1);
      end
      measure(1);
      env.wait_frames(WINDOW_FRAMES);
      read_events(last);
      foreach (plan[i]) begin
        int unsigned c;
        int unsigned overflows;
        int unsigned underflows;
        int unsigned jumps;
        c = plan[i].ctx;
        overflows = last[c][COUNTER_EGRESS_OVERFLOW] - first[c][COUNTER_EGRESS_OVERFLOW];
        underflows = last[c][COUNTER_EGRESS_UNDERFLOW] - first[c][COUNTER_EGRESS_UNDERFLOW];
        jumps = env.scoreboard.jumps[c] - jumps_first[c];
        $display("RESULT long_stall_ctx%0d egress_overflows %0d egress_underflows %0d jumps %0d",
                 c, overflows, underflows, jumps);
        if (jumps > overflows) begin
          env.scoreboard.error(
              $sformatf(
              "ctx %0d jumped %0d times on egress after %0d overflows", c, jumps, overflows));
        end
        if (env.scoreboard.unaligned_resumes[c] != unaligned_first[c]) begin
          env.scoreboard.error($sformatf("ctx %0d resumed on egress away from a frame start", c));
        end
        if (overflows == 0 || underflows == 0) begin
          env.scoreboard.error($sformatf(
                               "stall of %0d cycles: ctx %0d counted %0d overflows, %0d underflows",
                               LONG_STALL,
                               c,
                               overflows,
                               underflows
                               ));
        end
        if (last[c][0] != first[c][0]) begin
          env.scoreboard.error($sformatf("ctx %0d overflowed on ingress", c));
        end
      end
    endtask

    task report_bands();
      close_band(1);
      for (int b = 0; b < 2; b++) begin
        foreach (plan[i]) begin
          int unsigned c;
          real half;
          c = plan[i].ctx;
          if (!band_seen[b][c]) begin
            env.scoreboard.error($sformatf("ctx %0d has no egress words in band %0d", c, b));
            continue;
          end
          half = band_half[b][c];
          $display("RESULT band%0d_ctx%0d_deviation_from_ideal_words %0.3f over %0d words", b, c,
                   half, band_words[b][c]);
          if (half > IDEAL_TOLERANCE) begin
            env.scoreboard.error(
                $sformatf("ctx %0d strays %0.3f words from its ideal clock in band %0d", c, half, b
                ));
          end
        end
      end
    endtask

    task run();
      real load;
      int unsigned lengths[$];
      env.watchdog_cycles = 1_500_000;

      // BRING-UP
      reset_first();
      for (int i = 0; i < CONTEXT_COUNT; i++) void'(add_odu0(0));
      bring_up();
      foreach (plan[i]) start(plan[i]);
      env.sink.stall_percent = 0;
      env.sink.burst_percent_x10 = 0;
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(SETTLE_FRAMES - 120);
      measure(1);
      env.wait_frames(WINDOW_FRAMES);

      // LONGEST ABSORBED STALL, from the margin of an ODU0 with its pool cap
      load = 0.0;
      foreach (plan[i]) load += plan[i].client.words_per_cycle;
      stall_max = int'(real'(MARGIN_WORDS) * (1.0 - load) / SLOT_RATE);
      $display("RESULT egress_load_words_per_cycle %0.4f", load);
      $display("RESULT longest_absorbed_stall_cycles %0d", stall_max);
      lengths = '{SHORT_STALL, 450, 1500, 3000, 4500, stall_max};
      foreach (lengths[i]) absorbed_stall(lengths[i], load);
      check_defects("after the absorbed stalls");

      // BEYOND IT
      overflowing_stall(load);
      report_bands();
      check_defects("after the long stall");
      finish();
    endtask
  endclass

  // PACING AT FULL ODU4 LOAD
  // Every slot is in use, with the high-rate contexts side by side, on clean looped lines and with
  // TREADY high throughout. Each context's egress count is judged at every word against an ideal
  // clock at its client's rate, which is the true rate of the tributary at the far end.
  class am_top_pace_load_test extends am_top_test;
    localparam real IDEAL_TOLERANCE = 2.0;
    localparam int unsigned SETTLE_FRAMES = 200;
    localparam int unsigned WINDOW_CYCLES = 60_000;
    localparam int unsigned ODU0_COUNT = 11;
    localparam real FLEX_RATE_GBITS = 24.0;
    localparam real WORDS_PER_GBIT = 364.905;  // CM_NOMINAL of an ODUflex per Gbit/s

    function new(am_tb_env env);
      super.new(env);
    endfunction

    function am_top_context add_context(am_odu_kind_e kind, int unsigned slot_count, real ppm,
                                        bit [31:0] nominal = 0);
      am_top_context entry;
      entry = new();
      entry.ctx = free_context();
      entry.kind = kind;
      entry.nominal = nominal;
      take_slots(slot_count, entry.slots);
      entry.port = $urandom_range(PORTS - 1);
      entry.client = env.add_client(entry.ctx, kind, ppm, nominal);
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", entry.ctx,
               kind.name(), slot_count, entry.lowest_slot(), entry.port, ppm);
      return entry;
    endfunction

    task run();
      bit [31:0] first[CONTEXTS][CTX_COUNTERS];
      bit [31:0] last[CONTEXTS][CTX_COUNTERS];
      bit [31:0] flex_nominal;
      int unsigned slots;
      real load;
      real worst;
      env.watchdog_cycles = 600_000;
      env.sink.stall_percent = 0;
      env.sink.burst_percent_x10 = 0;

      // CONTEXTS
      reset_first();
      flex_nominal = 32'(longint'(FLEX_RATE_GBITS * WORDS_PER_GBIT * 65536.0 + 0.5));
      void'(add_context(ODU3, 31, 0.0));
      void'(add_context(ODUFLEX, 20, 0.0, flex_nominal));
      void'(add_context(ODU2, 8, 0.0));
      void'(add_context(ODU2E, 8, 0.0));
      void'(add_context(ODU1, 2, 100.0));
      for (int i = 0; i < ODU0_COUNT; i++) begin
        void'(add_context(ODU0, 1, -100.0 + 200.0 * real'(i) / real'(ODU0_COUNT - 1)));
      end
      slots = 0;
      load = 0.0;
      foreach (plan[i]) begin
        slots += plan[i].slots.size();
        load += plan[i].client.words_per_cycle;
      end
      $display("RESULT slots_in_use %0d egress_load_words_per_cycle %0.4f", slots, load);

      // BRING-UP AND SETTLING
      // A forced switch to port 1 restarts its context in the pacer, so the clients start once
      // every selector has settled and the window opens 200 frames after that
      bring_up();
      wait_selectors(this, "bring_up");
      foreach (plan[i]) start(plan[i]);
      env.wait_frames(SETTLE_FRAMES);
      set_ais_allowed(0);

      // WINDOW
      foreach (plan[i]) read_context_counters(plan[i].ctx, first[plan[i].ctx]);
      $display("RESULT window_start_frames_after_switch %0.1f",
               real'(env.cycle_count - switched_at) * LINE_RATE / OTU_BEATS);
      foreach (plan[i]) begin
        env.pace_meter.clear(plan[i].ctx);
        env.pace_meter.start(plan[i].ctx, plan[i].client.words_per_cycle);
      end
      env.wait_cycles(WINDOW_CYCLES);
      foreach (plan[i]) env.pace_meter.pause(plan[i].ctx);
      foreach (plan[i]) read_context_counters(plan[i].ctx, last[plan[i].ctx]);

      // VERDICT
      worst = 0.0;
      foreach (plan[i]) begin
        int unsigned c;
        real half;
        c = plan[i].ctx;
        half = env.pace_meter.half_range(c);
        if (half > worst) worst = half;
        $display("RESULT ctx%0d_%s_deviation_from_ideal_words %0.3f over %0d words", c,
                 plan[i].kind.name(), half, env.pace_meter.words[c]);
        if (half > IDEAL_TOLERANCE) begin
          env.scoreboard.error($sformatf("ctx %0d (%s) strays %0.3f words from its ideal clock", c,
                                         plan[i].kind.name(), half));
        end
        for (int k = 0; k < CTX_COUNTERS; k++) begin
          if (last[c][k] != first[c][k]) begin
            env.scoreboard.error($sformatf("ctx %0d counter %0d moved from %0d to %0d in the window",
                                           c, k, first[c][k], last[c][k]));
          end
        end
      end
      $display("RESULT worst_deviation_from_ideal_words %0.3f window_cycles %0d", worst,
               WINDOW_CYCLES);
      check_defects("end of the window");
      finish();
    endtask
  endclass

  // PACING AGAINST AN EXACT FAR END
  // A far-end line generator sends on both lines, with each Cm taken from the true rate of its
  // client, so this chip's own mapper plays no part in the figure. Both chips load the same table
  // into the same bank and switch to it. TREADY stays high throughout.
  class am_top_pace_exact_test extends am_top_test;
    localparam real IDEAL_TOLERANCE = 2.0;
    localparam int unsigned SETTLE_FRAMES = 200;
    localparam real FLEX_RATE_GBITS = 24.0;
    localparam real WORDS_PER_GBIT = 364.905;  // CM_NOMINAL of an ODUflex per Gbit/s
    localparam int unsigned PORT_COUNTERS = 25;

    bit shuffle;  // slots drawn at random, else in runs from slot 0
    int unsigned window_cycles;
    int unsigned next_slot;
    am_tb_far_end far_end;
    am_tb_line_monitor far_line[PORTS];
    am_tb_scoreboard own_line;  // the lines this chip sends, which no receiver takes here
    longint unsigned far_switched_at;
    longint unsigned selected_at;

    function new(am_tb_env env, bit shuffle);
      super.new(env);
      this.shuffle = shuffle;
      next_slot = 0;
      window_cycles = 60_000;
      far_end = new(env.tx_gearbox[0].rate);
      own_line = new();
      far_switched_at = 0;
      selected_at = 0;

      // FAR-END LINES
      // The monitors of this chip's transmitted lines keep their frame checks but skip the
      // syndromes and the demap, because those lines end in the far-end channels
      for (int p = 0; p < PORTS; p++) begin
        am_tb_far_end_channel channel;
        env.monitor[p].scoreboard = own_line;
        env.monitor[p].demap_enable = 0;
        env.monitor[p].check_fec = 0;
        far_line[p] = new(p, far_end.tables, env.scoreboard);
        channel = new(env.channel[p].delay, far_end, p, far_line[p]);
        env.channel[p] = channel;
      end
    endfunction

    // The client feeds the far end only, so this chip's ingress stays idle
    function am_top_context add_context(am_odu_kind_e kind, int unsigned slot_count, real ppm,
                                        bit [31:0] nominal = 0);
      am_top_context entry;
      am_tb_lo_stream stream;
      entry = new();
      entry.ctx = free_context();
      entry.kind = kind;
      entry.nominal = nominal;
      if (shuffle) begin
        take_slots(slot_count, entry.slots);
      end else begin
        entry.slots.delete();
        repeat (slot_count) begin
          used_slot[next_slot] = 1;
          entry.slots.push_back(next_slot);
          next_slot++;
        end
      end
      entry.port = $urandom_range(PORTS - 1);
      stream = new(entry.ctx);
      entry.client = new(stream, am_tb_client::rate_for(entry.cm_nominal(), ppm, LINE_RATE));
      env.clients[entry.ctx] = entry.client;
      env.active[entry.ctx] = 1;
      env.scoreboard.add_stream(stream, 1);
      far_end.clients[entry.ctx] = entry.client;
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", entry.ctx,
               kind.name(), slot_count, entry.lowest_slot(), entry.port, ppm);
      return entry;
    endfunction

    function bit [31:0] flex_cm_nominal();
      return 32'(longint'(FLEX_RATE_GBITS * WORDS_PER_GBIT * 65536.0 + 0.5));
    endfunction

    // Contexts in the order of their slots
    virtual function void add_contexts();
      void'(add_context(ODU3, 31, 0.0));
      void'(add_context(ODUFLEX, 20, 0.0, flex_cm_nominal()));
      void'(add_context(ODU2, 8, 0.0));
      void'(add_context(ODU2E, 8, 0.0));
      void'(add_context(ODU1, 2, 100.0));
      void'(add_context(ODU0, 1, -100.0));
    endfunction

    virtual task write_tables(bit target);
      write_bank(target);
      foreach (plan[i]) begin
        far_end.write_direct(target, plan[i].ctx, plan[i].kind, plan[i].slots,
                             plan[i].cm_nominal());
      end
    endtask

    // Both chips switch together. The ports take the far end's bank, and the copy into the idle
    // banks waits until both ports have it.
    task bring_up_both();
      bit [31:0] control;
      configure_lines();
      env.reg_read(REG_TABLE_CTRL, control);
      bank = control[8];
      if (far_end.bank != bank) begin
        abort($sformatf("far end in bank %0d, this chip in bank %0d", far_end.bank, bank));
      end
      write_tables(!bank);
      far_end.request_switch();
      switch_to(!bank);

      // A forced switch is refused while the context's copy on port 1 is in server failure, and
      // that lasts until its LO framer has found two FAS after the far end's flip. Its words flow
      // by then, so the move flushes it and its egress may jump once within the bounds of a move.
      // The lockout can move a context to port 0 as well, and at 8 contexts every selector shows
      // port 1 until then, so every context may move here.
      env.track_switches = 1;
      foreach (plan[i]) env.scoreboard.switch_expected[plan[i].ctx] = 1;
      select_ports();
      for (int p = 0; p < PORTS; p++) wait_port_bank(p);
      for (int p = 0; p < PORTS; p++) begin
        if (far_end.flip_cycle[p] > far_switched_at) far_switched_at = far_end.flip_cycle[p];
      end
      wait_selectors(this, "bring_up");
      selected_at = env.cycle_count;
      foreach (plan[i]) env.scoreboard.switch_expected[plan[i].ctx] = 0;
      write_tables(!bank);
      for (int p = 0; p < PORTS; p++) env.starve_check[p] = 1;
    endtask

    task read_port_counters(output bit [31:0] value[PORTS][PORT_COUNTERS]);
      for (int p = 0; p < PORTS; p++) begin
        for (int k = 0; k < PORT_COUNTERS; k++) read_counter(p, k, value[p][k]);
      end
    endtask

    function real frames_since(longint unsigned cycle);
      return real'(env.cycle_count - cycle) * LINE_RATE / OTU_BEATS;
    endfunction

    function void check_far_lines();
      for (int p = 0; p < PORTS; p++) begin
        am_tb_line_monitor m;
        m = far_line[p];
        m.report($sformatf("far_line%0d", p));
        if (m.has_errors() || m.resyncs != 0 || m.mfas_errors != 0 || m.mf_errors != 0 ||
            m.frames == 0) begin
          env.scoreboard.error($sformatf("far-end line %0d: monitor errors (see RESULT lines)", p));
        end
      end
      far_end.report("far_end");
      foreach (plan[i]) begin
        if (far_end.cm_clamps[plan[i].ctx] != 0 || far_end.cm_error_max[plan[i].ctx] >= 1.0) begin
          env.scoreboard.error($sformatf("far end: ctx %0d sent %0d words against %0.1f due",
                                         plan[i].ctx, far_end.words_committed[plan[i].ctx],
                                         far_end.words_due[plan[i].ctx]));
        end
      end
      if (far_end.refused_writes != 0) env.scoreboard.error("far end refused a table write");
      $display("RESULT own_line_errors %0d", own_line.errors);
      if (own_line.errors != 0) env.scoreboard.error("this chip's transmitted lines: errors");
    endfunction

    task run();
      bit [31:0] first[CONTEXTS][CTX_COUNTERS];
      bit [31:0] last[CONTEXTS][CTX_COUNTERS];
      bit [31:0] port_first[PORTS][PORT_COUNTERS];
      bit [31:0] port_last[PORTS][PORT_COUNTERS];
      longint unsigned settle_from;
      longint unsigned settle_end;
      int unsigned slots;
      real load;
      real worst;
      env.watchdog_cycles = 700_000;
      env.sink.stall_percent = 0;
      env.sink.burst_percent_x10 = 0;

      // CONTEXTS
      reset_first();
      add_contexts();
      slots = 0;
      load = 0.0;
      foreach (plan[i]) begin
        slots += plan[i].slots.size();
        load += plan[i].client.words_per_cycle;
      end
      $display("RESULT slots_in_use %0d egress_load_words_per_cycle %0.4f", slots, load);

      // BRING-UP AND SETTLING
      // The far end sends words from its own flip, and a forced switch restarts a context in
      // the pacer, so the settling runs from the last of these and the local switch
      bring_up_both();
      settle_from = switched_at;
      if (far_switched_at > settle_from) settle_from = far_switched_at;
      if (selected_at > settle_from) settle_from = selected_at;
      settle_end = settle_from + longint'(real'(SETTLE_FRAMES * OTU_BEATS) / LINE_RATE);
      if (env.cycle_count < settle_end) env.wait_cycles(int'(settle_end - env.cycle_count));
      set_ais_allowed(0);

      // WINDOW
      foreach (plan[i]) read_context_counters(plan[i].ctx, first[plan[i].ctx]);
      read_port_counters(port_first);
      $display("RESULT window_start_frames_after_switch local %0.1f far_end %0.1f selectors %0.1f",
               frames_since(switched_at), frames_since(far_switched_at), frames_since(selected_at));
      foreach (plan[i]) begin
        env.pace_meter.clear(plan[i].ctx);
        env.pace_meter.start(plan[i].ctx, plan[i].client.words_per_cycle);
      end
      env.wait_cycles(window_cycles);
      foreach (plan[i]) env.pace_meter.pause(plan[i].ctx);
      foreach (plan[i]) read_context_counters(plan[i].ctx, last[plan[i].ctx]);
      read_port_counters(port_last);

      // VERDICT
      worst = 0.0;
      foreach (plan[i]) begin
        int unsigned c;
        real half;
        c = plan[i].ctx;
        half = env.pace_meter.half_range(c);
        if (half > worst) worst = half;
        $display("RESULT ctx%0d_%s_deviation_from_ideal_words %0.3f over %0d words", c,
                 plan[i].kind.name(), half, env.pace_meter.words[c]);
        if (half > IDEAL_TOLERANCE) begin
          env.scoreboard.error($sformatf("ctx %0d (%s) strays %0.3f words from its ideal clock", c,
                                         plan[i].kind.name(), half));
        end
        for (int k = 0; k < CTX_COUNTERS; k++) begin
          if (last[c][k] != first[c][k]) begin
            env.scoreboard.error($sformatf("ctx %0d counter %0d moved from %0d to %0d in the window",
                                           c, k, first[c][k], last[c][k]));
          end
        end
      end
      $display("RESULT worst_deviation_from_ideal_words %0.3f window_cycles %0d", worst,
               window_cycles);
      for (int p = 0; p < PORTS; p++) begin
        $display("RESULT port%0d_counters fec_bytes %0d uncorrectable %0d sm_bip %0d pm_bip %0d jc %0d",
                 p, port_last[p][COUNTER_FEC_BYTES], port_last[p][COUNTER_FEC_UNCORRECTABLE],
                 port_last[p][COUNTER_SM_BIP], port_last[p][COUNTER_PM_BIP],
                 port_last[p][COUNTER_JC]);
        for (int k = 0; k < PORT_COUNTERS; k++) begin
          if (port_last[p][k] != port_first[p][k]) begin
            env.scoreboard.error($sformatf("port %0d counter %0d moved from %0d to %0d in the window",
                                           p, k, port_first[p][k], port_last[p][k]));
          end
        end
      end
      check_defects("end of the window");
      check_far_lines();
      finish();
    endtask
  endclass

  // PACING AGAINST AN EXACT FAR END AT 8 CONTEXTS
  // Every context of the reduced build is in use, on 72 of the 80 slots, with three ODU0 beside
  // the high-rate kinds. Each context without a set offset draws one within 100 ppm.
  class am_top_pace_exact_c8_test extends am_top_pace_exact_test;
    function new(am_tb_env env, bit shuffle);
      super.new(env, shuffle);
      window_cycles = 30_000;
    endfunction

    virtual function void add_contexts();
      void'(add_context(ODU3, 31, random_ppm()));
      void'(add_context(ODUFLEX, 20, random_ppm(), flex_cm_nominal()));
      void'(add_context(ODU2, 8, random_ppm()));
      void'(add_context(ODU2E, 8, random_ppm()));
      void'(add_context(ODU1, 2, random_ppm()));
      void'(add_context(ODU0, 1, 100.0));
      void'(add_context(ODU0, 1, -100.0));
      void'(add_context(ODU0, 1, random_ppm()));
    endfunction
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name.substr(0, 6) == "egress_" || name == "pace_load" || name == "pace_exact" ||
        name == "pace_exact_shuffle" || name == "pace_exact_c8" || name == "pace_exact_c8_shuffle";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_top_egress_stall_test stall_test;
    am_top_pace_load_test load_test;
    am_top_pace_exact_test exact_test;
    am_top_pace_exact_c8_test exact_c8_test;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "egress_stall": begin
        stall_test = new(env);
        stall_test.run();
      end
      "pace_load": begin
        load_test = new(env);
        load_test.run();
      end
      "pace_exact", "pace_exact_shuffle": begin
        exact_test = new(env, name == "pace_exact_shuffle");
        exact_test.run();
      end
      "pace_exact_c8", "pace_exact_c8_shuffle": begin
        exact_c8_test = new(env, name == "pace_exact_c8_shuffle");
        exact_c8_test.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
