package am_top_drain_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;

  localparam int unsigned IRQ_JC = 10;
  localparam int unsigned LOS_CYCLES = 64;
  localparam int unsigned OUTAGE_CYCLES = 4_000;
  localparam int unsigned SETTLE_FRAMES = 100;
  localparam int unsigned CLEAN_FRAMES = 20;
  localparam int unsigned RESUME_FRAMES = 300;  // bound on the wait for data after an event
  localparam int unsigned AFTER_FRAMES = 20;  // strict run after the resume
  localparam int unsigned HIT_FRAMES = 2 * MF_FRAMES;
  localparam int unsigned NOTE_WORDS = 3;

  // CHANNEL THAT HITS ONE JC
  // Once armed, two bits of JC2 and JC3 are flipped in the next frame that
  // carries the JC of the context. The base class spoils the codewords of the
  // rows hit, so the decoder passes the bits and the JC is lost.
  class am_drain_channel extends am_tb_overhead_channel;
    bit armed;
    int unsigned slot;
    bit [15:0] bits;
    bit hit;
    int unsigned cm;  // as sent in the frame hit
    longint unsigned hit_cycle;

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay, monitor);
      armed = 0;
      slot = 0;
      bits = '0;
      hit = 0;
      cm = 0;
      hit_cycle = 0;
    endfunction

    function void arm(int unsigned first_slot, bit [15:0] mask);
      slot = first_slot;
      bits = mask;
      hit = 0;
      armed = 1;
    endfunction

    virtual function bit [15:0] jc23_bits(int unsigned index, bit [15:0] sent);
      if (!armed || index != slot) return 16'd0;
      armed = 0;
      hit = 1;
      cm = int'(sent);
      hit_cycle = now_cycle;
      return bits;
    endfunction
  endclass

  // EGRESS OF ONE CONTEXT ACROSS AN EVENT
  // Splits the egress stream of the watched context at its first ODU-AIS word
  // after the event is armed: the last data word before it, and every data
  // word after it.
  class am_drain_scoreboard extends am_tb_scoreboard;
    int watched;
    bit armed;
    bit ais_seen;
    bit resumed;
    int last_before;  // -1 for none
    int first_after;
    int min_after;
    longint unsigned last_before_cycle;
    longint unsigned ais_cycle;
    longint unsigned resume_cycle;
    int unsigned ais_words_event;
    int unsigned ais_after_resume;
    int unsigned data_after;

    function new();
      super.new();
      watched = -1;
      arm_event();
      armed = 0;
    endfunction

    function void arm_event();
      armed = 1;
      ais_seen = 0;
      resumed = 0;
      last_before = -1;
      first_after = -1;
      min_after = -1;
      last_before_cycle = 0;
      ais_cycle = 0;
      resume_cycle = 0;
      ais_words_event = 0;
      ais_after_resume = 0;
      data_after = 0;
    endfunction

    function void egress_word(logic [WORD_BITS-1:0] data, longint unsigned now);
      logic [LANE_BITS-1:0] id_lane;
      int seq;
      if (is_ais(data)) begin
        ais_words_event++;
        if (!ais_seen) begin
          ais_seen = 1;
          ais_cycle = now;
          $display("NOTE %0t: egress ctx %0d: ODU-AIS from cycle %0d, after seq %0d (cycle %0d)",
                   $time, watched, now, last_before, last_before_cycle);
        end else if (resumed) begin
          ais_after_resume++;
          if (ais_after_resume == 1) begin
            $display("NOTE %0t: egress ctx %0d: ODU-AIS again at cycle %0d", $time, watched, now);
          end
        end
        return;
      end
      id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
      seq = int'(id_lane[55:24]);
      if (!ais_seen) begin
        last_before = seq;
        last_before_cycle = now;
        return;
      end
      data_after++;
      if (!resumed) begin
        resumed = 1;
        first_after = seq;
        min_after = seq;
        resume_cycle = now;
      end
      if (seq < min_after) min_after = seq;
      if (data_after <= NOTE_WORDS) begin
        $display("NOTE %0t: egress ctx %0d: seq %0d at cycle %0d, after ODU-AIS", $time, watched,
                 seq, now);
      end
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      if (sink == EGRESS && armed && int'(ctx) == watched) egress_word(data, now);
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction
  endclass

  // BUFFERED WORDS AHEAD OF ODU-AIS
  // One ODU2 on 8 slots is held on port 0 by lockout, with both looped ports
  // locked. A loss of signal on port 0 and then a lost JC must each leave the
  // context's buffered words ahead of the ODU-AIS, and the data after the
  // ODU-AIS must come only from after the event.
  class am_drain_test extends am_top_test;
    am_drain_channel faults;
    am_drain_scoreboard sb;
    am_top_context target;
    int unsigned jumps_base;

    function new(am_tb_env env);
      super.new(env);
      sb = new();
      sb.report_limit = 100;
      env.scoreboard = sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = sb;
      faults = new(env.channel[0].delay, env.monitor[0]);
      env.channel[0] = faults;
      env.sink.stall_percent = 2;
      env.sink.burst_percent_x10 = 0;
    endfunction

    static function bit [15:0] two_bits();
      int first;
      int second;
      first = $urandom_range(15);
      do second = $urandom_range(15); while (second == first);
      return (16'h1 << first) | (16'h1 << second);
    endfunction

    function longint unsigned frame_cycles(int unsigned frames);
      return longint'(real'(frames * OTU_BEATS) / LINE_RATE);
    endfunction

    // The event may show ODU-AIS at egress, and the frame-start flag comes back
    // only at the first FAS found, so forward jumps and flags are counted, not
    // failed, until the event is closed
    function void open_event();
      sb.arm_event();
      sb.ais_allowed[target.ctx] = 1;
      sb.lenient[target.ctx] = 1;
      jumps_base = sb.jumps[target.ctx];
    endfunction

    // Until data has run for a while after the ODU-AIS, within a bound
    task wait_resume(string name, longint unsigned from_cycle);
      longint unsigned limit;
      limit = from_cycle + frame_cycles(RESUME_FRAMES);
      while (!sb.resumed && env.cycle_count < limit) env.wait_frames(1);
      if (!sb.resumed) begin
        verdict(name, 0, $sformatf("no data word of ctx %0d within %0d frames after ODU-AIS (%0b)",
                                   target.ctx, RESUME_FRAMES, sb.ais_seen));
        return;
      end
      env.wait_frames(AFTER_FRAMES);
    endtask

    function void close_event(string name);
      int unsigned jumps;
      jumps = sb.jumps[target.ctx] - jumps_base;
      $display("RESULT %s egress_ais_words %0d data_words_after %0d jumps %0d", name,
               sb.ais_words_event, sb.data_after, jumps);
      verdict(name, sb.ais_after_resume == 0 && jumps == 1,
              $sformatf("%0d forward jumps and %0d ODU-AIS words on egress of ctx %0d after the resume",
                        jumps, sb.ais_after_resume, target.ctx));
      sb.armed = 0;
      sb.ais_allowed[target.ctx] = 0;
      sb.lenient[target.ctx] = 0;
    endfunction

    // LOSS OF SIGNAL ON THE SELECTED PORT
    // Words up to the line position at the return were sent before it, and
    // the monitor lags the line by up to a frame, so this position is a
    // lower bound on the first word that the port received after the return.
    task los_case();
      string name;
      int unsigned before_seq;
      int unsigned return_seq;
      longint unsigned los_cycle;
      longint unsigned return_cycle;
      name = "los";
      open_event();
      before_seq = sb.next_seq[0][target.ctx];
      los_cycle = env.cycle_count;
      set_link(0, LINK_LOS);
      env.wait_cycles(OUTAGE_CYCLES);
      return_seq = sb.next_seq[0][target.ctx];
      return_cycle = env.cycle_count;
      set_link(0, LINK_CLEAN);
      note($sformatf("rx0_valid low from cycle %0d to %0d, line 0 at seq %0d and %0d of ctx %0d",
                     los_cycle, return_cycle, before_seq, return_seq, target.ctx));
      wait_port_bank(0);
      wait_resume(name, return_cycle);
      $display("RESULT los ctx %0d line_seq_at_los %0d line_seq_at_return %0d last_before_ais %0d first_after_ais %0d lowest_after_ais %0d",
               target.ctx, before_seq, return_seq, sb.last_before, sb.first_after, sb.min_after);
      verdict(name, sb.ais_seen && sb.ais_cycle > los_cycle,
              $sformatf("ODU-AIS on egress from cycle %0d, %0d cycles after rx0_valid fell, after seq %0d",
                        sb.ais_cycle, sb.ais_cycle - los_cycle, sb.last_before));
      verdict(name, sb.resumed && sb.min_after >= int'(return_seq),
              $sformatf("after the ODU-AIS the first data word is seq %0d at cycle %0d and the lowest is seq %0d, where words from seq %0d on are the earliest the port can have received after the return",
                        sb.first_after, sb.resume_cycle, sb.min_after, return_seq));
      close_event(name);
    endtask

    // LOST JC ON THE SELECTED PORT
    // The port delivers none of the Cm words of the multiframe that the lost
    // JC governs, so the ODU-AIS must sit exactly in that gap.
    task jc_case();
      string name;
      bit [31:0] errors_before;
      bit [31:0] errors_after;
      bit [31:0] events;
      longint unsigned limit;
      int expected;
      name = "jc";
      read_counter(0, COUNTER_JC, errors_before);
      env.reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_JC);
      open_event();
      faults.arm(target.lowest_slot(), two_bits());
      limit = env.cycle_count + frame_cycles(HIT_FRAMES);
      while (!faults.hit && env.cycle_count < limit) env.wait_cycles(100);
      if (!faults.hit) begin
        faults.armed = 0;
        verdict(name, 0, $sformatf("no JC frame of ctx %0d within %0d frames", target.ctx, HIT_FRAMES));
        close_event(name);
        return;
      end
      note($sformatf("JC of ctx %0d (Cm %0d) hit with bits %04h at cycle %0d", target.ctx, faults.cm,
                     faults.bits, faults.hit_cycle));
      wait_resume(name, faults.hit_cycle);
      read_counter(0, COUNTER_JC, errors_after);
      env.reg_read(REG_IRQ_STATUS, events);
      expected = sb.last_before + 1 + int'(faults.cm);
      $display("RESULT jc ctx %0d cm %0d last_before_ais %0d first_after_ais %0d lowest_after_ais %0d",
               target.ctx, faults.cm, sb.last_before, sb.first_after, sb.min_after);
      verdict(name, errors_after - errors_before == 1 && events[IRQ_JC],
              $sformatf("port 0 counts %0d JC errors, IRQ_STATUS bit 10 %0b",
                        errors_after - errors_before, events[IRQ_JC]));
      verdict(name, sb.ais_seen && sb.resumed && sb.first_after == expected &&
                  sb.min_after == sb.first_after,
              $sformatf("ODU-AIS from cycle %0d after seq %0d, then seq %0d at cycle %0d (lowest %0d), where seq %0d follows the %0d words of the lost multiframe",
                        sb.ais_cycle, sb.last_before, sb.first_after, sb.resume_cycle,
                        sb.min_after, expected, faults.cm));
      close_event(name);
    endtask

    task run();
      int unsigned errors_base;
      longint unsigned ais_base;
      env.watchdog_cycles = 700_000;
      target = add_plain(ODU2, 8, 0);
      sb.watched = target.ctx;
      reset_first();
      bring_up();
      for (int p = 0; p < PORTS; p++) write_port(p, REG_LRX_LOS_CYCLES, LOS_CYCLES);
      start(target);
      sb.lenient[target.ctx] = 1;
      env.wait_frames(SETTLE_FRAMES);
      if (env.monitor[0].offset != 0) abort("line 0 monitor is not at bit offset 0");
      make_strict(target.ctx);
      sb.ais_allowed[target.ctx] = 0;
      errors_base = sb.ctx_errors[target.ctx];
      ais_base = sb.ais_words[am_tb_scoreboard::EGRESS][target.ctx];
      jumps_base = sb.jumps[target.ctx];
      env.wait_frames(CLEAN_FRAMES);
      verdict("clean",
              sb.ctx_errors[target.ctx] == errors_base && sb.jumps[target.ctx] == jumps_base &&
                  sb.ais_words[am_tb_scoreboard::EGRESS][target.ctx] == ais_base,
              $sformatf("ctx %0d at egress seq %0d, %0d errors, %0d jumps and %0d ODU-AIS words in %0d frames",
                        target.ctx, sb.next_seq[am_tb_scoreboard::EGRESS][target.ctx],
                        sb.ctx_errors[target.ctx] - errors_base, sb.jumps[target.ctx] - jumps_base,
                        sb.ais_words[am_tb_scoreboard::EGRESS][target.ctx] - ais_base, CLEAN_FRAMES));
      los_case();
      jc_case();
      $display("RESULT checks %0d failed %0d", checks, failures);
      finish();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "pace_drain";
  endfunction

  task automatic run(am_tb_env env);
    am_drain_test test;
    test = new(env);
    test.run();
  endtask
endpackage
