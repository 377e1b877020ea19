package am_top_jc_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_line_tests::REG_FECD_CFG;
  import am_top_line_tests::COUNTER_SM_BEI;
  import am_top_line_tests::COUNTER_LEVEL_BEI;

  localparam bit [15:0] REG_CTX_LIVE = 16'h5000;  // + 16 per context + 4 per counter
  localparam int unsigned COUNT_JC_CORRECTED = 24;
  localparam int unsigned IRQ_JC = 10;

  typedef enum int {
    HIT_DOUBLE,  // two JC bits, in a multiframe whose Cm steps by the given amount
    HIT_SINGLE,  // one JC bit, in a row that the FEC decoder cannot correct
    HIT_CORRECTABLE,  // one JC bit, in rows that the FEC decoder does not flag
    HIT_FAS  // a run of FAS errors across the JC frame
  } am_jc_hit_e;

  // ONE CASE
  class am_jc_case;
    string name;
    am_jc_hit_e kind;
    int which;  // target 0 or 1
    int want_step;  // 0 asks for any step but none
    bit [23:0] bits;  // {JC1, JC2, JC3} bits flipped
    int unsigned fas_frames;
    int unsigned jc_position;  // JC frame within the FAS run, from 1

    // Filled in by the channel
    bit started;
    bit hit;
    longint unsigned hit_cycle;
    int cm;  // Cm as sent in the JC frame
    int step;  // against the Cm sent one multiframe before

    function new(string name, am_jc_hit_e kind, int which, int want_step = 0);
      this.name = name;
      this.kind = kind;
      this.which = which;
      this.want_step = want_step;
      bits = '0;
      fas_frames = 0;
      jc_position = 0;
      started = 0;
      hit = 0;
      hit_cycle = 0;
      cm = 0;
      step = 0;
    endfunction
  endclass

  // SCOREBOARD THAT ALSO COUNTS FOREIGN WORDS AND EGRESS GAPS
  class am_jc_scoreboard extends am_tb_scoreboard;
    longint unsigned foreign[SINKS][CONTEXTS];  // another identity, or a word never written
    int unsigned gaps[CONTEXTS][$];  // forward jumps on egress, in words

    function new();
      super.new();
      foreach (foreign[s, c]) foreign[s][c] = 0;
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      logic [LANE_BITS-1:0] id_lane;
      int unsigned seq;
      if (ctx < CONTEXTS && streams[ctx] != null && !is_ais(data)) begin
        id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
        seq = id_lane[55:24];
        if (id_lane[63:56] != 8'(8'h80 | ctx) || seq >= streams[ctx].next_seq) begin
          foreign[sink][ctx]++;
        end else if (sink == EGRESS && started[sink][ctx] && seq > next_seq[sink][ctx]) begin
          gaps[ctx].push_back(seq - next_seq[sink][ctx]);
        end
      end
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction
  endclass

  // CHANNEL THAT HITS THE JC OF ONE CONTEXT
  // The Cm as sent is read from JC1 and JC2 of every frame, so a hit can wait
  // for the multiframe in which the far end changes it. Bits of JC1 are
  // decided at the frame start, before the step is known.
  class am_jc_channel extends am_tb_overhead_channel;
    am_jc_case armed;
    int unsigned slot;
    int cm_seen[MF_FRAMES];
    bit cm_known[MF_FRAMES];
    int last_step[MF_FRAMES];
    int unsigned jc_seen[MF_FRAMES];

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay, monitor);
      armed = null;
      slot = 0;
      foreach (cm_known[i]) begin
        cm_known[i] = 0;
        cm_seen[i] = 0;
        last_step[i] = 0;
        jc_seen[i] = 0;
      end
    endfunction

    function void arm(am_jc_case entry, int unsigned first_slot);
      armed = entry;
      slot  = first_slot;
    endfunction

    virtual function void frame_begins(int unsigned index);
      if (armed == null || armed.kind != HIT_FAS || armed.started) return;
      if (index != (slot + MF_FRAMES - (armed.jc_position - 1)) % MF_FRAMES) return;
      repeat (armed.fas_frames) begin
        am_tb_frame_fault fault;
        fault = new();
        fault.fas = 1;
        plan.push_back(fault);
      end
      armed.started = 1;
    endfunction

    virtual function bit [7:0] jc1_bits(int unsigned index);
      if (armed == null || armed.kind != HIT_SINGLE || armed.bits[23:16] == 0) return 8'd0;
      if (armed.started || index != slot) return 8'd0;
      armed.started = 1;
      return armed.bits[23:16];
    endfunction

    virtual function bit [15:0] jc23_bits(int unsigned index, bit [15:0] cm);
      bit known;
      int step;
      known = cm_known[index];
      step = int'(cm) - cm_seen[index];
      cm_seen[index] = int'(cm);
      cm_known[index] = 1;
      last_step[index] = step;
      jc_seen[index]++;
      if (armed == null || index != slot || armed.hit) return 16'd0;
      if (armed.started) begin
        record(cm, step);
        return 16'd0;
      end
      if (!known || armed.kind == HIT_FAS || armed.bits[15:0] == 0) return 16'd0;
      if (armed.want_step != 0 && step != armed.want_step) return 16'd0;
      if (armed.want_step == 0 && step == 0) return 16'd0;
      armed.started = 1;
      record(cm, step);
      return armed.bits[15:0];
    endfunction

    function void record(bit [15:0] cm, int step);
      armed.cm = int'(cm);
      armed.step = step;
      armed.hit = 1;
      armed.hit_cycle = now_cycle;
    endfunction
  endclass

  // CHANNEL THAT HITS JC1 TO JC3 IN ONE FRAME
  // Rows are not spoiled, so the hit reaches the receiver only through a
  // decoder in bypass. A hit with JC1 bits takes the next JC frame of the
  // target, whatever its Cm step.
  class am_jc_bypass_channel extends am_jc_channel;
    bit jc1_sent;

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay, monitor);
      spoil_jc_rows = 0;
      jc1_sent = 0;
    endfunction

    virtual function bit [7:0] jc1_bits(int unsigned index);
      if (armed == null || armed.kind == HIT_FAS || armed.want_step != 0) return 8'd0;
      if (armed.started || index != slot || armed.bits[23:16] == 0) return 8'd0;
      armed.started = 1;
      jc1_sent = 1;
      return armed.bits[23:16];
    endfunction

    virtual function bit [15:0] jc23_bits(int unsigned index, bit [15:0] cm);
      bit [15:0] mask;
      mask = super.jc23_bits(index, cm);
      if (!jc1_sent) return mask;
      jc1_sent = 0;
      return (armed != null) ? armed.bits[15:0] : 16'd0;
    endfunction
  endclass

  // JC LOSS AND CORRECTION ON THE SELECTED PORT
  class am_jc_test extends am_top_test;
    localparam int unsigned SETTLE_FRAMES = 100;
    localparam int unsigned CASE_SETTLE_FRAMES = 80;  // after the multiframe without Cm
    localparam int unsigned WINDOW_FRAMES = 40;
    localparam int unsigned STEP_ATTEMPTS = 4;
    localparam int unsigned ARM_FRAMES = 4 * MF_FRAMES;
    localparam real IDEAL_TOLERANCE = 2.0;

    am_jc_channel faults;
    am_jc_scoreboard sb;
    am_tb_line_monitor model;
    am_tb_scoreboard model_sb;
    am_top_context target[2];
    bit busy[2];
    int unsigned gaps_due[2];
    int unsigned gaps_base[CONTEXTS];  // egress gaps and jumps from bring-up
    int unsigned jumps_base[CONTEXTS];

    // Counts at the last scan check, registers and model
    bit [31:0] base_errors;
    bit [31:0] base_corrected;
    bit [31:0] base_oof;
    bit [31:0] base_ctx[2];
    longint unsigned model_errors;
    longint unsigned model_corrected;
    longint unsigned model_oof;
    longint unsigned model_held;
    longint unsigned model_ctx[2];

    function new(am_tb_env env);
      super.new(env);
      sb = new();
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
      faults = new(env.channel[0].delay, env.monitor[0]);
      env.channel[0] = faults;
      model_sb = new();
      model = new(0, env.tables, model_sb);
      model.receiver_rules = 1;
      model.check_fec = 0;
      busy[0] = 0;
      busy[1] = 0;
      gaps_due[0] = 0;
      gaps_due[1] = 0;
    endfunction

    function longint unsigned frame_cycles(int unsigned frames);
      return longint'(real'(frames * OTU_BEATS) / LINE_RATE);
    endfunction

    // A context on consecutive slots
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

    static function real random_ppm();
      return real'($urandom_range(200)) - 100.0;
    endfunction

    // Two distinct bits of JC2 and JC3
    static function bit [23:0] two_bits();
      int first;
      int second;
      first = $urandom_range(15);
      do second = $urandom_range(15); while (second == first);
      return (24'h1 << first) | (24'h1 << second);
    endfunction

    function void strict(int c);
      sb.lenient[c] = 0;
      sb.ais_allowed[c] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) sb.resync_context(s, c);
    endfunction

    task wait_until(longint unsigned cycle);
      while (env.cycle_count < cycle) env.wait_cycles(50);
    endtask

    // COUNTS AT THE SCAN
    task read_counts(output bit [31:0] errors, output bit [31:0] corrected, output bit [31:0] oof,
                     output bit [31:0] ctx_errors[2]);
      read_counter(0, COUNTER_JC, errors);
      read_counter(0, COUNT_JC_CORRECTED, corrected);
      read_counter(0, COUNTER_OOF, oof);
      for (int t = 0; t < 2; t++) env.reg_read(REG_CTX_LIVE + 16'(16 * target[t].ctx + 8), ctx_errors[t]);
    endtask

    virtual task take_baseline();
      read_counts(base_errors, base_corrected, base_oof, base_ctx);
      model_errors = model.jc_crc_errors + model.jc_range_errors;
      model_corrected = model.jc_corrected;
      model_oof = model.oof_entries;
      model_held = model.jc_held_back;
      for (int t = 0; t < 2; t++) model_ctx[t] = model.jc_ctx_errors[target[t].ctx];
      env.reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_JC);
    endtask

    // The port checks the JC of a context in its scan after frame 79, that is
    // 79 - FIRST_SLOT frames after the JC frame plus at most 100 cycles
    virtual task check_scan(am_jc_case entry);
      bit [31:0] errors;
      bit [31:0] corrected;
      bit [31:0] oof;
      bit [31:0] ctx_errors[2];
      bit [31:0] events;
      string model_counts;
      longint unsigned due[2];
      longint unsigned expect_errors;
      longint unsigned expect_corrected;
      longint unsigned expect_oof;
      longint unsigned limit;
      int t;
      t = entry.which;
      wait_until(entry.hit_cycle + frame_cycles(MF_FRAMES - 1 - target[t].lowest_slot() + 4));
      expect_errors = model.jc_crc_errors + model.jc_range_errors - model_errors;
      expect_corrected = model.jc_corrected - model_corrected;
      expect_oof = model.oof_entries - model_oof;
      for (int k = 0; k < 2; k++) due[k] = model.jc_ctx_errors[target[k].ctx] - model_ctx[k];
      model_counts = $sformatf("the receiver model finds %0d uncorrectable and %0d corrected JC",
                               expect_errors, expect_corrected);
      // A bit error passes a decoder that is on only in a codeword that it
      // cannot correct, and the receiver takes no correction of a JC from such
      // a row. A decoder in bypass passes it in a row that is not flagged.
      case (entry.kind)
        HIT_DOUBLE, HIT_SINGLE:
        verdict(entry.name, expect_errors == 1 && expect_corrected == 0 && due[t] == 1,
                model_counts);
        HIT_CORRECTABLE:
        verdict(entry.name, expect_errors == 0 && expect_corrected == 1 && due[t] == 0,
                model_counts);
        default:
        verdict(entry.name, expect_errors == 0 && expect_oof == 1 && model.jc_held_back > model_held,
                $sformatf("the receiver model enters OOF %0d times and holds back %0d JC",
                          expect_oof, model.jc_held_back - model_held));
      endcase

      limit = env.cycle_count + frame_cycles(6);
      do begin
        env.reg_read(REG_IRQ_STATUS, events);
        if (events[IRQ_JC] || expect_errors == 0) break;
        env.wait_cycles(100);
      end while (env.cycle_count < limit);
      env.wait_cycles(200);
      read_counts(errors, corrected, oof, ctx_errors);
      env.reg_read(REG_IRQ_STATUS, events);
      verdict(entry.name,
              errors - base_errors == expect_errors && ctx_errors[t] - base_ctx[t] == due[t] &&
                  ctx_errors[1-t] - base_ctx[1-t] == due[1-t] && events[IRQ_JC] == (expect_errors != 0),
              $sformatf("JC errors port 0 +%0d ctx %0d +%0d ctx %0d +%0d, IRQ bit 10 %0b (model +%0d +%0d +%0d, %0b)",
                        errors - base_errors, target[t].ctx, ctx_errors[t] - base_ctx[t],
                        target[1-t].ctx, ctx_errors[1-t] - base_ctx[1-t], events[IRQ_JC],
                        expect_errors, due[t], due[1-t], expect_errors != 0));
      verdict(entry.name, corrected - base_corrected == expect_corrected,
              $sformatf("corrected JC port 0 +%0d (model +%0d)", corrected - base_corrected,
                        expect_corrected));
      if (entry.kind == HIT_FAS) begin
        verdict(entry.name, oof - base_oof == expect_oof,
                $sformatf("OOF entries port 0 +%0d (model +%0d)", oof - base_oof, expect_oof));
      end
      take_baseline();
    endtask

    // EGRESS AFTER THE GOVERNED MULTIFRAME
    // The port delivers no word of the context in the multiframe after the JC
    // frame, so egress skips exactly the Cm sent in that JC and covers the gap
    // with ODU-AIS. After settling the count must hold to an ideal clock.
    task follow(am_jc_case entry, longint unsigned lost_base, longint unsigned ais_base,
                longint unsigned foreign_base, int unsigned gap_base);
      am_top_context entry_ctx;
      longint unsigned lost;
      longint unsigned ais;
      longint unsigned foreign;
      int unsigned gap_count;
      int gap;
      int t;
      real spread;
      t = entry.which;
      entry_ctx = target[t];
      wait_until(entry.hit_cycle + frame_cycles(2 * MF_FRAMES - entry_ctx.lowest_slot() + 4));
      env.wait_frames(CASE_SETTLE_FRAMES);
      lost = model.cm_lost[entry_ctx.ctx] - lost_base;
      ais = sb.ais_words[am_tb_scoreboard::EGRESS][entry_ctx.ctx] - ais_base;
      foreign = sb.foreign[am_tb_scoreboard::EGRESS][entry_ctx.ctx] - foreign_base;
      gap_count = sb.gaps[entry_ctx.ctx].size() - gap_base;
      gap = (gap_count > 0) ? int'(sb.gaps[entry_ctx.ctx][gap_base]) : 0;
      verdict(entry.name, foreign == 0, $sformatf("%0d foreign words on egress of ctx %0d", foreign,
                                                  entry_ctx.ctx));
      verdict(entry.name, lost == 1,
              $sformatf("the receiver model starts %0d multiframes without a Cm", lost));
      gaps_due[t]++;
      verdict(entry.name, gap_count == 1 && gap == entry.cm && ais > 0,
              $sformatf("%0d egress gap of %0d words covered by %0d ODU-AIS words (model %0d words, Cm step %0d)",
                        gap_count, gap, ais, entry.cm, entry.step));

      // IDEAL CLOCK, at every egress word
      strict(entry_ctx.ctx);
      env.pace_meter.clear(entry_ctx.ctx);
      env.pace_meter.start(entry_ctx.ctx, entry_ctx.client.words_per_cycle);
      env.wait_frames(WINDOW_FRAMES);
      env.pace_meter.pause(entry_ctx.ctx);
      spread = env.pace_meter.half_range(entry_ctx.ctx);
      verdict(entry.name, spread <= IDEAL_TOLERANCE,
              $sformatf("ctx %0d within %0.3f words of its ideal clock over %0d frames after settling",
                        entry_ctx.ctx, spread, WINDOW_FRAMES));
      busy[t] = 0;
    endtask

    // EGRESS AFTER A CORRECTED JC
    // The corrected Cm governs the next multiframe, so the context loses no
    // word there. The check waits until that multiframe has left egress.
    task follow_corrected(am_jc_case entry, longint unsigned lost_base, longint unsigned ais_base,
                          longint unsigned foreign_base, int unsigned gap_base);
      am_top_context entry_ctx;
      longint unsigned lost;
      longint unsigned ais;
      longint unsigned foreign;
      int unsigned gap_count;
      int t;
      t = entry.which;
      entry_ctx = target[t];
      wait_until(entry.hit_cycle + frame_cycles(2 * MF_FRAMES - entry_ctx.lowest_slot() + 10));
      lost = model.cm_lost[entry_ctx.ctx] - lost_base;
      ais = sb.ais_words[am_tb_scoreboard::EGRESS][entry_ctx.ctx] - ais_base;
      foreign = sb.foreign[am_tb_scoreboard::EGRESS][entry_ctx.ctx] - foreign_base;
      gap_count = sb.gaps[entry_ctx.ctx].size() - gap_base;
      verdict(entry.name, lost == 0 && gap_count == 0 && ais == 0 && foreign == 0,
              $sformatf("the receiver model starts %0d multiframes without a Cm, egress of ctx %0d shows %0d gaps, %0d ODU-AIS words and %0d foreign words",
                        lost, entry_ctx.ctx, gap_count, ais, foreign));
      busy[t] = 0;
    endtask

    // Waits for the JC frame of the target and for the step, within ARM_FRAMES
    task wait_hit(am_jc_case entry);
      longint unsigned limit;
      limit = env.cycle_count + frame_cycles(ARM_FRAMES);
      faults.arm(entry, target[entry.which].lowest_slot());
      while (!entry.hit && env.cycle_count < limit) env.wait_cycles(100);
    endtask

    // Extra client words raise the ingress fill, so the mapper raises Cm for
    // the multiframe it decides next. The words are held back again once the
    // JC is sent, which leaves the client on its own clock.
    task wait_step_up(am_jc_case entry);
      am_top_context entry_ctx;
      int unsigned slot;
      int unsigned seen;
      int size;
      entry_ctx = target[entry.which];
      slot = entry_ctx.lowest_slot();
      size = 8;
      for (int attempt = 0; attempt < STEP_ATTEMPTS && !entry.hit; attempt++) begin
        seen = faults.jc_seen[slot];
        while (faults.jc_seen[slot] == seen) env.wait_cycles(50);
        env.wait_frames(2);
        entry_ctx.client.pending += size;
        faults.arm(entry, slot);
        seen = faults.jc_seen[slot];
        while (faults.jc_seen[slot] == seen) env.wait_cycles(50);
        entry_ctx.client.credit -= real'(size);
        $display("RESULT %s attempt %0d extra_words %0d cm_step %0d", entry.name, attempt, size,
                 faults.last_step[slot]);
        if (entry.hit) break;
        faults.armed = null;
        size += 4 * (entry.want_step - faults.last_step[slot]);
        if (size < 4) size = 4;
        if (size > 16) size = 16;
      end
    endtask

    task run_case(am_jc_case entry);
      am_top_context entry_ctx;
      longint unsigned lost_base;
      longint unsigned ais_base;
      longint unsigned foreign_base;
      int unsigned gap_base;
      int t;
      t = entry.which;
      entry_ctx = target[t];
      while (busy[t]) env.wait_frames(1);
      note($sformatf("%s on ctx %0d (first slot %0d)", entry.name, entry_ctx.ctx,
                     entry_ctx.lowest_slot()));
      lost_base = model.cm_lost[entry_ctx.ctx];
      ais_base = sb.ais_words[am_tb_scoreboard::EGRESS][entry_ctx.ctx];
      foreign_base = sb.foreign[am_tb_scoreboard::EGRESS][entry_ctx.ctx];
      gap_base = sb.gaps[entry_ctx.ctx].size();
      if (entry.kind != HIT_CORRECTABLE) begin
        sb.lenient[entry_ctx.ctx] = 1;
        sb.ais_allowed[entry_ctx.ctx] = 1;
      end

      if (entry.kind == HIT_DOUBLE && entry.want_step == 2) wait_step_up(entry);
      else wait_hit(entry);
      faults.armed = null;
      if (!entry.hit) begin
        verdict(entry.name, 0, $sformatf("no JC frame of ctx %0d with a Cm step of %0d", entry_ctx.ctx,
                                         entry.want_step));
        strict(entry_ctx.ctx);
        return;
      end
      $display("RESULT %s ctx %0d cycle %0d cm %0d step %0d bits %06h fas_frames %0d", entry.name,
               entry_ctx.ctx, entry.hit_cycle, entry.cm, entry.step, entry.bits, entry.fas_frames);
      check_scan(entry);
      busy[t] = 1;
      fork
        begin
          if (entry.kind == HIT_CORRECTABLE) begin
            follow_corrected(entry, lost_base, ais_base, foreign_base, gap_base);
          end else begin
            follow(entry, lost_base, ais_base, foreign_base, gap_base);
          end
        end
      join_none
    endtask

    // EVERY CONTEXT AT THE END
    task final_checks();
      bit [31:0] value[2];
      longint unsigned foreign;
      longint unsigned byte_errors[2];
      longint unsigned bip_errors[2];
      int unsigned moves;
      string others;
      bit others_ok;
      bit targets_ok;
      foreign = 0;
      byte_errors = '{0, 0};
      bip_errors = '{0, 0};
      moves = 0;
      foreach (sb.foreign[s, c]) foreign += sb.foreign[s][c];
      verdict("all", foreign == 0, $sformatf("%0d foreign words on egress and both lines", foreign));
      others = "";
      others_ok = 1;
      targets_ok = 1;
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        $display("RESULT ctx%0d byte_errors %0d bip_errors %0d egress_ais_words %0d jumps %0d", c,
                 sb.ctx_errors[c], sb.bip_ctx_errors[c], sb.ais_words[am_tb_scoreboard::EGRESS][c],
                 sb.jumps[c]);
        if (c == target[0].ctx || c == target[1].ctx) begin
          byte_errors[1] += sb.ctx_errors[c];
          bip_errors[1] += sb.bip_ctx_errors[c];
          continue;
        end
        others = {others, $sformatf(" %0d", c)};
        byte_errors[0] += sb.ctx_errors[c];
        bip_errors[0] += sb.bip_ctx_errors[c];
        moves += sb.gaps[c].size() - gaps_base[c] + sb.jumps[c] - jumps_base[c];
      end
      others_ok = byte_errors[0] == 0 && bip_errors[0] == 0 && moves == 0;
      targets_ok = byte_errors[1] == 0 && bip_errors[1] == 0;
      verdict("others", others_ok, $sformatf("%0d byte errors, %0d BIP-8 errors and %0d gaps on ctx%s",
                                             byte_errors[0], bip_errors[0], moves, others));
      for (int t = 0; t < 2; t++) begin
        if (sb.gaps[target[t].ctx].size() - gaps_base[target[t].ctx] != gaps_due[t]) targets_ok = 0;
      end
      verdict("targets", targets_ok,
              $sformatf("%0d byte errors, %0d BIP-8 errors and %0d and %0d egress gaps (model %0d and %0d) on ctx %0d and %0d",
                        byte_errors[1], bip_errors[1], sb.gaps[target[0].ctx].size() - gaps_base[target[0].ctx],
                        sb.gaps[target[1].ctx].size() - gaps_base[target[1].ctx], gaps_due[0],
                        gaps_due[1], target[0].ctx, target[1].ctx));
      verdict("model", model_sb.errors == 0 && model.jc_range_errors == 0,
              $sformatf("the receiver model demaps %0d frames of port 0 with %0d errors", model.frames,
                        model_sb.errors));
      read_counter(1, COUNTER_JC, value[0]);
      read_counter(1, COUNT_JC_CORRECTED, value[1]);
      verdict("port1", value[0] == 0 && value[1] == 0,
              $sformatf("port 1 counts %0d JC errors and %0d corrected JC", value[0], value[1]));
    endtask

    // Contexts, bring-up and the first baseline
    task start_up();
      env.sink.stall_percent = 2;
      env.sink.burst_percent_x10 = 0;

      // CONTEXTS
      // The first slots of the other contexts lie more than 6 frames from
      // those of the targets, so no FAS run reaches their JC.
      target[0] = add_fixed(ODUFLEX, 12, 10, 0, am_top_isolation_test::flex_nominal(10), 0.0);
      target[1] = add_fixed(ODUFLEX, 52, 10, 0, am_top_isolation_test::flex_nominal(10), 0.0);
      void'(add_fixed(ODU2, 30, 8, 0, 0, random_ppm()));
      void'(add_fixed(ODUFLEX, 72, 8, 0, am_top_isolation_test::flex_nominal(8), random_ppm()));
      void'(add_fixed(ODUFLEX, 64, 6, 1, am_top_isolation_test::flex_nominal(6), random_ppm()));

      // BRING-UP
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      bring_up();
      foreach (plan[i]) begin
        start(plan[i]);
        sb.lenient[plan[i].ctx] = 1;
      end
      env.wait_frames(SETTLE_FRAMES);
      if (env.monitor[0].offset != 0) abort("line 0 monitor is not at bit offset 0");
      foreach (plan[i]) strict(plan[i].ctx);
      foreach (plan[i]) model_sb.add_stream(plan[i].client.stream, 0);
      faults.rx_view = model;
      env.wait_frames(4);
      foreach (plan[i]) begin
        gaps_base[plan[i].ctx]  = sb.gaps[plan[i].ctx].size();
        jumps_base[plan[i].ctx] = sb.jumps[plan[i].ctx];
      end
      take_baseline();
    endtask

    task wrap_up();
      while (busy[0] || busy[1]) env.wait_frames(1);
      final_checks();
      check_defects("end");
      $display("RESULT checks %0d failed %0d fas_frames_hit %0d jc_bits_hit %0d", checks, failures,
               faults.fas_hit, faults.jc_bits_hit);
      model.report("model");
      finish();
    endtask

    task run();
      am_jc_case cases[$];
      am_jc_case entry;
      env.watchdog_cycles = 1_300_000;
      start_up();

      // CASES
      entry = new("double_step_up", HIT_DOUBLE, 0, 1);
      entry.bits = two_bits();
      cases.push_back(entry);
      entry = new("double_step_down", HIT_DOUBLE, 1, -1);
      entry.bits = two_bits();
      cases.push_back(entry);
      entry = new("single_jc1", HIT_SINGLE, 0);
      entry.bits = 24'h1 << (16 + $urandom_range(7));
      cases.push_back(entry);
      entry = new("single_jc23", HIT_SINGLE, 1);
      entry.bits = 24'h1 << $urandom_range(15);
      cases.push_back(entry);
      entry = new("double_step_two", HIT_DOUBLE, 0, 2);
      entry.bits = two_bits();
      cases.push_back(entry);
      entry = new("fas_5", HIT_FAS, 1);
      entry.fas_frames = 5;
      entry.jc_position = 5;
      cases.push_back(entry);
      entry = new("fas_7", HIT_FAS, 0);
      entry.fas_frames = 7;
      entry.jc_position = 6;
      cases.push_back(entry);
      foreach (cases[i]) run_case(cases[i]);
      wrap_up();
    endtask
  endclass

  // JC CORRECTION WITH THE DECODER OF PORT 0 IN BYPASS
  // Single bits reach the demapper in rows that the decoder does not flag.
  // The receiver model behind the channel also reads the ODU4 overhead, so it
  // gives the BIP-8 errors and BEI that each hit costs.
  class am_jc_bypass_test extends am_jc_test;
    localparam int unsigned PORT_COUNTERS = 25;
    localparam int unsigned LINE_SETTLE_FRAMES = 10;

    am_jc_bypass_channel open_faults;
    am_tb_ohm_monitor far_view;
    bit [31:0] line_base[PORTS][PORT_COUNTERS];
    longint unsigned bip_base[2];  // SM and PM
    longint unsigned bei_base[2];

    function new(am_tb_env env);
      super.new(env);
      open_faults = new(faults.delay, env.monitor[0]);
      faults = open_faults;
      env.channel[0] = open_faults;
      far_view = new(0, env.tables, model_sb);
      far_view.receiver_rules = 1;
      far_view.check_fec = 0;
      model = far_view;
    endfunction

    task read_line(output bit [31:0] value[PORTS][PORT_COUNTERS]);
      for (int p = 0; p < PORTS; p++) begin
        for (int k = 0; k < PORT_COUNTERS; k++) read_counter(p, k, value[p][k]);
      end
    endtask

    virtual task take_baseline();
      super.take_baseline();
      read_line(line_base);
      for (int v = 0; v < 2; v++) begin
        bip_base[v] = far_view.bip_mismatch[v];
        bei_base[v] = far_view.bei_sum[v];
      end
    endtask

    // Counters that check_line and check_scan judge, and the corrected-byte
    // counts, which the interface leaves open in bypass
    static function bit judged_apart(int p, int unsigned k);
      if (p != 0) return 0;
      return k <= 2 || k == COUNTER_SM_BIP || k == COUNTER_SM_BEI || k == COUNTER_PM_BIP ||
          k == COUNTER_LEVEL_BEI || k == COUNTER_JC || k == COUNT_JC_CORRECTED;
    endfunction

    // ODU4 OVERHEAD AFTER THE HIT
    // BIP-8 covers column 8, so every bit position flipped in an odd number of
    // JC bytes costs one SM and one PM BIP-8 error. Port 0 returns them as BEI
    // on line 0, which brings them back to its own receiver.
    task check_line(am_jc_case entry);
      bit [31:0] now[PORTS][PORT_COUNTERS];
      bit [31:0] delta[PORTS][PORT_COUNTERS];
      longint unsigned bip[2];
      longint unsigned bei[2];
      int unsigned flipped;
      string moved;
      wait_until(entry.hit_cycle + frame_cycles(LINE_SETTLE_FRAMES));
      read_line(now);
      foreach (now[p, k]) delta[p][k] = now[p][k] - line_base[p][k];
      for (int v = 0; v < 2; v++) begin
        bip[v] = far_view.bip_mismatch[v] - bip_base[v];
        bei[v] = far_view.bei_sum[v] - bei_base[v];
      end
      flipped = $countones(entry.bits[23:16] ^ entry.bits[15:8] ^ entry.bits[7:0]);

      verdict(entry.name, bip[0] == flipped && bip[1] == flipped,
              $sformatf("the receiver model finds %0d SM and %0d PM BIP-8 errors for bits %06h (%0d expected)",
                        bip[0], bip[1], entry.bits, flipped));
      verdict(entry.name, delta[0][COUNTER_SM_BIP] == bip[0] && delta[0][COUNTER_PM_BIP] == bip[1],
              $sformatf("port 0 counts %0d SM and %0d PM BIP-8 errors (model %0d and %0d)",
                        delta[0][COUNTER_SM_BIP], delta[0][COUNTER_PM_BIP], bip[0], bip[1]));
      verdict(entry.name, bei[0] == bip[0] && bei[1] == bip[1] &&
                  delta[0][COUNTER_SM_BEI] == bei[0] && delta[0][COUNTER_LEVEL_BEI] == bei[1],
              $sformatf("line 0 returns %0d SM and %0d PM BEI, port 0 counts %0d and %0d",
                        bei[0], bei[1], delta[0][COUNTER_SM_BEI], delta[0][COUNTER_LEVEL_BEI]));

      moved = "";
      foreach (delta[p, k]) begin
        if (delta[p][k] == 0 || judged_apart(p, k)) continue;
        moved = {moved, $sformatf(" (port %0d counter %0d +%0d)", p, k, delta[p][k])};
      end
      verdict(entry.name, moved == "", $sformatf("no other port counter moves%s", moved));
      $display("RESULT %s bypass_fec_corrected_bytes %0d", entry.name, delta[0][COUNTER_FEC_BYTES]);
    endtask

    virtual task check_scan(am_jc_case entry);
      check_line(entry);
      super.check_scan(entry);
    endtask

    task run();
      am_jc_case cases[$];
      am_jc_case entry;
      bit [31:0] value;
      int position;
      env.watchdog_cycles = 1_500_000;
      start_up();

      // BYPASS
      env.reg_write(env.port_reg(0, REG_FECD_CFG), 32'd1);
      env.reg_read(env.port_reg(0, REG_FECD_CFG), value);
      if (value != 32'd1) abort($sformatf("FECD_CFG of port 0 reads %08h after BYPASS", value));
      env.wait_frames(4);
      take_baseline();

      // CASES
      // JC1 bit 7 alone would give a Cm above P, and JC1 bit 4 a Cm in range
      entry = new("single_jc1_bit7", HIT_CORRECTABLE, 0);
      entry.bits = 24'h80_0000;
      cases.push_back(entry);
      entry = new("single_jc2_bit0", HIT_CORRECTABLE, 1);
      entry.bits = 24'h00_0100;
      cases.push_back(entry);
      entry = new("single_jc1_bit4", HIT_CORRECTABLE, 0);
      entry.bits = 24'h10_0000;
      cases.push_back(entry);
      entry = new("single_jc3_bit7", HIT_CORRECTABLE, 1);
      entry.bits = 24'h00_0080;
      cases.push_back(entry);
      entry = new("single_jc2_step_down", HIT_CORRECTABLE, 0, -1);
      entry.bits = 24'h1 << (8 + $urandom_range(7));
      cases.push_back(entry);
      entry = new("single_jc3_step_up", HIT_CORRECTABLE, 1, 1);
      entry.bits = 24'h00_0001;
      cases.push_back(entry);
      entry = new("double_jc23", HIT_DOUBLE, 0, 1);
      entry.bits = two_bits();
      cases.push_back(entry);

      // The same bit of JC1 and JC3 leaves BIP-8 unchanged
      entry = new("double_jc1_jc3", HIT_DOUBLE, 1);
      position = $urandom_range(7);
      entry.bits = (24'h1 << (16 + position)) | (24'h1 << position);
      cases.push_back(entry);
      entry = new("double_jc2", HIT_DOUBLE, 0);
      position = $urandom_range(7);
      entry.bits = (24'h1 << (8 + position)) | (24'h1 << (8 + (position + 1 + $urandom_range(6)) % 8));
      cases.push_back(entry);
      foreach (cases[i]) run_case(cases[i]);

      // END
      far_view.report_overhead("model");
      wrap_up();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "jc_loss" || name == "jc_bypass";
  endfunction

  task automatic run(am_tb_env env);
    am_jc_test test;
    am_jc_bypass_test bypass;
    string name;
    void'($value$plusargs("TEST=%s", name));
    if (name == "jc_bypass") begin
      bypass = new(env);
      bypass.run();
    end else begin
      test = new(env);
      test.run();
    end
  endtask
endpackage
