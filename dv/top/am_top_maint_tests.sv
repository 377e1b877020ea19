package am_top_maint_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_IRQ_MASK = 16'h0014;
  localparam bit [15:0] REG_SNC_STATUS = 16'h6800;
  localparam bit [15:0] REG_LOOH_CFG = 16'h8000;
  localparam bit [15:0] REG_LOOH_CTX_CFG = 16'h8400;
  localparam bit [15:0] REG_LOOH_CTX_STATUS = 16'h8800;

  // CTX_CFG fields
  localparam bit [31:0] CFG_ENABLE = 32'h1;
  localparam bit [31:0] CFG_PM_SINK = 32'h2 << 2;
  localparam int unsigned CFG_TX_MAINT = 24;
  localparam int unsigned CFG_EGR_MAINT = 26;

  // Defect bits of a level
  localparam int unsigned DEF_AIS = 5;
  localparam int unsigned DEF_OCI = 4;
  localparam int unsigned DEF_LCK = 3;

  localparam int unsigned SETTLE_FRAMES = 250;

  function automatic string code_name(int unsigned code);
    case (code)
      1: return "ais";
      2: return "oci";
      3: return "lck";
      default: return "none";
    endcase
  endfunction

  function automatic int unsigned defect_bit(int unsigned code);
    case (code)
      1: return DEF_AIS;
      2: return DEF_OCI;
      default: return DEF_LCK;
    endcase
  endfunction

  // COMMON STEPS
  class am_verify_test extends am_top_test;
    function new(am_tb_env env);
      super.new(env);
    endfunction

    // A context of the kind on random free slots, selected on the port
    function am_top_context add_plain(am_odu_kind_e kind, int unsigned slot_count, int port,
                                      bit [31:0] nominal = 0);
      am_top_context entry;
      real ppm;
      int c;
      int s;
      entry = new();
      do c = $urandom_range(CONTEXTS - 1); while (used_ctx[c]);
      used_ctx[c] = 1;
      entry.ctx = c;
      entry.kind = kind;
      entry.nominal = nominal;
      repeat (slot_count) begin
        do s = $urandom_range(SLOTS - 1); while (used_slot[s]);
        used_slot[s] = 1;
        entry.slots.push_back(s);
      end
      entry.port = port;
      ppm = real'($urandom_range(200)) - 100.0;
      entry.client = env.add_client(c, kind, ppm, nominal);
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", c, kind.name(),
               slot_count, entry.lowest_slot(), port, ppm);
      return entry;
    endfunction

    static function bit [31:0] flex_nominal(int unsigned slot_count);
      return 32'(longint'(real'(PAYLOAD_WORDS * slot_count) * 0.95 * 65536.0));
    endfunction

    // Cycles of one LO frame of a context at its client's rate
    function real lo_frame_cycles(am_top_context entry);
      return real'(ODU_WORDS) / entry.client.words_per_cycle;
    endfunction

    function void set_lenient(bit value);
      foreach (plan[i]) begin
        env.scoreboard.lenient[plan[i].ctx] = value;
        if (!value) begin
          for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
            env.scoreboard.resync_context(s, plan[i].ctx);
          end
        end
      end
    endfunction

    // Bring-up on the plan's ports, then strict checks once every context has settled
    task bring_up_settled();
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(SETTLE_FRAMES);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
    endtask

    // Until the sink has carried the context's word within the given span of its frame
    task wait_frame_position(int sink, am_top_context entry, int unsigned low, int unsigned high);
      longint unsigned limit;
      int unsigned w;
      limit = env.cycle_count + longint'(4 * lo_frame_cycles(entry));
      forever begin
        w = env.scoreboard.next_seq[sink][entry.ctx] % ODU_WORDS;
        if (w >= low && w <= high) return;
        if (env.cycle_count > limit) begin
          abort($sformatf("%s ctx %0d never reached word %0d to %0d of a frame",
                          env.scoreboard.sink_name(sink), entry.ctx, low, high));
        end
        @(posedge env.ctl_vif.clk);
      end
    endtask
  endclass

  // TX_MAINT ROUNDS ON ONE CONTEXT
  // Each round writes the signal while line 0 carries the middle of one of
  // the context's frames and removes it the same way. Every frame of the
  // context on both lines must be all pattern or all data (the watch). The
  // first pattern frame is the one after the frame in progress at the write,
  // the last one the frame in progress at the removal, each give or take the
  // one frame by which the transmit tap can lead the line monitor. The
  // receive side must declare the PM defect on both ports once the line has
  // begun PERSIST pattern frames and not LATE_FRAMES later, and clear it the
  // same way after clean frames.
  class am_maint_rounds;
    localparam int unsigned PERSIST = 3;
    localparam int unsigned LATE_FRAMES = 3;  // visibility and polling, in LO frames
    am_tb_env env;
    am_tb_scoreboard sb;
    am_tb_maint_watch watch;
    am_top_context target;
    bit [31:0] cfg;
    int unsigned hold_frames;

    function new(am_tb_env env, am_tb_scoreboard sb, am_tb_maint_watch watch,
                 am_top_context target, bit [31:0] cfg);
      this.env = env;
      this.sb = sb;
      this.watch = watch;
      this.target = target;
      this.cfg = cfg;
      hold_frames = PERSIST + 5;
    endfunction

    task abort(string message);
      sb.error(message);
      env.report();
      $display("TEST FAILED");
      $finish;
    endtask

    function real lo_frame_cycles();
      return real'(ODU_WORDS) / target.client.words_per_cycle;
    endfunction

    function int unsigned frame_on(int sink);
      return sb.next_seq[sink][target.ctx] / ODU_WORDS;
    endfunction

    task wait_frame_position(int unsigned low, int unsigned high);
      longint unsigned limit;
      int unsigned w;
      limit = env.cycle_count + longint'(4 * lo_frame_cycles());
      forever begin
        w = sb.next_seq[0][target.ctx] % ODU_WORDS;
        if (w >= low && w <= high) return;
        if (env.cycle_count > limit) begin
          abort($sformatf("line 0 ctx %0d never reached word %0d to %0d of a frame", target.ctx,
                          low, high));
        end
        @(posedge env.ctl_vif.clk);
      end
    endtask

    task pm_defects(int p, output bit [7:0] defects);
      bit [31:0] value;
      env.reg_read(REG_LOOH_CTX_STATUS + 16'(16 * target.ctx + 8 * p), value);
      defects = value[7:0];
    endtask

    // LO frames of the round that a line has begun with the pattern
    function int unsigned begun(int p);
      if (watch.first_pattern_frame[p][target.ctx] < 0) return 0;
      return watch.last_pattern_frame[p][target.ctx] - watch.first_pattern_frame[p][target.ctx] + 1;
    endfunction

    // Frames after the last pattern frame whose row 4 word the line has carried
    function int unsigned clean_after(int p);
      int unsigned line_next;
      int unsigned count;
      int f;
      line_next = sb.next_seq[p][target.ctx];
      count = 0;
      f = watch.last_pattern_frame[p][target.ctx] + 1;
      while (longint'(f) * ODU_WORDS + ODU_ROW_WORD[3] < line_next) begin
        count++;
        f++;
      end
      return count;
    endfunction

    task wait_defect(string name, int unsigned bit_index, bit value);
      bit seen[PORTS];
      bit [7:0] defects;
      longint unsigned limit;
      int unsigned frames;
      string change;
      string cause;
      change = "cleared";
      cause = "clean";
      if (value) begin
        change = "declared";
        cause  = "pattern";
      end
      seen  = '{0, 0};
      limit = env.cycle_count + longint'((PERSIST + LATE_FRAMES + 4) * lo_frame_cycles());
      while (!(seen[0] && seen[1]) && env.cycle_count < limit) begin
        for (int p = 0; p < PORTS; p++) begin
          if (seen[p]) continue;
          pm_defects(p, defects);
          if (defects[bit_index] != value) continue;
          seen[p] = 1;
          frames  = value ? begun(p) : clean_after(p);
          $display("RESULT maint_%s_port%0d_%s_after_frames %0d", name, p, change, frames);
          if (frames < PERSIST || frames > PERSIST + LATE_FRAMES) begin
            sb.error($sformatf("%s: port %0d %s after %0d %s frames on the line, persistence %0d",
                               name, p, change, frames, cause, PERSIST));
          end
        end
        env.wait_frames(1);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (!seen[p]) sb.error($sformatf("%s: never %s on port %0d", name, change, p));
      end
    endtask

    task one_round(int unsigned code);
      string name;
      int unsigned f_low[PORTS];
      int unsigned f_high[PORTS];
      int unsigned g_low[PORTS];
      int unsigned g_high[PORTS];
      longint unsigned ais_before;
      longint unsigned limit;
      longint unsigned frames_before[PORTS];
      int c;
      c = target.ctx;
      name = code_name(code);
      watch.new_round(c);
      for (int p = 0; p < PORTS; p++) frames_before[p] = watch.pattern_frames[p][c][code];
      ais_before = watch.loose_words[c];

      // SIGNAL ON
      wait_frame_position(120, 360);
      for (int p = 0; p < PORTS; p++) f_low[p] = frame_on(p);
      $display("NOTE %0t: ctx %0d %s written at line 0 word %0d of frame %0d", $time, c, name,
               sb.next_seq[0][c] % ODU_WORDS, f_low[0]);
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * c), cfg | (32'(code) << CFG_TX_MAINT));
      for (int p = 0; p < PORTS; p++) f_high[p] = frame_on(p);
      wait_defect(name, defect_bit(code), 1);
      for (int p = 0; p < PORTS; p++) begin
        int first;
        first = watch.first_pattern_frame[p][c];
        $display("RESULT maint_%s_line%0d_first_pattern_frame %0d written_in %0d..%0d", name, p,
                 first, f_low[p], f_high[p]);
        if (first < int'(f_low[p]) + 1 || first > int'(f_high[p]) + 2) begin
          sb.error($sformatf("%s: line %0d starts the pattern at frame %0d, written in frame %0d to %0d",
                             name, p, first, f_low[p], f_high[p]));
        end
      end

      // HOLD
      limit = env.cycle_count + longint'((hold_frames + 2) * lo_frame_cycles());
      while (begun(0) < hold_frames && env.cycle_count < limit) env.wait_frames(1);

      // SIGNAL OFF
      wait_frame_position(120, 360);
      for (int p = 0; p < PORTS; p++) g_low[p] = frame_on(p);
      $display("NOTE %0t: ctx %0d %s removed at line 0 word %0d of frame %0d", $time, c, name,
               sb.next_seq[0][c] % ODU_WORDS, g_low[0]);
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * c), cfg);
      for (int p = 0; p < PORTS; p++) g_high[p] = frame_on(p);
      wait_defect(name, defect_bit(code), 0);

      // LAST PATTERN FRAME AND THE WHOLE FRAMES
      env.wait_frames(4);
      watch.close_all();
      for (int p = 0; p < PORTS; p++) begin
        int last;
        longint unsigned frames;
        last   = watch.last_pattern_frame[p][c];
        frames = watch.pattern_frames[p][c][code] - frames_before[p];
        $display("RESULT maint_%s_line%0d_last_pattern_frame %0d removed_in %0d..%0d whole_frames %0d",
                 name, p, last, g_low[p], g_high[p], frames);
        if (last < int'(g_low[p]) || last > int'(g_high[p]) + 1) begin
          sb.error($sformatf("%s: line %0d ends the pattern after frame %0d, removed in frame %0d to %0d",
                             name, p, last, g_low[p], g_high[p]));
        end
        if (frames != longint'(last - watch.first_pattern_frame[p][c] + 1)) begin
          sb.error($sformatf("%s: line %0d carried %0d whole pattern frames from frame %0d to %0d",
                             name, p, frames, watch.first_pattern_frame[p][c], last));
        end
      end

      // CONSEQUENT ACTION AT EGRESS
      $display("RESULT maint_%s_egress_fault_words %0d", name, watch.loose_words[c] - ais_before);
      if (watch.loose_words[c] == ais_before) sb.error($sformatf("%s: no ODU-AIS at egress", name));
    endtask

    function void report();
      watch.close_all();
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        $display("RESULT maint_%s_partial_frames %0d short_frames %0d pattern_words %0d",
                 sb.sink_name(s), watch.partial_frames[s][target.ctx],
                 watch.short_frames[s][target.ctx], watch.pattern_words[s][target.ctx]);
      end
    endfunction
  endclass

  // TX_MAINT ON A DIRECT CONTEXT, WRITTEN AND REMOVED MID-FRAME
  // An ODU3 with PM sink and the other levels transparent sends LCK, then OCI,
  // then AIS, among other direct contexts that run strict.
  class am_maint_direct_test extends am_verify_test;
    am_tb_maint_scoreboard msb;
    am_maint_rounds rounds;
    am_top_context target;

    function new(am_tb_env env);
      super.new(env);
      msb = new();
      env.scoreboard = msb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = msb;
    endfunction

    task run();
      env.watchdog_cycles = 1_500_000;
      target = add_plain(ODU3, 31, 0);
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODU2E, 8, 0));
      void'(add_plain(ODUFLEX, 10, 0, flex_nominal(10)));
      repeat (3) void'(add_odu0(0));
      msb.watch.watched[target.ctx] = 1;
      rounds = new(env, msb, msb.watch, target, CFG_ENABLE | CFG_PM_SINK);
      bring_up_settled();
      env.reg_write(REG_LOOH_CFG, am_maint_rounds::PERSIST);
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * target.ctx), rounds.cfg);
      env.wait_frames(20);
      for (int code = 3; code >= 1; code--) begin
        rounds.one_round(code);
        env.wait_frames(20);
      end
      rounds.report();
      foreach (plan[i]) begin
        if (plan[i] == target) continue;
        $display("RESULT untouched ctx %0d byte_errors %0d bip_errors %0d", plan[i].ctx,
                 msb.ctx_errors[plan[i].ctx], msb.bip_ctx_errors[plan[i].ctx]);
      end
      finish();
    endtask
  endclass

  // TX_MAINT ON AN AMP SUB-TRIBUTARY
  // The ODU2 in an ODU3 carrier sends LCK, then AIS, each written and removed
  // in the middle of its own frame, which the carrier frames do not follow.
  // Its frames must be whole on both lines as for a direct context, and the
  // ODU1 of the same carrier, the carrier itself and a direct ODU2 run strict.
  class am_maint_sub_test extends am_amp_test;
    am_tb_amp_maint_scoreboard msb;
    am_maint_rounds rounds;

    function new(am_tb_env env);
      super.new(env);
      msb = new(env);
      msb.report_limit = 200;
      amp_sb = msb;
      env.scoreboard = msb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = msb;
    endfunction

    task run();
      am_amp_carrier big;
      am_amp_sub target;
      env.watchdog_cycles = 1_800_000;
      big = add_carrier(ODU3);
      target = add_sub(big, ODU2, pick_ppm(0));
      repeat (6) void'(add_sub(big, ODU1, pick_ppm(subs.size())));
      void'(add_direct(ODU2, 8, pick_ppm(7), 0));
      void'(add_direct(ODU0, 1, pick_ppm(8), 0));
      msb.watch.watched[target.entry.ctx] = 1;
      rounds = new(env, msb, msb.watch, target.entry, CFG_ENABLE | CFG_PM_SINK);
      rounds.hold_frames = am_maint_rounds::PERSIST + 3;
      bring_up_amp(REG_ID, ID_VALUE);
      env.reg_write(REG_LOOH_CFG, am_maint_rounds::PERSIST);
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * target.entry.ctx), rounds.cfg);
      env.wait_frames(SETTLE_FRAMES);
      begin_measure();
      touch(target.entry.ctx);
      make_strict(target.entry.ctx);
      rounds.one_round(3);
      env.wait_frames(20);
      rounds.one_round(1);
      env.wait_frames(40);
      rounds.report();
      finish_amp();
    endtask
  endclass

  // EGR_MAINT ON A DIRECT CONTEXT
  // EGR_MAINT takes effect at the context's next egress frame start and lasts
  // whole frames, and its pattern replaces the egress words in place like
  // ODU-AIS, over every word but bytes 0 to 6 of each frame start. Every
  // egress word of the target is the word due or its pattern, with the frame
  // start flag where the word due starts a frame, the pattern starts within
  // EFFECT_CYCLES of the write and ends within as many of its removal, and
  // nothing between is data. A frame that mixes data and pattern is an error
  // (+FRAME_RULE=0 only counts them).
  class am_egr_maint_test extends am_verify_test;
    localparam int unsigned EFFECT_CYCLES = 2000;
    localparam int unsigned HOLD_FRAMES = 4;
    am_tb_maint_scoreboard msb;
    am_tb_maint_watch watch;
    am_top_context target;
    bit [31:0] cfg;
    int unsigned partial_total;

    function new(am_tb_env env);
      super.new(env);
      msb = new();
      watch = msb.watch;
      env.scoreboard = msb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = msb;
      partial_total = 0;
    endfunction

    task one_round(int unsigned code);
      string name;
      longint unsigned written;
      longint unsigned removed;
      longint unsigned words_on;
      longint unsigned pattern_at_off;
      longint unsigned partial_before;
      longint unsigned pattern_before;
      longint unsigned limit;
      int c;
      c = target.ctx;
      name = code_name(code);
      watch.new_round(c);
      partial_before = watch.partial_frames[am_tb_scoreboard::EGRESS][c];
      pattern_before = watch.pattern_words[am_tb_scoreboard::EGRESS][c];

      // SIGNAL ON IN THE MIDDLE OF AN EGRESS FRAME
      wait_frame_position(am_tb_scoreboard::EGRESS, target, 150, 330);
      note($sformatf("egress %s written at word %0d", name,
                     msb.next_seq[am_tb_scoreboard::EGRESS][c] % ODU_WORDS));
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * c), cfg | (32'(code) << CFG_EGR_MAINT));
      written = env.cycle_count;
      limit = written + longint'((HOLD_FRAMES + 2) * lo_frame_cycles(target));
      while (env.cycle_count < limit &&
             (watch.first_pattern_frame[am_tb_scoreboard::EGRESS][c] < 0 ||
              watch.last_pattern_frame[am_tb_scoreboard::EGRESS][c] -
              watch.first_pattern_frame[am_tb_scoreboard::EGRESS][c] < int'(HOLD_FRAMES))) begin
        env.wait_frames(1);
      end
      if (watch.first_pattern_frame[am_tb_scoreboard::EGRESS][c] < 0) begin
        abort($sformatf("egress %s: no pattern word", name));
      end
      $display("RESULT egr_maint_%s_onset_cycles %0d in_frame %0d", name,
               watch.first_pattern_cycle[am_tb_scoreboard::EGRESS][c] - written,
               watch.first_pattern_frame[am_tb_scoreboard::EGRESS][c]);
      if (watch.first_pattern_cycle[am_tb_scoreboard::EGRESS][c] - written > EFFECT_CYCLES) begin
        msb.error($sformatf("egress %s: first pattern word %0d cycles after the write", name,
                            watch.first_pattern_cycle[am_tb_scoreboard::EGRESS][c] - written));
      end

      // SIGNAL OFF IN THE MIDDLE OF A FRAME
      wait_frame_position(am_tb_scoreboard::EGRESS, target, 150, 330);
      if (watch.last_data_cycle[am_tb_scoreboard::EGRESS][c] >
          watch.first_pattern_cycle[am_tb_scoreboard::EGRESS][c]) begin
        msb.error($sformatf("egress %s: a data word at cycle %0d inside the signal", name,
                            watch.last_data_cycle[am_tb_scoreboard::EGRESS][c]));
      end
      words_on = watch.pattern_words[am_tb_scoreboard::EGRESS][c];
      note($sformatf("egress %s removed at word %0d", name,
                     msb.next_seq[am_tb_scoreboard::EGRESS][c] % ODU_WORDS));
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * c), cfg);
      removed = env.cycle_count;
      env.wait_cycles(EFFECT_CYCLES);
      pattern_at_off = watch.pattern_words[am_tb_scoreboard::EGRESS][c];
      env.wait_frames(int'(3 * lo_frame_cycles(target) * LINE_RATE / OTU_BEATS) + 2);
      watch.close_all();
      $display("RESULT egr_maint_%s_pattern_words %0d last_one_after_removal_cycles %0d", name,
               pattern_at_off - pattern_before, watch.last_pattern_cycle[am_tb_scoreboard::EGRESS][c] > removed ?
               watch.last_pattern_cycle[am_tb_scoreboard::EGRESS][c] - removed : 0);
      if (watch.pattern_words[am_tb_scoreboard::EGRESS][c] != pattern_at_off) begin
        msb.error($sformatf("egress %s: pattern words more than %0d cycles after the removal", name,
                            EFFECT_CYCLES));
      end
      if (watch.last_data_cycle[am_tb_scoreboard::EGRESS][c] <
          watch.last_pattern_cycle[am_tb_scoreboard::EGRESS][c]) begin
        msb.error($sformatf("egress %s: no data word after the removal", name));
      end
      partial_total += watch.partial_frames[am_tb_scoreboard::EGRESS][c] - partial_before;
      $display("RESULT egr_maint_%s_frames_mixing_data_and_pattern %0d", name,
               watch.partial_frames[am_tb_scoreboard::EGRESS][c] - partial_before);
      if (words_on == pattern_before) msb.error($sformatf("egress %s: no pattern word while it was set", name));
      env.wait_frames(10);
    endtask

    task run();
      int frame_rule;
      env.watchdog_cycles = 1_200_000;
      if (!$value$plusargs("FRAME_RULE=%d", frame_rule)) frame_rule = 1;
      watch.frame_rule[am_tb_scoreboard::EGRESS] = frame_rule != 0;
      target = add_plain(ODU3, 31, 0);
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODUFLEX, 10, 0, flex_nominal(10)));
      repeat (3) void'(add_odu0(0));
      watch.watched[target.ctx] = 1;
      watch.egress_in_place[target.ctx] = 1;
      cfg = CFG_ENABLE;
      bring_up_settled();
      env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * target.ctx), cfg);
      env.wait_frames(20);
      one_round(3);
      one_round(2);
      one_round(1);
      $display("RESULT egr_maint_frames_mixing_data_and_pattern %0d (frame rule %s)", partial_total,
               frame_rule ? "checked" : "counted");
      foreach (plan[i]) begin
        if (plan[i] == target) continue;
        $display("RESULT untouched ctx %0d byte_errors %0d bip_errors %0d", plan[i].ctx,
                 msb.ctx_errors[plan[i].ctx], msb.bip_ctx_errors[plan[i].ctx]);
      end
      finish();
    endtask
  endclass

  // START-UP OF AMP SUB-TRIBUTARIES
  // A sub-tributary starts as ODU-AIS, carries data from its first frame
  // start (its client's word 0), and its receive framer follows the AIS
  // frames, so the first data frame keeps its start flag at egress. Egress
  // must therefore deliver every sub-tributary from word 0, as it does a
  // direct context. The first clients start once every carrier is in force on
  // both ports. Later, sub-tributaries on carrier slots 0 and 1 of both
  // carriers are added to the running carriers by a table switch, and their
  // clients start once the new bank is in force on both ports.
  class am_amp_startup_test extends am_amp_test;
    localparam int unsigned RUN_FRAMES = 60;
    localparam int unsigned ADDED_FRAMES = 160;

    function new(am_tb_env env);
      super.new(env);
    endfunction

    function am_amp_sub add_sub_at(am_amp_carrier carrier, am_odu_kind_e kind, int first);
      am_amp_sub sub;
      int count;
      sub = new();
      sub.carrier = carrier;
      sub.ppm = pick_ppm(subs.size());
      sub.untouched = 1;
      sub.present = 1;
      count = (kind == ODU2) ? 4 : 1;
      for (int s = first; s < first + count; s++) begin
        if (carrier.used[s]) $fatal(1, "carrier slot %0d of ctx %0d taken twice", s, carrier.ctx);
        carrier.used[s] = 1;
        sub.carrier_slots.push_back(s);
      end
      sub.entry = new();
      sub.entry.ctx = free_context();
      sub.entry.kind = kind;
      sub.entry.slots = sub.carrier_slots;
      sub.entry.port = 0;
      sub.entry.client = env.add_client(sub.entry.ctx, kind, sub.ppm);
      jc.target[sub.entry.ctx] = am_tb_amp_geometry::target(kind, carrier.kind);
      subs.push_back(sub);
      $display("RESULT sub ctx %0d kind %s carrier %0d carrier_slots %p ppm %0.0f", sub.entry.ctx,
               kind.name(), carrier.ctx, sub.carrier_slots, sub.ppm);
      return sub;
    endfunction

    // Words lost at egress before the first one delivered, against none
    function void check_start(am_top_context entry, string what, int unsigned carrier_slot);
      am_tb_scoreboard sb;
      longint unsigned lost;
      sb = env.scoreboard;
      lost = sb.skipped_frames[entry.ctx] * ODU_WORDS + sb.lost_words[am_tb_scoreboard::EGRESS][entry.ctx];
      $display("RESULT startup %s ctx %0d carrier_slot %0d egress_words %0d lost_at_start %0d",
               what, entry.ctx, carrier_slot, sb.words[am_tb_scoreboard::EGRESS][entry.ctx], lost);
      if (sb.words[am_tb_scoreboard::EGRESS][entry.ctx] == 0) begin
        sb.error($sformatf("%s ctx %0d: no egress word", what, entry.ctx));
      end else if (lost != 0) begin
        sb.error($sformatf("%s ctx %0d (carrier slot %0d): egress starts at seq %0d, %0d words lost at start-up",
                           what, entry.ctx, carrier_slot, lost, lost));
      end
    endfunction

    task run();
      am_amp_carrier big;
      am_amp_carrier compact;
      int first_added;
      env.watchdog_cycles = longint'((SETTLE_FRAMES + ADDED_FRAMES + RUN_FRAMES + 900) * OTU_BEATS /
                                     LINE_RATE);
      big = add_carrier(ODU3);
      compact = add_carrier(ODU2);
      void'(add_sub_at(big, ODU1, 0));
      void'(add_sub_at(big, ODU1, 2));
      void'(add_sub_at(big, ODU2, 4));
      void'(add_sub_at(big, ODU1, 9));
      void'(add_sub_at(compact, ODU1, 0));
      void'(add_sub_at(compact, ODU1, 3));
      void'(add_direct(ODU0, 1, pick_ppm(0), 0));
      void'(add_direct(ODU1, 2, pick_ppm(1), 0));
      void'(add_direct(ODU2, 8, pick_ppm(2), 0));
      bring_up_amp(REG_ID, ID_VALUE);

      // The clients have just started and no word has left yet
      foreach (subs[i]) begin
        for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.expect_zero[s][subs[i].entry.ctx] = 1;
      end
      foreach (directs[i]) begin
        for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.expect_zero[s][directs[i].ctx] = 1;
      end
      env.wait_frames(SETTLE_FRAMES);

      // ADDED TO RUNNING CARRIERS
      first_added = subs.size();
      void'(add_sub_at(big, ODU1, 1));
      void'(add_sub_at(big, ODU1, 3));
      void'(add_sub_at(compact, ODU1, 1));
      note("sub-tributaries added on carrier slots 1 and 3 of the ODU3 and 1 of the ODU2");
      change_tables(2'b11);
      for (int i = first_added; i < subs.size(); i++) begin
        env.scoreboard.lenient[subs[i].entry.ctx] = 1;
        start(subs[i].entry);
      end
      env.wait_frames(ADDED_FRAMES);
      pm_tick();
      begin_measure();
      env.wait_frames(RUN_FRAMES);
      pm_tick();
      env.wait_cycles(4000);
      foreach (subs[i]) check_start(subs[i].entry, "sub", subs[i].carrier_slots[0]);
      foreach (directs[i]) check_start(directs[i], "direct", 0);
      finish_amp();
    endtask
  endclass

  // RANDOM DATA ON THE SELECTED PORT, AGAINST THE MISSED-FRAME RULE
  // Every context is forced onto port 1, which then receives random words
  // three times. Each random frame is a missed frame, so neither it nor the
  // frame before reaches egress. The one residual is a first random frame
  // whose MFAS matches by chance, after which up to one ODU4 frame of the
  // restart frame's words of each context can reach egress. Foreign words
  // are therefore bounded per context and round by one ODU4 frame's share of
  // its slots, and a word of another context is never allowed.
  class am_prot_random_test extends am_verify_test;
    localparam int unsigned ROUNDS = 3;

    function new(am_tb_env env);
      super.new(env);
    endfunction

    function int unsigned frame_share(am_top_context entry);
      return (entry.slots.size() * PAYLOAD_WORDS + SLOTS - 1) / SLOTS;
    endfunction

    task force_all(int unsigned command);
      foreach (plan[i]) env.reg_write(REG_SNC_COMMAND + 16'(16 * plan[i].ctx), 32'(command));
    endtask

    task selected_all(int port, string when);
      bit [31:0] status;
      foreach (plan[i]) begin
        env.reg_read(REG_SNC_STATUS + 16'(16 * plan[i].ctx), status);
        if (status[4] != port[0]) begin
          env.scoreboard.error($sformatf("%s: ctx %0d SNC_STATUS %08h, expected port %0d", when,
                                         plan[i].ctx, status, port));
        end
      end
    endtask

    // Until no selector shows a defect or SF on either port, because SF-P
    // refuses FS. A context's copy on a recovered port fails until its LO
    // frame is found again, which CTX_SF does not show for the other port.
    task wait_both_clean(string when);
      bit [31:0] status;
      bit pending;
      for (int f = 0; f < 400; f++) begin
        pending = 0;
        foreach (plan[i]) begin
          env.reg_read(REG_SNC_STATUS + 16'(16 * plan[i].ctx), status);
          if (status[9:6] != 0) pending = 1;
        end
        if (!pending) return;
        env.wait_frames(1);
      end
      abort($sformatf("%s: a selector still shows a defect 400 frames on", when));
    endtask

    // Every egress may jump once or carry AIS while selectors move
    task allow_moves(bit allowed);
      set_ais_allowed(allowed);
      if (allowed) begin
        foreach (plan[i]) env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, plan[i].ctx);
      end
    endtask

    task one_round(int round);
      longint unsigned start_words[CONTEXTS];
      int unsigned total;

      // ALL ON PORT 1
      wait_both_clean($sformatf("round %0d", round));
      // A command is refused while SNC_STATUS still shows the request of the
      // command cleared, so FS waits for the next visit of every selector.
      allow_moves(1);
      force_all(0);
      env.wait_cycles(500);
      force_all(2);
      env.wait_frames(60);
      selected_all(1, $sformatf("round %0d forced", round));
      allow_moves(0);
      env.wait_frames(20);

      // RANDOM DATA ON PORT 1
      env.wait_cycles($urandom_range(600));
      note($sformatf("round %0d: port 1 receives random data", round));
      foreach (plan[i]) begin
        start_words[plan[i].ctx] = env.scoreboard.foreign_words[plan[i].ctx];
        env.scoreboard.foreign_allowed[plan[i].ctx] = 1;
      end
      allow_moves(1);
      set_link(1, LINK_GARBAGE);
      env.wait_frames(60);
      foreach (plan[i]) env.scoreboard.foreign_allowed[plan[i].ctx] = 0;
      selected_all(0, $sformatf("round %0d random data", round));
      total = 0;
      foreach (plan[i]) begin
        longint unsigned words;
        words = env.scoreboard.foreign_words[plan[i].ctx] - start_words[plan[i].ctx];
        total += int'(words);
        $display("RESULT round%0d ctx %0d foreign_words %0d bound %0d", round, plan[i].ctx, words,
                 frame_share(plan[i]));
        if (words > frame_share(plan[i])) begin
          env.scoreboard.error($sformatf(
                               "round %0d ctx %0d: %0d foreign words at egress, the residual allows %0d",
                               round, plan[i].ctx, words, frame_share(plan[i])));
        end
      end
      $display("RESULT round%0d foreign_words_total %0d", round, total);

      // PORT 1 BACK, SELECTORS KEPT ON PORT 0
      force_all(1);
      set_link(1, LINK_CLEAN);
      wait_port_bank(1);
      wait_relock($sformatf("round %0d", round));
      env.wait_frames(40);
      allow_moves(0);
      env.wait_frames(20);
    endtask

    task run();
      env.watchdog_cycles = 2_000_000;
      void'(add_plain(ODU3, 31, 0));
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODU2E, 8, 0));
      void'(add_plain(ODUFLEX, 12, 0, flex_nominal(12)));
      void'(add_plain(ODU1, 2, 0));
      repeat (2) void'(add_odu0(0));
      bring_up_settled();
      for (int r = 0; r < int'(ROUNDS); r++) one_round(r);
      force_all(0);
      finish();
    endtask
  endclass

  // RESET IN MID-TRAFFIC
  // rst_n falls between clock edges while the lines and both LO streams carry
  // traffic and an ingress word is on offer. It is held for one edge in the
  // first round and a random number in the second. The AXI4-Lite master keeps
  // its valids low in reset, as the protocol asks. From the first edge of
  // reset to the second edge after rst_n rises, no ready of ingress or
  // AXI4-Lite and no line transmit valid may be high. In the first cycle after
  // rst_n rises an AXI4-Lite write (IRQ_MASK), a read (ID) and the ingress
  // word are on offer, and each must complete normally: the write lands, the
  // read returns ID, the ingress word is taken. The tables are then loaded
  // again and every context must run strict.
  class am_reset_test extends am_verify_test;
    localparam int unsigned RESETTLE_FRAMES = 150;
    int unsigned active_edges;
    int unsigned egress_valid_edges;
    int unsigned reset_edges;
    bit in_reset;
    int unsigned synchronizer_edges;

    function new(am_tb_env env);
      super.new(env);
      active_edges = 0;
      egress_valid_edges = 0;
      reset_edges = 0;
      in_reset = 0;
      synchronizer_edges = 0;
    endfunction

    // The two-stage synchronizer keeps the logic in reset for the first two
    // edges after rst_n rises, so those edges are checked too.
    task watch_reset();
      forever begin
        @(posedge env.ctl_vif.clk);
        if (!in_reset && synchronizer_edges == 0) continue;
        if (!in_reset) synchronizer_edges--;
        reset_edges++;
        if (env.ing_vif.tready || env.axil.vif.awready || env.axil.vif.wready ||
            env.axil.vif.arready || env.line_vif[0].tx_valid || env.line_vif[1].tx_valid) begin
          active_edges++;
          if (active_edges <= 3) begin
            env.scoreboard.error($sformatf(
                                 "edge %0d of reset or synchronizer: ing_tready %0b awready %0b wready %0b arready %0b tx_valid %0b%0b",
                                 reset_edges, env.ing_vif.tready, env.axil.vif.awready,
                                 env.axil.vif.wready, env.axil.vif.arready,
                                 env.line_vif[1].tx_valid, env.line_vif[0].tx_valid));
          end
        end
        if (env.egr_vif.tvalid) egress_valid_edges++;
      end
    endtask

    task one_reset(int round, int unsigned edges, bit [31:0] mask_value);
      bit [31:0] value;
      bit aw_done;
      bit w_done;
      bit ar_done;
      bit b_done;
      bit r_done;
      bit ing_done;
      bit ing_offered;
      int unsigned cycles;
      int unsigned aw_at;
      int unsigned ar_at;
      int unsigned ing_at;
      bit [31:0] read_data;
      note($sformatf("reset %0d: %0d edges in mid-traffic", round, edges));

      // ASSERTED BETWEEN EDGES, WITH AN INGRESS WORD ON OFFER
      // The word is not taken in reset, so it is still on offer when rst_n rises.
      do @(negedge env.ctl_vif.clk); while (!env.ing_vif.tvalid);
      env.ctl_vif.rst_n = 1'b0;
      in_reset = 1;
      for (int p = 0; p < PORTS; p++) begin
        env.starve_check[p] = 0;
        env.monitor[p].restart();
      end
      env.scoreboard.resync_all();
      env.tables.clear();
      set_ais_allowed(1);
      repeat (edges) @(posedge env.ctl_vif.clk);

      // RELEASED, THE FIRST CYCLE AFTER CARRIES A WRITE, A READ AND AN INGRESS WORD
      @(negedge env.ctl_vif.clk);
      env.ctl_vif.rst_n = 1'b1;
      in_reset = 0;
      synchronizer_edges = 2;
      ing_offered = env.ing_vif.tvalid;
      env.axil.vif.awaddr <= REG_IRQ_MASK;
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.wdata <= mask_value;
      env.axil.vif.wstrb <= 4'hF;
      env.axil.vif.wvalid <= 1'b1;
      env.axil.vif.bready <= 1'b1;
      env.axil.vif.araddr <= REG_ID;
      env.axil.vif.arvalid <= 1'b1;
      env.axil.vif.rready <= 1'b1;
      aw_done = 0;
      w_done = 0;
      ar_done = 0;
      b_done = 0;
      r_done = 0;
      ing_done = !ing_offered;
      aw_at = 0;
      ar_at = 0;
      ing_at = 0;
      cycles = 0;
      while (!(aw_done && w_done && ar_done && b_done && r_done && ing_done) && cycles < 2000) begin
        @(posedge env.ctl_vif.clk);
        cycles++;
        if (!aw_done && env.axil.vif.awready) begin
          aw_done = 1;
          aw_at = cycles;
          env.axil.vif.awvalid <= 1'b0;
        end
        if (!w_done && env.axil.vif.wready) begin
          w_done = 1;
          env.axil.vif.wvalid <= 1'b0;
        end
        if (!ar_done && env.axil.vif.arready) begin
          ar_done = 1;
          ar_at = cycles;
          env.axil.vif.arvalid <= 1'b0;
        end
        if (aw_done && w_done && !b_done && env.axil.vif.bvalid) begin
          b_done = 1;
          if (env.axil.vif.bresp != 2'b00) begin
            env.scoreboard.error($sformatf("reset %0d: first write response %0d", round,
                                           env.axil.vif.bresp));
          end
          env.axil.vif.bready <= 1'b0;
        end
        if (ar_done && !r_done && env.axil.vif.rvalid) begin
          r_done = 1;
          read_data = env.axil.vif.rdata;
          env.axil.vif.rready <= 1'b0;
        end
        if (!ing_done && env.ing_vif.tvalid && env.ing_vif.tready) begin
          ing_done = 1;
          ing_at = cycles;
        end
      end
      $display("RESULT reset%0d_edges %0d first_access_aw_taken %0d ar_taken %0d ingress_taken %0d (edges after rst_n rose)",
               round, edges, aw_at, ar_at, ing_at);
      if (!(aw_done && w_done && b_done)) abort($sformatf("reset %0d: first write not done", round));
      if (!(ar_done && r_done)) abort($sformatf("reset %0d: first read not done", round));
      if (!ing_offered) abort($sformatf("reset %0d: no ingress word on offer", round));
      if (!ing_done) abort($sformatf("reset %0d: first ingress word never taken", round));
      if (read_data != ID_VALUE) begin
        env.scoreboard.error($sformatf("reset %0d: first read of ID gave %08h", round, read_data));
      end
      env.reg_read(REG_IRQ_MASK, value);
      $display("RESULT reset%0d_irq_mask %08h written %08h", round, value, mask_value);
      if (value != (mask_value & 32'h001F_FFFF)) begin
        env.scoreboard.error($sformatf("reset %0d: IRQ_MASK reads %08h after the first write of %08h",
                                       round, value, mask_value));
      end
      env.reg_write(REG_IRQ_MASK, 32'd0);

      // TABLES AGAIN, THEN STRICT
      set_lenient(1);
      bring_up();
      env.wait_frames(RESETTLE_FRAMES);
      wait_relock($sformatf("reset %0d", round));
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(40);
      check_defects($sformatf("after reset %0d", round));
    endtask

    task run();
      env.watchdog_cycles = 1_800_000;
      fork
        watch_reset();
      join_none
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODUFLEX, 12, 1, flex_nominal(12)));
      void'(add_plain(ODU1, 2, 0));
      void'(add_odu0(0));
      bring_up_settled();
      env.wait_frames(30);
      one_reset(0, 1, 32'h0015_5555);
      env.wait_frames($urandom_range(40, 5));
      one_reset(1, $urandom_range(60, 8), 32'h000A_AAAA);
      $display("RESULT reset_edges %0d active_during_reset %0d egress_valid_during_reset %0d",
               reset_edges, active_edges, egress_valid_edges);
      finish();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "maint_direct" || name == "maint_sub" || name == "egr_maint" ||
        name == "sub_startup" || name == "random_select" || name == "reset";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_maint_direct_test maint_test;
    am_maint_sub_test maint_sub_test;
    am_egr_maint_test egr_test;
    am_amp_startup_test startup_test;
    am_prot_random_test random_test;
    am_reset_test reset_test;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "maint_direct": begin
        maint_test = new(env);
        maint_test.run();
      end
      "maint_sub": begin
        maint_sub_test = new(env);
        maint_sub_test.run();
      end
      "egr_maint": begin
        egr_test = new(env);
        egr_test.run();
      end
      "sub_startup": begin
        startup_test = new(env);
        startup_test.run();
      end
      "random_select": begin
        random_test = new(env);
        random_test.run();
      end
      "reset": begin
        reset_test = new(env);
        reset_test.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
