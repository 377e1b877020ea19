package am_top_prot_jc_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_jc_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_SNC_CONFIG = 16'h6000;  // + 16 per context
  localparam bit [15:0] REG_SNC_HOLD = 16'h6004;
  localparam bit [15:0] REG_SNC_STATE = 16'h6800;
  localparam bit [15:0] REG_SNC_SWITCH_COUNT = 16'h680C;
  localparam bit [15:0] REG_CTX_JC_ERRORS = 16'h5008;
  localparam int unsigned IRQ_JC_ERROR = 10;
  localparam int unsigned IRQ_PROT_SWITCH = 17;

  // SNC_STATUS fields
  localparam int unsigned STATE_SELECTED = 4;
  localparam int unsigned STATE_WTR = 5;
  localparam int unsigned STATE_SF_W = 6;
  localparam int unsigned STATE_SF_P = 7;
  localparam int unsigned STATE_DEFECT_W = 8;
  localparam int unsigned STATE_DEFECT_P = 9;
  localparam int unsigned STATE_HOLDOFF_W = 10;

  // Frame tick spacing, the latest declaration after the hold-off and the
  // longest visit gap, in cycles
  localparam real TICK_CYCLES = 525.5;
  localparam longint unsigned DECLARE_LATE_CYCLES = 432;
  localparam longint unsigned VISIT_GAP_CYCLES = 214;

  // RECEIVER MODEL THAT DATES EACH MULTIFRAME WITHOUT CM
  class am_snc_jc_receiver extends am_tb_line_monitor;
    am_tb_env env;
    longint unsigned lost_cycle[CONTEXTS];

    function new(am_tb_env env, am_tb_tables tables, am_tb_scoreboard scoreboard);
      super.new(0, tables, scoreboard);
      this.env = env;
      foreach (lost_cycle[c]) lost_cycle[c] = 0;
    endfunction

    virtual function void process_frame(bit aligned_both_ends);
      longint unsigned lost_before[CONTEXTS];
      foreach (lost_before[c]) lost_before[c] = cm_lost[c];
      super.process_frame(aligned_both_ends);
      foreach (lost_before[c]) if (cm_lost[c] != lost_before[c]) lost_cycle[c] = env.cycle_count;
    endfunction
  endclass

  // WHAT THE SELECTOR SHOWS WHILE THE COPY ON WORKING HAS NO CM
  class am_snc_jc_watch;
    bit rise_seen;
    longint unsigned rise;
    longint unsigned rise_earlier;
    bit fall_seen;
    longint unsigned fall;
    longint unsigned fall_earlier;
    bit declared_seen;
    longint unsigned declared;
    longint unsigned declared_earlier;
    bit [3:0] declared_request;
    bit declared_selected;
    bit moved_seen;
    bit holdoff_seen;
    bit sf_p_seen;
    bit ctx_sf_on_working;  // CTX_SF set while working is selected and failed
    int unsigned reads_on_protection;  // reads with the defect on working after the move
    int unsigned ctx_sf_on_protection;
    int unsigned reads;

    function new();
      rise_seen = 0;
      fall_seen = 0;
      declared_seen = 0;
      moved_seen = 0;
      holdoff_seen = 0;
      sf_p_seen = 0;
      ctx_sf_on_working = 0;
      reads_on_protection = 0;
      ctx_sf_on_protection = 0;
      reads = 0;
      declared_request = 4'd0;
      declared_selected = 0;
    endfunction
  endclass

  // A JC ERROR ON WORKING AGAINST A SHORT AND A LONG HOLD-OFF
  class am_snc_jc_test extends am_top_test;
    localparam int unsigned SETTLE_FRAMES = 100;
    localparam int unsigned SHORT_HOLD = 30;
    localparam int unsigned LONG_HOLD = 100;
    localparam int unsigned ARM_FRAMES = 4 * MF_FRAMES;
    localparam int unsigned AFTER_FRAMES = 60;
    localparam real DEFECT_SLACK_FRAMES = 2.0;

    am_jc_channel faults;
    am_jc_scoreboard sb;
    am_snc_jc_receiver model;
    am_tb_scoreboard model_sb;
    am_top_context target[2];
    int unsigned hold_off[2];
    int unsigned gaps_base[CONTEXTS];
    int unsigned jumps_base[CONTEXTS];

    function new(am_tb_env env);
      super.new(env);
      sb = new();
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
      faults = new(env.channel[0].delay, env.monitor[0]);
      env.channel[0] = faults;
      model_sb = new();
      model = new(env, env.tables, model_sb);
      model.receiver_rules = 1;
      model.check_fec = 0;
    endfunction

    function longint unsigned frame_cycles(real frames);
      return longint'(frames * real'(OTU_BEATS) / LINE_RATE);
    endfunction

    function real frames_of(longint signed cycles);
      return real'(cycles) / TICK_CYCLES;
    endfunction

    function bit [15:0] snc_reg(bit [15:0] base, int c);
      return base + 16'(16 * c);
    endfunction

    function am_top_context add_fixed(am_odu_kind_e kind, int first, int count, int port,
                                      bit [31:0] nominal, real ppm);
      am_top_context entry;
      int c;
      entry = new();
      do c = $urandom_range(CONTEXTS - 1); while (used_ctx[c]);
      used_ctx[c] = 1;
      entry.ctx = c;
      entry.kind = kind;
      entry.nominal = nominal;
      for (int s = first; s < first + count; s++) begin
        used_slot[s] = 1;
        entry.slots.push_back(s);
      end
      entry.port = port;
      entry.client = env.add_client(c, kind, ppm, nominal);
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", c, kind.name(),
               count, first, port, ppm);
      return entry;
    endfunction

    function void strict(int c);
      sb.lenient[c] = 0;
      sb.ais_allowed[c] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) sb.resync_context(s, c);
    endfunction

    // SELECTOR MODEL
    // The copy on working fails for the one multiframe without Cm, which
    // spans 80 frame ticks. The visit that first finds the defect starts the
    // hold-off, and 79 more ticks are counted while it lasts.
    function am_tb_prot_selector predict(int unsigned hold, output int declared_tick);
      am_tb_prot_selector selector;
      selector = new();
      selector.hold_off_frames = hold;
      selector.revertive = 0;
      selector.visit(0);
      selector.defect[0] = 1;
      selector.visit(0);
      declared_tick = -1;
      for (int tick = 1; tick < MF_FRAMES; tick++) begin
        selector.visit(1);
        if (selector.sf[0] && declared_tick < 0) declared_tick = tick;
      end
      selector.defect[0] = 0;
      selector.visit(1);
      return selector;
    endfunction

    // One status read of the target, then its CTX_SF bit
    task poll(int c, am_snc_jc_watch watch, ref longint unsigned previous);
      bit [31:0] state;
      bit [31:0] failed;
      longint unsigned now;
      env.reg_read(snc_reg(REG_SNC_STATE, c), state);
      now = env.cycle_count;
      env.reg_read(REG_CTX_SF + 16'(4 * (c / 32)), failed);
      watch.reads++;
      if (state[STATE_DEFECT_W]) begin
        if (!watch.rise_seen) begin
          watch.rise_seen = 1;
          watch.rise = now;
          watch.rise_earlier = previous;
        end
        if (state[STATE_HOLDOFF_W]) watch.holdoff_seen = 1;
        if (!state[STATE_SELECTED] && failed[c%32]) watch.ctx_sf_on_working = 1;
        if (state[STATE_SELECTED]) begin
          watch.reads_on_protection++;
          if (failed[c%32]) watch.ctx_sf_on_protection++;
        end
      end else if (watch.rise_seen && !watch.fall_seen) begin
        watch.fall_seen = 1;
        watch.fall = now;
        watch.fall_earlier = previous;
      end
      if (state[STATE_SF_W] && !watch.declared_seen) begin
        watch.declared_seen = 1;
        watch.declared = now;
        watch.declared_earlier = previous;
        watch.declared_request = state[3:0];
        watch.declared_selected = state[STATE_SELECTED];
      end
      if (state[STATE_SELECTED]) watch.moved_seen = 1;
      if (state[STATE_SF_P]) watch.sf_p_seen = 1;
      previous = now;
    endtask

    // ONE CASE
    task run_case(int t, string name);
      am_top_context entry;
      am_jc_case hit;
      am_snc_jc_watch watch;
      am_tb_prot_selector expected;
      int c;
      int declared_tick;
      bit [31:0] value;
      bit [31:0] port_errors[PORTS];
      bit [31:0] ctx_errors;
      bit [31:0] switches;
      longint unsigned lost_base;
      longint unsigned model_errors;
      longint unsigned ais_base;
      longint unsigned foreign_base;
      int unsigned gap_base;
      int unsigned byte_base;
      int unsigned bip_base;
      int unsigned moves_base;
      longint unsigned limit;
      longint unsigned previous;
      longint unsigned low;
      longint unsigned high;
      int unsigned slots;
      int unsigned skew_words;
      int unsigned gap_count;
      int gap;
      int unsigned hold;
      entry = target[t];
      c = entry.ctx;
      hold = hold_off[t];
      slots = entry.slots.size();
      expected = predict(hold, declared_tick);
      note($sformatf("%s: ctx %0d (first slot %0d), hold-off %0d frames, model %s on port %0d after %0d switch",
                     name, c, entry.lowest_slot(), hold, expected.request.name(),
                     expected.selected, expected.switches));

      // BASELINE
      for (int p = 0; p < PORTS; p++) read_counter(p, COUNTER_JC, port_errors[p]);
      env.reg_read(REG_CTX_JC_ERRORS + 16'(16 * c), ctx_errors);
      env.reg_read(snc_reg(REG_SNC_SWITCH_COUNT, c), switches);
      env.reg_write(REG_IRQ_STATUS, (32'h1 << IRQ_JC_ERROR) | (32'h1 << IRQ_PROT_SWITCH));
      lost_base = model.cm_lost[c];
      model_errors = model.jc_ctx_errors[c];
      ais_base = sb.ais_words[am_tb_scoreboard::EGRESS][c];
      foreign_base = sb.foreign[am_tb_scoreboard::EGRESS][c];
      gap_base = sb.gaps[c].size();
      byte_base = sb.ctx_errors[c];
      bip_base = sb.bip_ctx_errors[c];
      moves_base = sb.switches[c];
      sb.lenient[c] = 1;
      sb.ais_allowed[c] = 1;
      sb.switch_expected[c] = expected.switches != 0;

      // TWO BITS OF JC2 AND JC3 ON WORKING
      hit = new(name, HIT_DOUBLE, t, 0);
      hit.bits = am_jc_test::two_bits();
      limit = env.cycle_count + frame_cycles(ARM_FRAMES);
      faults.arm(hit, entry.lowest_slot());
      while (!hit.hit && env.cycle_count < limit) env.wait_cycles(100);
      faults.armed = null;
      if (!hit.hit) begin
        verdict(name, 0, $sformatf("no JC frame of ctx %0d with a Cm step", c));
        strict(c);
        return;
      end
      $display("RESULT %s ctx %0d hit cycle %0d cm %0d step %0d bits %06h", name, c, hit.hit_cycle,
               hit.cm, hit.step, hit.bits);

      // SELECTOR THROUGH THE MULTIFRAME WITHOUT CM
      watch = new();
      previous = env.cycle_count;
      limit = hit.hit_cycle + frame_cycles(2 * MF_FRAMES - entry.lowest_slot() + 12);
      while (!watch.fall_seen && env.cycle_count < limit) poll(c, watch, previous);
      $display("RESULT %s reads %0d rise %0d fall %0d declared %0d (cycles, the read before each: %0d %0d %0d)",
               name, watch.reads, watch.rise, watch.fall, watch.declared, watch.rise_earlier,
               watch.fall_earlier, watch.declared_earlier);
      verdict(name, watch.rise_seen && watch.fall_seen,
              $sformatf("DEFECT_W of ctx %0d rose %0b and fell %0b", c, watch.rise_seen,
                        watch.fall_seen));
      if (!watch.rise_seen || !watch.fall_seen) begin
        strict(c);
        return;
      end

      // THE MODEL'S MULTIFRAME
      verdict(name, model.jc_ctx_errors[c] - model_errors == 1 && model.cm_lost[c] - lost_base == 1,
              $sformatf("the receiver model finds %0d JC errors and starts %0d multiframes without Cm",
                        model.jc_ctx_errors[c] - model_errors, model.cm_lost[c] - lost_base));
      verdict(name, watch.rise + frame_cycles(1) >= model.lost_cycle[c] &&
                  watch.rise_earlier <= model.lost_cycle[c] + frame_cycles(3),
              $sformatf("raw defect seen %0.2f to %0.2f frames after the model began the multiframe without Cm",
                        frames_of(longint'(watch.rise_earlier) - longint'(model.lost_cycle[c])),
                        frames_of(longint'(watch.rise) - longint'(model.lost_cycle[c]))));
      verdict(name,
              real'(watch.fall - watch.rise_earlier) >= (real'(MF_FRAMES) - DEFECT_SLACK_FRAMES) * TICK_CYCLES &&
                  real'(watch.fall_earlier - watch.rise) <= (real'(MF_FRAMES) + DEFECT_SLACK_FRAMES) * TICK_CYCLES,
              $sformatf("raw defect on working lasted %0.2f to %0.2f frames, one multiframe is %0d",
                        frames_of(watch.fall_earlier - watch.rise),
                        frames_of(watch.fall - watch.rise_earlier), MF_FRAMES));
      verdict(name, watch.holdoff_seen && !watch.sf_p_seen && watch.ctx_sf_on_working,
              $sformatf("HOLDOFF_W seen %0b, SF_P seen %0b, CTX_SF set on working %0b",
                        watch.holdoff_seen, watch.sf_p_seen, watch.ctx_sf_on_working));

      // DECLARATION AND MOVE
      if (declared_tick >= 0) begin
        low = longint'(real'(hold - 1) * TICK_CYCLES);
        high = longint'(real'(hold) * TICK_CYCLES) + DECLARE_LATE_CYCLES;

        // The defect appeared up to one visit gap before the read ahead of
        // the first one that showed it
        verdict(name, watch.declared_seen &&
                    watch.declared - watch.rise_earlier + VISIT_GAP_CYCLES >= low &&
                    watch.declared_earlier - watch.rise <= high,
                $sformatf("SF_W declared %0d to %0d cycles after the defect was seen (bounds %0d to %0d)",
                          watch.declared_earlier - watch.rise, watch.declared - watch.rise_earlier,
                          low, high));
        verdict(name, watch.declared_selected && watch.declared_request == 4'(PROT_SF),
                $sformatf("the read that shows SF_W has request %0d and port %0d",
                          watch.declared_request, watch.declared_selected));
        verdict(name, watch.reads_on_protection > 0 && watch.ctx_sf_on_protection == 0,
                $sformatf("CTX_SF set in %0d of %0d reads on protection while working was failed",
                          watch.ctx_sf_on_protection, watch.reads_on_protection));
      end else begin
        verdict(name, !watch.declared_seen && !watch.moved_seen,
                $sformatf("a defect of one multiframe inside a hold-off of %0d frames: SF_W seen %0b, moved %0b",
                          hold, watch.declared_seen, watch.moved_seen));
      end

      // AFTER THE DEFECT
      env.wait_frames(4);
      env.reg_read(snc_reg(REG_SNC_STATE, c), value);
      verdict(name, value[3:0] == 4'(expected.request) &&
                  value[STATE_SELECTED] == expected.selected && value[STATE_WTR] == 0 &&
                  value[STATE_DEFECT_P:STATE_SF_W] == 4'b0000,
              $sformatf("SNC_STATUS %03h, model request %s on port %0d", value[11:0],
                        expected.request.name(), expected.selected));
      env.reg_read(snc_reg(REG_SNC_SWITCH_COUNT, c), value);
      verdict(name, value - switches == expected.switches,
              $sformatf("SNC_SWITCHES +%0d (model +%0d)", value - switches, expected.switches));
      env.reg_read(REG_IRQ_STATUS, value);
      verdict(name, value[IRQ_PROT_SWITCH] == (expected.switches != 0) && value[IRQ_JC_ERROR],
              $sformatf("IRQ_STATUS bit 17 %0b, bit 10 %0b (model %0b, 1)", value[IRQ_PROT_SWITCH],
                        value[IRQ_JC_ERROR], expected.switches != 0));
      read_counter(0, COUNTER_JC, value);
      verdict(name, value - port_errors[0] == 1,
              $sformatf("JC errors of port 0 +%0d (model +1)", value - port_errors[0]));
      read_counter(1, COUNTER_JC, value);
      verdict(name, value == port_errors[1],
              $sformatf("JC errors of port 1 +%0d (model +0)", value - port_errors[1]));
      env.reg_read(REG_CTX_JC_ERRORS + 16'(16 * c), value);
      verdict(name, value - ctx_errors == 1,
              $sformatf("JC errors of ctx %0d +%0d (model +1)", c, value - ctx_errors));

      // EGRESS
      // Without a move the gap is the Cm of the lost multiframe. A move
      // resumes from the protection copy near the word it carries at the
      // declaration, H frames into that multiframe, so the gap is H/80 of
      // that Cm within the resume bounds of the interface (F words of
      // egress capacity and D words of receive skew) and a frame of slack.
      env.wait_frames(AFTER_FRAMES);
      gap_count = sb.gaps[c].size() - gap_base;
      gap = (gap_count > 0) ? int'(sb.gaps[c][gap_base]) : 0;
      if (expected.switches == 0) begin
        low  = longint'(hit.cm);
        high = longint'(hit.cm);
      end else begin
        skew_words = slots * ((PORT_SKEW_CYCLES + ((env.channel[0].delay > env.channel[1].delay) ?
            env.channel[0].delay - env.channel[1].delay : env.channel[1].delay - env.channel[0].delay)) /
            SLOTS + 2);
        low = longint'(real'(hit.cm) * real'(hold - 2) / real'(MF_FRAMES)) - skew_words;
        high = longint'(real'(hit.cm) * real'(hold + 2) / real'(MF_FRAMES)) + 20 * slots + 67 + skew_words;
      end
      verdict(name, gap_count == 1 && gap >= int'(low) && gap <= int'(high) &&
                  sb.ais_words[am_tb_scoreboard::EGRESS][c] > ais_base,
              $sformatf("%0d egress gap of %0d words (model %0d to %0d) covered by %0d ODU-AIS words",
                        gap_count, gap, low, high,
                        sb.ais_words[am_tb_scoreboard::EGRESS][c] - ais_base));
      verdict(name, sb.foreign[am_tb_scoreboard::EGRESS][c] == foreign_base &&
                  sb.ctx_errors[c] == byte_base && sb.bip_ctx_errors[c] == bip_base,
              $sformatf("%0d foreign words, %0d byte errors and %0d BIP-8 errors on egress of ctx %0d",
                        sb.foreign[am_tb_scoreboard::EGRESS][c] - foreign_base,
                        sb.ctx_errors[c] - byte_base, sb.bip_ctx_errors[c] - bip_base, c));
      verdict(name, sb.switches[c] - moves_base == expected.switches && sb.switch_errors[c] == 0,
              $sformatf("selector probe moved %0d times (model %0d), %0d resume errors",
                        sb.switches[c] - moves_base, expected.switches, sb.switch_errors[c]));
      sb.switch_expected[c] = 0;
      strict(c);
      gaps_base[c]  = sb.gaps[c].size();
      jumps_base[c] = sb.jumps[c];
    endtask

    // EVERY OTHER CONTEXT AT THE END
    task final_checks();
      longint unsigned foreign;
      int unsigned byte_errors;
      int unsigned bip_errors;
      int unsigned moves;
      string others;
      foreign = 0;
      byte_errors = 0;
      bip_errors = 0;
      moves = 0;
      others = "";
      foreach (sb.foreign[s, c]) foreign += sb.foreign[s][c];
      verdict("all", foreign == 0, $sformatf("%0d foreign words on egress and both lines", foreign));
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        $display("RESULT ctx%0d byte_errors %0d bip_errors %0d egress_ais_words %0d jumps %0d switches %0d",
                 c, sb.ctx_errors[c], sb.bip_ctx_errors[c],
                 sb.ais_words[am_tb_scoreboard::EGRESS][c], sb.jumps[c], sb.switches[c]);
        if (plan[i] == target[0] || plan[i] == target[1]) continue;
        others = {others, $sformatf(" %0d", c)};
        byte_errors += sb.ctx_errors[c];
        bip_errors += sb.bip_ctx_errors[c];
        moves += sb.gaps[c].size() - gaps_base[c] + sb.jumps[c] - jumps_base[c] + sb.switches[c];
      end
      verdict("others", byte_errors == 0 && bip_errors == 0 && moves == 0,
              $sformatf("%0d byte errors, %0d BIP-8 errors and %0d gaps or moves on ctx%s",
                        byte_errors, bip_errors, moves, others));
      verdict("model", model_sb.errors == 0 && model.jc_range_errors == 0,
              $sformatf("the receiver model demaps %0d frames of port 0 with %0d errors", model.frames,
                        model_sb.errors));
    endtask

    task run();
      env.watchdog_cycles = 1_000_000;
      env.sink.stall_percent = 2;
      env.sink.burst_percent_x10 = 0;

      // CONTEXTS
      target[0] = add_fixed(ODUFLEX, 12, 10, 0, am_top_isolation_test::flex_nominal(10), 0.0);
      target[1] = add_fixed(ODUFLEX, 52, 10, 0, am_top_isolation_test::flex_nominal(10), 0.0);
      void'(add_fixed(ODU2, 30, 8, 0, 0, am_jc_test::random_ppm()));
      void'(add_fixed(ODUFLEX, 72, 8, 0, am_top_isolation_test::flex_nominal(8),
                      am_jc_test::random_ppm()));
      void'(add_fixed(ODUFLEX, 64, 6, 1, am_top_isolation_test::flex_nominal(6),
                      am_jc_test::random_ppm()));
      hold_off[0] = SHORT_HOLD;
      hold_off[1] = LONG_HOLD;

      // BRING-UP
      // The receiver model follows port 0 from here, so it has seen whole
      // multiframes and both banks before the first hit
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      bring_up();
      foreach (plan[i]) model_sb.add_stream(plan[i].client.stream, 0);
      faults.rx_view = model;
      foreach (plan[i]) begin
        start(plan[i]);
        sb.lenient[plan[i].ctx] = 1;
      end
      env.wait_frames(SETTLE_FRAMES);
      if (env.monitor[0].offset != 0) abort("line 0 monitor is not at bit offset 0");
      foreach (plan[i]) strict(plan[i].ctx);

      // SELECTORS OF THE TARGETS
      // Target A is 1+1 and target B SNC/P on TCM2 with its overhead engine
      // context disabled, so the only defect term of either is the copy's
      // server failure. Both are non-revertive and lose their lockout here.
      env.track_switches = 1;
      env.reg_write(snc_reg(REG_SNC_CONFIG, target[0].ctx), 32'h0);
      env.reg_write(snc_reg(REG_SNC_CONFIG, target[1].ctx), 32'h1 | (32'd2 << 1));
      for (int t = 0; t < 2; t++) begin
        env.reg_write(snc_reg(REG_SNC_HOLD, target[t].ctx), hold_off[t]);
        env.reg_write(snc_reg(REG_SNC_COMMAND, target[t].ctx), 32'(PROT_CMD_CLEAR));
      end
      env.wait_frames(4);
      for (int t = 0; t < 2; t++) begin
        bit [31:0] value;
        env.reg_read(snc_reg(REG_SNC_STATE, target[t].ctx), value);
        verdict("start", value[11:0] == 12'h000,
                $sformatf("ctx %0d SNC_STATUS %03h before the hit, NR on working", target[t].ctx,
                          value[11:0]));
      end
      foreach (plan[i]) begin
        gaps_base[plan[i].ctx]  = sb.gaps[plan[i].ctx].size();
        jumps_base[plan[i].ctx] = sb.jumps[plan[i].ctx];
      end

      // CASES
      run_case(0, "short_holdoff");
      run_case(1, "long_holdoff");

      // END
      final_checks();
      check_defects("end");
      $display("RESULT checks %0d failed %0d jc_bits_hit %0d", checks, failures, faults.jc_bits_hit);
      model.report("model");
      finish();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "snc_jc_holdoff";
  endfunction

  task automatic run(am_tb_env env);
    am_snc_jc_test test;
    test = new(env);
    test.run();
  endtask
endpackage
