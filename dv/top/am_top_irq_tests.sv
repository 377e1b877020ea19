package am_top_irq_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_maint_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam bit [15:0] REG_PORT_LEVEL_MODE = 16'h0014;
  localparam bit [15:0] REG_PORT_OHM_CFG = 16'h0018;
  localparam bit [15:0] REG_PORT_LTX_STAT = 16'h001C;
  localparam bit [15:0] REG_PORT_LEVEL_STATUS = 16'h0024;  // + 4 per level
  localparam bit [15:0] REG_PORT_FECD_CFG = 16'h0040;
  localparam bit [15:0] REG_CTX_LIVE = 16'h5000;  // + 16 per context + 4 per counter
  localparam bit [15:0] REG_CTX_LOOH_CFG = 16'h8400;
  localparam bit [31:0] IRQ_ALL = 32'h1F_FFFF;

  // Port counters
  localparam int unsigned COUNT_FEC_CORRECTED = 0;
  localparam int unsigned COUNT_FEC_UNCORRECTABLE = 3;
  localparam int unsigned COUNT_LEVEL_BIP = 6;  // + level
  localparam int unsigned COUNT_LEVEL_BEI = 13;  // + level
  localparam int unsigned COUNT_TX_UNDERRUNS = 20;
  localparam int unsigned COUNT_TX_OVERRUNS = 21;
  localparam int unsigned COUNT_OOF = 22;
  localparam int unsigned COUNT_JC = 23;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_LOF = 0;  // + port
  localparam int unsigned IRQ_LOM = 2;
  localparam int unsigned IRQ_LOS = 4;
  localparam int unsigned IRQ_SF = 6;
  localparam int unsigned IRQ_ING_OVERFLOW = 8;
  localparam int unsigned IRQ_EGR_OVERFLOW = 9;
  localparam int unsigned IRQ_JC = 10;
  localparam int unsigned IRQ_FEC = 11;
  localparam int unsigned IRQ_TX_FIFO = 13;
  localparam int unsigned IRQ_TABLE = 15;
  localparam int unsigned IRQ_TICK = 16;
  localparam int unsigned IRQ_SWITCH = 17;
  localparam int unsigned IRQ_LO = 19;
  localparam int unsigned IRQ_QUEUE = 20;

  // LRX_STATUS bits
  localparam int unsigned LRX_OOF = 0;
  localparam int unsigned LRX_LOF = 1;
  localparam int unsigned LRX_OOM = 2;
  localparam int unsigned LRX_LOM = 3;
  localparam int unsigned LRX_LOS = 4;

  // Defect byte bits
  localparam int unsigned DEFECT_IAE = 1;
  localparam int unsigned DEFECT_BIAE = 0;

  localparam int unsigned LINE_LOM_FRAMES = 8;  // as configure_lines writes it

  // A port failure reaches the selectors of contexts that carry no traffic,
  // which have no command and move to the other port
  localparam bit [31:0] IDLE_SWITCHES = 32'h1 << IRQ_SWITCH;

  // COMMON STEPS
  // An overhead channel on each port, ahead of the receive gearbox
  class am_verify3_test extends am_verify_test;
    am_tb_overhead_channel faults[PORTS];
    time clock_start;
    time clock_period;

    function new(am_tb_env env);
      super.new(env);
      for (int p = 0; p < PORTS; p++) begin
        faults[p] = new(env.channel[p].delay, env.monitor[p]);
        env.channel[p] = faults[p];
      end
      clock_start  = 0;
      clock_period = 1;
    endfunction

    // Edges are counted from the time of one edge and the measured period
    task measure_clock();
      @(posedge env.ctl_vif.clk);
      clock_start = $time;
      @(posedge env.ctl_vif.clk);
      clock_period = $time - clock_start;
    endtask

    function longint unsigned edge_now();
      return longint'(($time - clock_start) / clock_period);
    endfunction

    task read_port(int p, bit [15:0] offset, output bit [31:0] value);
      env.reg_read(env.port_reg(p, offset), value);
    endtask

    task write_port(int p, bit [15:0] offset, bit [31:0] value);
      env.reg_write(env.port_reg(p, offset), value);
    endtask

    task wait_channel(int p);
      while (!faults[p].idle()) env.wait_frames(1);
    endtask

    // Contexts of one port may lose words and send ODU-AIS, never carry a foreign word
    function void loosen_port(int p);
      foreach (plan[i]) begin
        if (plan[i].port != p) continue;
        env.scoreboard.lenient[plan[i].ctx] = 1;
        env.scoreboard.ais_allowed[plan[i].ctx] = 1;
      end
    endfunction

    function void tighten_port(int p);
      foreach (plan[i]) begin
        if (plan[i].port != p) continue;
        env.scoreboard.lenient[plan[i].ctx] = 0;
        env.scoreboard.ais_allowed[plan[i].ctx] = 0;
        for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
          env.scoreboard.resync_context(s, plan[i].ctx);
        end
      end
    endfunction

    function void plan_mfas(int p, int unsigned frames);
      repeat (frames) begin
        am_tb_frame_fault fault;
        fault = new();
        fault.mfas = 1;
        faults[p].plan.push_back(fault);
      end
    endfunction

    task reset_first();
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
    endtask

    // Bring-up with ODUflex contexts, whose short LO frames relock quickly
    task bring_up_flex(int unsigned settle_frames);
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(settle_frames);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
      for (int p = 0; p < PORTS; p++) begin
        if (env.monitor[p].offset != 0) abort($sformatf("line %0d monitor is not at bit offset 0", p));
      end
    endtask
  endclass

  // OOM AND LOM ON PORT 0
  // The channel replaces the MFAS of some frames in a row with a value that is
  // neither due nor the previous one plus one. OOM must follow the fifth such
  // frame, in multiframe the third clean one (the second of two that continue
  // the one before), and LOM the eighth frame start after OOM, LRX_LOM_FRAMES
  // being 8. LOM fails the port, so the contexts of port 0 show CTX_SF and
  // egress sends ODU-AIS for them, line 0 sends SM BDI, and IRQ_STATUS bits 2
  // and 6 are set. OOM alone fails nothing. The context on port 1 is strict
  // throughout. What egress carries for a context during OOM alone is not
  // stated, so port 0 is lenient then, and never carries a foreign word.
  class am_oom_lom_test extends am_verify3_test;
    am_top_context on_port0[$];
    am_top_context on_port1;
    bit [31:0] base[PORTS][24];
    int unsigned window_errors;

    function new(am_tb_env env);
      super.new(env);
      window_errors = 0;
    endfunction

    function void judge(string what, longint unsigned seen_cycle, longint unsigned first,
                        int unsigned due);
      int unsigned frames;
      if (seen_cycle == 0) begin
        env.scoreboard.error($sformatf("%s: never seen", what));
        return;
      end
      frames = faults[0].frames_out(first, seen_cycle);
      $display("RESULT %s after_frames %0d due %0d", what, frames, due);
      if (frames < due || frames > due + 1) begin
        window_errors++;
        env.scoreboard.error($sformatf("%s after %0d frames, due at %0d", what, frames, due));
      end
    endfunction

    task round(string name, int unsigned bad_frames);
      bit [31:0] status;
      bit [31:0] other;
      bit [31:0] ohm;
      bit [31:0] events;
      bit [31:0] failed[3];
      longint unsigned first;
      longint unsigned oom_set;
      longint unsigned oom_clear;
      longint unsigned lom_set;
      longint unsigned lom_clear;
      longint unsigned sf_set;
      longint unsigned sf_clear;
      longint unsigned irq_rise;
      longint unsigned limit;
      longint unsigned ais_before[$];
      longint unsigned bdi_before;
      bit want_oom;
      bit want_lom;
      bit lom_events_cleared;
      bit sf_seen_in_lom;
      int unsigned stray;
      want_oom = bad_frames >= 5;
      want_lom = bad_frames >= 5 + LINE_LOM_FRAMES;
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      env.reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_LOM);
      foreach (on_port0[i]) ais_before.push_back(env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][on_port0[i].ctx]);
      bdi_before = env.monitor[0].sm_bdi_frames;
      if (want_oom) loosen_port(0);

      // MFAS ERRORS
      first = faults[0].frames;
      plan_mfas(0, bad_frames);
      note($sformatf("%s: MFAS errors in %0d frames of port 0", name, bad_frames));
      oom_set = 0;
      oom_clear = 0;
      lom_set = 0;
      lom_clear = 0;
      sf_set = 0;
      sf_clear = 0;
      irq_rise = 0;
      stray = 0;
      lom_events_cleared = 0;
      sf_seen_in_lom = 0;
      limit = env.cycle_count + longint'(real'((bad_frames + 2 * LINE_LOM_FRAMES + 12) * OTU_BEATS) / LINE_RATE);
      while (env.cycle_count < limit) begin
        read_port(0, REG_LRX_STATUS, status);
        read_port(0, REG_OHM_STATUS, ohm);
        read_port(1, REG_LRX_STATUS, other);
        if (env.ctl_vif.irq === 1'b1 && irq_rise == 0) irq_rise = env.cycle_count;
        if (status[LRX_OOM] && oom_set == 0) oom_set = env.cycle_count;
        if (!status[LRX_OOM] && oom_set != 0 && oom_clear == 0) oom_clear = env.cycle_count;
        if (status[LRX_LOM] && lom_set == 0) lom_set = env.cycle_count;
        if (!status[LRX_LOM] && lom_set != 0 && lom_clear == 0) lom_clear = env.cycle_count;
        if (ohm[0] && sf_set == 0) sf_set = env.cycle_count;
        if (!ohm[0] && sf_set != 0 && sf_clear == 0) sf_clear = env.cycle_count;
        if ((status[LRX_OOF] || status[LRX_LOF] || status[LRX_LOS] || other[4:0] != 0) && stray < 4) begin
          stray++;
          env.scoreboard.error($sformatf("%s: LRX_STATUS %08h on port 0 and %08h on port 1", name,
                                         status, other));
        end

        // In the middle of LOM: failed contexts, and both event bits, cleared for the edge to come
        if (lom_set != 0 && lom_clear == 0 && !lom_events_cleared &&
            env.cycle_count > lom_set + 4 * OTU_BEATS) begin
          for (int i = 0; i < 3; i++) env.reg_read(REG_CTX_SF + 16'(4 * i), failed[i]);
          foreach (on_port0[i]) begin
            int c;
            c = on_port0[i].ctx;
            $display("RESULT %s_lom_ctx%0d_ctx_sf %0b", name, c, failed[c/32][c%32]);
            if (!failed[c/32][c%32]) env.scoreboard.error($sformatf("%s: ctx %0d not failed in LOM", name, c));
          end
          if (failed[on_port1.ctx/32][on_port1.ctx%32]) begin
            env.scoreboard.error($sformatf("%s: ctx %0d of port 1 failed", name, on_port1.ctx));
          end
          $display("RESULT %s_lom_line0_sm_bdi %0b", name, env.monitor[0].last_sm_bdi);
          if (!env.monitor[0].last_sm_bdi) env.scoreboard.error($sformatf("%s: line 0 sends no SM BDI in LOM", name));
          env.reg_read(REG_IRQ_STATUS, events);
          $display("RESULT %s_lom_irq_status %08h irq %0b", name, events, env.ctl_vif.irq);
          // The selectors of the contexts that carry no traffic follow the failure too
          if ((events & ~(32'h1 << IRQ_SWITCH)) != ((32'h1 << IRQ_LOM) | (32'h1 << IRQ_SF))) begin
            env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h in LOM, bits 2 and 6 expected", name, events));
          end
          if (env.ctl_vif.irq !== 1'b1) env.scoreboard.error($sformatf("%s: irq low in LOM", name));
          env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
          env.wait_cycles(4);
          if (env.ctl_vif.irq !== 1'b0) env.scoreboard.error($sformatf("%s: irq high after the clear", name));
          lom_events_cleared = 1;
          sf_seen_in_lom = ohm[0];
        end
        env.wait_cycles(8);
      end
      wait_channel(0);

      // STATE CHANGES AGAINST THE FRAMES
      if (want_oom) begin
        judge($sformatf("%s_oom_declared", name), oom_set, first, 5);
        judge($sformatf("%s_oom_cleared", name), oom_clear, first, bad_frames + 3);
      end else if (oom_set != 0) begin
        env.scoreboard.error($sformatf("%s: OOM after %0d MFAS errors", name, bad_frames));
      end
      if (want_lom) begin
        judge($sformatf("%s_lom_declared", name), lom_set, first, 5 + LINE_LOM_FRAMES);
        judge($sformatf("%s_lom_cleared", name), lom_clear, first, bad_frames + 3 + LINE_LOM_FRAMES);
        judge($sformatf("%s_irq_pin_rise", name), irq_rise, first, 5 + LINE_LOM_FRAMES);
        if (sf_set == 0 || sf_set + 4 * OTU_BEATS < lom_set || sf_set > lom_set + 4 * OTU_BEATS) begin
          env.scoreboard.error($sformatf("%s: SERVER_FAIL first seen at cycle %0d, LOM at %0d", name,
                                         sf_set, lom_set));
        end
        if (sf_clear == 0 || sf_clear + 4 * OTU_BEATS < lom_clear ||
            sf_clear > lom_clear + 4 * OTU_BEATS) begin
          env.scoreboard.error($sformatf("%s: SERVER_FAIL cleared at cycle %0d, LOM at %0d", name,
                                         sf_clear, lom_clear));
        end
        if (!sf_seen_in_lom) env.scoreboard.error($sformatf("%s: no SERVER_FAIL in LOM", name));
        $display("RESULT %s_server_fail cycles_after_lom %0d cleared_cycles_after_lom %0d", name,
                 int'(sf_set) - int'(lom_set), int'(sf_clear) - int'(lom_clear));
        $display("RESULT %s_line0_sm_bdi_frames %0d", name, env.monitor[0].sm_bdi_frames - bdi_before);
        foreach (on_port0[i]) begin
          longint unsigned seen;
          seen = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][on_port0[i].ctx] - ais_before[i];
          $display("RESULT %s_ctx%0d_egress_ais_words %0d", name, on_port0[i].ctx, seen);
          if (seen == 0) env.scoreboard.error($sformatf("%s: no ODU-AIS on egress for ctx %0d", name,
                                                        on_port0[i].ctx));
        end
      end else begin
        if (lom_set != 0) env.scoreboard.error($sformatf("%s: LOM after %0d MFAS errors", name, bad_frames));
        if (sf_set != 0) env.scoreboard.error($sformatf("%s: SERVER_FAIL without LOM", name));
        if (irq_rise != 0) env.scoreboard.error($sformatf("%s: irq rose without LOM", name));
      end

      // EVENT BITS AFTER THE ROUND
      // Without LOM nothing may be set. After LOM only the clearing edge of
      // server failure is new, and the LOM bit stays clear.
      env.reg_read(REG_IRQ_STATUS, events);
      $display("RESULT %s_irq_status_after %08h irq %0b", name, events, env.ctl_vif.irq);
      if (events != (want_lom ? (32'h1 << IRQ_SF) : 32'h0) || env.ctl_vif.irq !== 1'b0) begin
        env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h irq %0b after the round", name, events,
                                       env.ctl_vif.irq));
      end
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      env.reg_write(REG_IRQ_ENABLE, 32'h0);

      // RECOVERY
      if (want_oom) begin
        env.wait_frames(4);
        wait_port_bank(0);
        wait_relock(name);
        env.wait_frames(40);
        tighten_port(0);
        env.wait_frames(40);
        check_defects($sformatf("after %s", name));
        foreach (on_port0[i]) begin
          $display("RESULT %s_ctx%0d_jumps %0d", name, on_port0[i].ctx,
                   env.scoreboard.jumps[on_port0[i].ctx]);
        end
      end
    endtask

    task run();
      bit [31:0] value;
      bit [31:0] now[PORTS][24];
      env.watchdog_cycles = 700_000;
      env.sink.stall_percent = 2;
      reset_first();
      on_port0.push_back(add_plain(ODUFLEX, 30, 0, flex_nominal(30)));
      on_port0.push_back(add_plain(ODUFLEX, 10, 0, flex_nominal(10)));
      on_port1 = add_plain(ODUFLEX, 12, 1, flex_nominal(12));
      bring_up_flex(80);
      check_defects("before");
      env.reg_read(env.port_reg(0, REG_LRX_LOM_FRAMES), value);
      if (value != LINE_LOM_FRAMES) env.scoreboard.error($sformatf("LRX_LOM_FRAMES reads %0d", value));
      for (int p = 0; p < PORTS; p++) for (int k = 0; k < 24; k++) read_counter(p, k, base[p][k]);

      round("four", 4);
      round("seven", 7);
      round("lom", 5 + LINE_LOM_FRAMES + 8);

      // COUNTERS
      // Every MFAS hit is one byte error in its codeword, which the decoder
      // corrects. No FAS was touched, so no OOF is counted.
      for (int p = 0; p < PORTS; p++) for (int k = 0; k < 24; k++) read_counter(p, k, now[p][k]);
      $display("RESULT mfas_bytes_hit %0d fec_corrected %0d oof_entries %0d jc_errors %0d", faults[0].mfas_hit,
               now[0][COUNT_FEC_CORRECTED] - base[0][COUNT_FEC_CORRECTED],
               now[0][COUNT_OOF] - base[0][COUNT_OOF], now[0][COUNT_JC] - base[0][COUNT_JC]);
      if (now[0][COUNT_FEC_CORRECTED] - base[0][COUNT_FEC_CORRECTED] != faults[0].mfas_hit) begin
        env.scoreboard.error("port 0 corrected bytes differ from the MFAS bytes hit");
      end
      if (now[0][COUNT_OOF] != base[0][COUNT_OOF] ||
          now[0][COUNT_FEC_UNCORRECTABLE] != base[0][COUNT_FEC_UNCORRECTABLE]) begin
        env.scoreboard.error("port 0 counted OOF or uncorrectable codewords");
      end
      for (int k = 0; k < 24; k++) begin
        if (now[1][k] != base[1][k]) env.scoreboard.error($sformatf("port 1 counter %0d moved", k));
      end
      $display("RESULT oom_lom_window_errors %0d", window_errors);
      finish();
    endtask
  endclass

  // BIAE AND IAE ON ODU4 TCM LEVELS OF PORT 0
  // Port 0 sources and sinks PM, TCM2 and TCM4, with PERSIST_FRAMES 4 and the
  // decoder bypassed, so that the channel's changes reach the sink. The
  // channel writes BEI 1011 into TCM4 frames, and STAT 010 with BIP-8 errors
  // into TCM2 frames. The model behind the channel keeps IAE and BIAE through
  // the persistence and counts the BIP-8 errors and BEI that the sink must
  // count. The frame that declares a defect is the first not counted and the
  // frame that clears it is counted again. Port 0 sends the counted BIP-8
  // errors of TCM2 back as BEI, so the BEI sent on line 0 must add up to them.
  class am_odu4_biae_test extends am_verify3_test;
    localparam int unsigned PERSIST = 4;
    localparam int unsigned TCM_IAE = 2;
    localparam int unsigned TCM_BIAE = 4;
    am_tb_ohm_monitor tx_view;
    am_tb_odu4_sink_model model;
    int unsigned window_errors;

    function new(am_tb_env env);
      am_tb_scoreboard spare;
      super.new(env);
      spare = new();
      tx_view = new(0, env.tables, env.scoreboard);
      env.monitor[0] = tx_view;
      model = new(0, env.tables, spare);
      model.persist = PERSIST;
      faults[0] = new(faults[0].delay, tx_view);
      faults[0].rx_view = model;
      env.channel[0] = faults[0];
      window_errors = 0;
    endfunction

    function void add_frames(int unsigned count, int level, bit set_bei, bit [3:0] bei,
                             bit set_stat, bit [2:0] stat, bit [7:0] bip_mask);
      repeat (count) begin
        am_tb_frame_fault fault;
        fault = new();
        fault.level = level;
        fault.set_bei = set_bei;
        fault.bei = bei;
        fault.set_stat = set_stat;
        fault.stat = stat;
        fault.bip_mask = bip_mask;
        faults[0].plan.push_back(fault);
      end
    endfunction

    // Polls the defect bit of a level while the channel runs its plan, and
    // returns the model's frame count at each change seen
    task watch_defect(int level, int unsigned bit_index, output longint unsigned changes[$]);
      bit [31:0] value;
      bit last;
      longint unsigned quiet;
      last = 0;
      quiet = 0;
      changes.delete();
      while (quiet < 12) begin
        read_port(0, REG_PORT_LEVEL_STATUS + 16'(4 * level), value);
        if (value[bit_index] != last) begin
          last = value[bit_index];
          changes.push_back(model.frames_seen);
        end
        if (faults[0].idle()) quiet++;
        env.wait_cycles(OTU_BEATS / 4);
      end
    endtask

    function void judge_changes(string name, longint unsigned seen[$], longint unsigned due[$]);
      $display("RESULT %s changes_seen %0d due %0d", name, seen.size(), due.size());
      if (seen.size() != due.size()) begin
        window_errors++;
        env.scoreboard.error($sformatf("%s: %0d changes seen, %0d due", name, seen.size(), due.size()));
        return;
      end
      foreach (due[i]) begin
        int offset;
        offset = int'(seen[i]) - int'(due[i]);
        $display("RESULT %s_change%0d frame %0d due %0d", name, i, seen[i], due[i]);
        if (offset < -1 || offset > 2) begin
          window_errors++;
          env.scoreboard.error($sformatf("%s: change %0d seen at frame %0d, due at %0d", name, i,
                                         seen[i], due[i]));
        end
      end
    endfunction

    task read_level_counters(output bit [31:0] value[24]);
      for (int k = 0; k < 24; k++) read_counter(0, k, value[k]);
    endtask

    function void expect_delta(string name, bit [31:0] prior, bit [31:0] later,
                               longint unsigned due);
      $display("RESULT %s counted %0d due %0d", name, later - prior, due);
      if (longint'(later - prior) != due) begin
        env.scoreboard.error($sformatf("%s: %0d counted, %0d due", name, later - prior, due));
      end
    endfunction

    task biae_phase();
      bit [31:0] prior[24];
      bit [31:0] later[24];
      longint unsigned seen[$];
      int unsigned v;
      v = TCM_BIAE + 1;
      read_level_counters(prior);
      note("BEI 1011 on TCM4 of port 0");
      add_frames(6, TCM_BIAE, 1, 4'd5, 0, 0, 0);
      add_frames(PERSIST - 1, TCM_BIAE, 1, 4'b1011, 0, 0, 0);
      add_frames(2, TCM_BIAE, 1, 4'd2, 0, 0, 0);
      add_frames(PERSIST + 3, TCM_BIAE, 1, 4'b1011, 0, 0, 0);
      add_frames(PERSIST + 2, TCM_BIAE, 1, 4'd6, 0, 0, 0);
      repeat (4) begin
        add_frames(1, TCM_BIAE, 1, 4'b1011, 0, 0, 0);
        add_frames(1, TCM_BIAE, 1, 4'd7, 0, 0, 0);
      end
      watch_defect(TCM_BIAE, DEFECT_BIAE, seen);
      env.wait_frames(4);
      read_level_counters(later);
      judge_changes("tcm4_biae", seen, model.biae_changes[v]);
      $display("RESULT tcm4_bei suppressed_by_biae %0d", model.bei_suppressed[v]);
      if (model.bei_suppressed[v] == 0) env.scoreboard.error("the model suppressed no TCM4 BEI");
      expect_delta("tcm4_bei", prior[COUNT_LEVEL_BEI+TCM_BIAE], later[COUNT_LEVEL_BEI+TCM_BIAE],
                   model.bei_counted[v]);
      expect_delta("tcm4_bip", prior[COUNT_LEVEL_BIP+TCM_BIAE], later[COUNT_LEVEL_BIP+TCM_BIAE],
                   model.bip_counted[v]);
      expect_delta("tcm2_bip_in_biae_phase", prior[COUNT_LEVEL_BIP+TCM_IAE],
                   later[COUNT_LEVEL_BIP+TCM_IAE], 0);
      expect_delta("pm_bei_in_biae_phase", prior[COUNT_LEVEL_BEI], later[COUNT_LEVEL_BEI], 0);
    endtask

    task iae_phase();
      bit [31:0] prior[24];
      bit [31:0] later[24];
      longint unsigned seen[$];
      longint unsigned bei_sent;
      int unsigned v;
      v = TCM_IAE + 1;
      read_level_counters(prior);
      bei_sent = tx_view.bei_sum[v];
      note("STAT 010 and BIP-8 errors on TCM2 of port 0");
      add_frames(4, TCM_IAE, 0, 0, 0, 0, 8'h07);
      add_frames(10, -1, 0, 0, 0, 0, 0);
      add_frames(PERSIST - 1, TCM_IAE, 0, 0, 1, STAT_IAE, 8'h00);
      add_frames(5, TCM_IAE, 0, 0, 1, STAT_IAE, 8'h0F);
      add_frames(PERSIST + 1, TCM_IAE, 0, 0, 0, 0, 8'h01);
      watch_defect(TCM_IAE, DEFECT_IAE, seen);
      env.wait_frames(10);
      read_level_counters(later);
      judge_changes("tcm2_iae", seen, model.iae_changes[v]);
      $display("RESULT tcm2_bip suppressed_by_iae %0d", model.bip_suppressed[v]);
      if (model.bip_suppressed[v] == 0) env.scoreboard.error("the model suppressed no TCM2 BIP-8 error");
      expect_delta("tcm2_bip", prior[COUNT_LEVEL_BIP+TCM_IAE], later[COUNT_LEVEL_BIP+TCM_IAE],
                   model.bip_counted[v]);
      expect_delta("tcm2_bei_sent_back", 32'(bei_sent), 32'(tx_view.bei_sum[v]), model.bip_counted[v]);
      expect_delta("tcm2_bei", prior[COUNT_LEVEL_BEI+TCM_IAE], later[COUNT_LEVEL_BEI+TCM_IAE],
                   model.bei_counted[v]);
      expect_delta("tcm4_bip_in_iae_phase", prior[COUNT_LEVEL_BIP+TCM_BIAE],
                   later[COUNT_LEVEL_BIP+TCM_BIAE], 0);
    endtask

    task run();
      bit [31:0] modes;
      bit [31:0] stats;
      bit [31:0] value;
      env.watchdog_cycles = 500_000;
      env.sink.stall_percent = 2;
      reset_first();
      void'(add_plain(ODUFLEX, 20, 0, flex_nominal(20)));
      void'(add_plain(ODUFLEX, 12, 1, flex_nominal(12)));
      bring_up_flex(60);

      // LEVELS OF PORT 0
      modes = '0;
      stats = '0;
      foreach (tx_view.mode[l]) begin
        bit [1:0] mode;
        mode = (l == LEVEL_PM || l == TCM_IAE || l == TCM_BIAE) ? MODE_BOTH : MODE_TRANSPARENT;
        modes[2*l+:2] = mode;
        stats[3*l+:3] = STAT_NORMAL;
        tx_view.mode[l] = mode;
        model.mode[l] = mode;
      end
      write_port(0, REG_PORT_LEVEL_MODE, modes);
      write_port(0, REG_PORT_LTX_STAT, stats);
      write_port(0, REG_PORT_OHM_CFG, 32'(PERSIST));
      write_port(0, REG_PORT_FECD_CFG, 32'd1);
      env.wait_frames(PERSIST + 8);
      for (int l = 0; l < LEVELS; l++) begin
        read_port(0, REG_PORT_LEVEL_STATUS + 16'(4 * l), value);
        if (value[7:0] != 0) env.scoreboard.error($sformatf("level %0d defects %02h before", l, value[7:0]));
      end
      model.clear_model();
      model.armed = 1;

      biae_phase();
      iae_phase();

      // BACK TO CLEAN
      write_port(0, REG_PORT_FECD_CFG, 32'd0);
      env.wait_frames(PERSIST + 6);
      for (int l = 0; l < LEVELS; l++) begin
        read_port(0, REG_PORT_LEVEL_STATUS + 16'(4 * l), value);
        if (value[7:0] != 0) env.scoreboard.error($sformatf("level %0d defects %02h after", l, value[7:0]));
      end
      read_port(0, REG_OHM_STATUS, value);
      if (value[0]) env.scoreboard.error("port 0 in server failure");
      $display("RESULT biae_window_errors %0d", window_errors);
      tx_view.report_overhead("line0");
      check_defects("end");
      finish();
    endtask
  endclass

  // IRQ_STATUS EVENTS
  // Each event is caused on its own, with every bit cleared before. The bit
  // must then be set, stay set once its cause has gone, drive irq only through
  // its IRQ_MASK bit, ignore a write of 0 and clear on a write of 1. Bits that
  // the same cause may also set are listed with it, and any other bit is an
  // error. Bit 20 cannot be caused in a legal configuration and must stay
  // clear. The rule for an event in the cycle of a write of 1 is checked on
  // bit 16 (pm_tick) and bit 8 (a word for context 100), whose cycles the
  // bench controls.
  class am_irq_events_test extends am_verify3_test;
    am_top_context target;
    am_tb_client foreign;
    int unsigned bits_checked;
    bit watching;
    longint unsigned irq_high_edge;
    longint unsigned irq_low_edge;
    longint unsigned foreign_edge;

    function new(am_tb_env env);
      am_tb_lo_stream stream;
      super.new(env);
      bits_checked = 0;
      stream = new(100);
      foreign = new(stream, 0.0);
      env.ingress.add(foreign);
    endfunction

    task read_events(output bit [31:0] events);
      env.reg_read(REG_IRQ_STATUS, events);
      if (events[IRQ_QUEUE]) env.scoreboard.error($sformatf("IRQ_STATUS %08h has bit 20", events));
    endtask

    task clear_events(string when);
      bit [31:0] events;
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      read_events(events);
      if (events != 0) note($sformatf("%s: IRQ_STATUS %08h right after a clear of every bit", when, events));
    endtask

    task wait_event(string name, int unsigned bit_index, int unsigned frames);
      bit [31:0] events;
      longint unsigned limit;
      limit = env.cycle_count + longint'(real'(frames * OTU_BEATS) / LINE_RATE);
      do begin
        read_events(events);
        if (events[bit_index]) return;
        env.wait_cycles(50);
      end while (env.cycle_count < limit);
      env.scoreboard.error($sformatf("%s: bit %0d not set within %0d frames (IRQ_STATUS %08h)", name,
                                     bit_index, frames, events));
    endtask

    task wait_port_status(int p, int unsigned bit_index, bit wanted, int unsigned frames);
      bit [31:0] status;
      longint unsigned limit;
      limit = env.cycle_count + longint'(real'(frames * OTU_BEATS) / LINE_RATE);
      do begin
        read_port(p, (bit_index == 8) ? REG_OHM_STATUS : REG_LRX_STATUS, status);
        if (status[(bit_index == 8) ? 0 : bit_index] == wanted) return;
        env.wait_cycles(50);
      end while (env.cycle_count < limit);
      abort($sformatf("port %0d status bit %0d never %0b", p, bit_index, wanted));
    endtask

    // Set, sticky, masked and cleared by a write of 1 only
    task expect_event(string name, int unsigned bit_index, bit [31:0] also);
      bit [31:0] events;
      bit [31:0] mask;
      bit [31:0] others;
      mask = 32'h1 << bit_index;
      read_events(events);
      $display("RESULT irq_%s bit %0d irq_status %08h", name, bit_index, events);
      if (!events[bit_index]) begin
        env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h without bit %0d", name, events, bit_index));
        return;
      end
      if ((events & ~(mask | also)) != 0) begin
        env.scoreboard.error($sformatf("%s: IRQ_STATUS %08h, only bit %0d and %08h may be set", name,
                                       events, bit_index, also));
      end

      // IRQ_MASK
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(4);
      if (env.ctl_vif.irq !== 1'b0) env.scoreboard.error($sformatf("%s: irq with IRQ_MASK 0", name));
      env.reg_write(REG_IRQ_ENABLE, mask);
      env.wait_cycles(4);
      if (env.ctl_vif.irq !== 1'b1) env.scoreboard.error($sformatf("%s: no irq with its mask bit", name));
      env.reg_write(REG_IRQ_ENABLE, IRQ_ALL & ~(mask | also));
      env.wait_cycles(4);
      read_events(others);
      if (env.ctl_vif.irq !== ((others & ~(mask | also)) != 0)) begin
        env.scoreboard.error($sformatf("%s: irq %0b with every other bit enabled", name, env.ctl_vif.irq));
      end

      // WRITE OF 0, THEN 1
      env.reg_write(REG_IRQ_ENABLE, mask);
      env.reg_write(REG_IRQ_STATUS, 32'h0);
      read_events(events);
      if (!events[bit_index] || env.ctl_vif.irq !== 1'b1) begin
        env.scoreboard.error($sformatf("%s: bit %0d lost to a write of 0 (IRQ_STATUS %08h)", name,
                                       bit_index, events));
      end
      env.reg_write(REG_IRQ_STATUS, mask);
      env.wait_cycles(4);
      read_events(events);
      if (events[bit_index] || env.ctl_vif.irq !== 1'b0) begin
        env.scoreboard.error($sformatf("%s: bit %0d after its write of 1 (IRQ_STATUS %08h irq %0b)", name,
                                       bit_index, events, env.ctl_vif.irq));
      end
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      bits_checked++;
    endtask

    // PORT EVENTS
    task port_los(int p);
      string name;
      bit [31:0] also;
      name = $sformatf("los%0d", p);
      also = (32'h1 << (IRQ_SF + p)) | (32'h1 << (IRQ_FEC + p)) | (32'h1 << IRQ_JC) | IDLE_SWITCHES;
      clear_events(name);
      note($sformatf("port %0d loses signal", p));
      set_link(p, LINK_LOS);
      wait_port_status(p, LRX_LOS, 1, 20);
      wait_port_status(p, 8, 1, 20);
      // Both edges of server failure: the bit is cleared after the first and
      // set again by the second, while the LOS bit stays
      expect_event($sformatf("sf%0d_declared", p), IRQ_SF + p, also | (32'h1 << (IRQ_LOS + p)));
      set_link(p, LINK_CLEAN);
      wait_port_status(p, LRX_LOS, 0, 20);
      wait_port_bank(p);
      wait_port_status(p, 8, 0, 20);
      expect_event(name, IRQ_LOS + p, also);
      expect_event($sformatf("sf%0d_cleared_after_los", p), IRQ_SF + p, also);
    endtask

    task port_lof(int p);
      string name;
      bit [31:0] also;
      name = $sformatf("lof%0d", p);
      also = (32'h1 << (IRQ_SF + p)) | (32'h1 << (IRQ_FEC + p)) | (32'h1 << IRQ_JC) |
          (32'h1 << (IRQ_LOM + p)) | IDLE_SWITCHES;
      clear_events(name);
      note($sformatf("port %0d receives random words", p));
      set_link(p, LINK_GARBAGE);
      wait_port_status(p, LRX_LOF, 1, 40);
      set_link(p, LINK_CLEAN);
      wait_port_bank(p);
      expect_event(name, IRQ_LOF + p, also);
    endtask

    task port_lom(int p);
      string name;
      name = $sformatf("lom%0d", p);
      clear_events(name);
      plan_mfas(p, 5 + LINE_LOM_FRAMES + 3);
      note($sformatf("port %0d MFAS errors until LOM", p));
      wait_port_status(p, LRX_LOM, 1, 40);
      wait_channel(p);
      wait_port_status(p, LRX_LOM, 0, 40);
      wait_port_bank(p);
      expect_event(name, IRQ_LOM + p, (32'h1 << (IRQ_SF + p)) | IDLE_SWITCHES);
    endtask

    task fec_uncorrectable(int p);
      string name;
      bit [31:0] prior;
      bit [31:0] later;
      am_tb_frame_fault fault;
      name = $sformatf("fec%0d", p);
      clear_events(name);
      read_counter(p, COUNT_FEC_UNCORRECTABLE, prior);
      fault = new();
      fault.parity_bytes = 9;
      faults[p].plan.push_back(fault);
      wait_channel(p);
      wait_event(name, IRQ_FEC + p, 10);
      read_counter(p, COUNT_FEC_UNCORRECTABLE, later);
      $display("RESULT %s_uncorrectable_codewords %0d", name, later - prior);
      if (later - prior != 1) env.scoreboard.error($sformatf("%s: %0d uncorrectable codewords counted", name,
                                                              later - prior));
      expect_event(name, IRQ_FEC + p, 0);
    endtask

    // The JC of the standby copy is hit, so egress sees nothing of it. The
    // JC3 codeword gets 8 more errors, so the decoder passes it unchanged.
    // +JC_PORT=0 hits the selected copy instead, for a run by hand.
    task jc_error();
      bit [31:0] prior[2];
      bit [31:0] later[2];
      am_tb_scoreboard spare;
      am_tb_line_monitor seen;
      int p;
      if (!$value$plusargs("JC_PORT=%d", p)) p = 1;
      spare = new();
      seen = new(p, env.tables, spare);
      seen.demap_enable = 0;
      faults[p].rx_view = seen;
      clear_events("jc");
      read_counter(p, COUNT_JC, prior[0]);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 8), prior[1]);
      faults[p].jc_index = target.lowest_slot();
      faults[p].jc_uncorrectable = 1;
      faults[p].jc_hits_left = 1;
      note($sformatf("JC CRC of ctx %0d hit on port %0d", target.ctx, p));
      wait_channel(p);
      // The JC is checked in the scan after frame 79, up to 79 frames after the hit
      wait_event("jc", IRQ_JC, 82);
      read_counter(p, COUNT_JC, later[0]);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 8), later[1]);
      faults[p].rx_view = null;
      $display("RESULT jc_errors port%0d %0d ctx %0d, JC bytes hit %0d at index %0d", p,
               later[0] - prior[0], later[1] - prior[1], faults[p].jc_hit, faults[p].jc_index);
      // A monitor behind the channel sees the JC CRC error where the receiver does
      $display("RESULT jc_crc_errors_behind_the_channel %0d of %0d frames", seen.jc_crc_errors, seen.frames);
      if (later[0] - prior[0] != 1 || later[1] - prior[1] != 1) begin
        env.scoreboard.error($sformatf("JC error counted %0d on port %0d and %0d on ctx %0d",
                                       later[0] - prior[0], p, later[1] - prior[1], target.ctx));
      end
      expect_event("jc", IRQ_JC, 32'h1 << (IRQ_FEC + p));
    endtask

    // A forced switch is refused while the protection copy has a signal fail
    task protection_switch();
      bit [15:0] command;
      bit [31:0] status;
      longint unsigned limit;
      command = REG_SNC_COMMAND + 16'(16 * target.ctx);
      limit = env.cycle_count + longint'(real'(200 * OTU_BEATS) / LINE_RATE);
      do begin
        env.reg_read(REG_SNC_STATUS + 16'(16 * target.ctx), status);
        if (status[7] || status[9]) env.wait_frames(1);
      end while ((status[7] || status[9]) && env.cycle_count < limit);
      $display("RESULT switch_snc_status_before %08h", status);
      clear_events("switch");
      env.scoreboard.switch_expected[target.ctx] = 1;
      note($sformatf("ctx %0d forced to port 1", target.ctx));
      // The command is checked against the request of the last visit, so FS
      // waits for a visit after the clear
      env.reg_write(command, 32'd0);
      env.wait_cycles(500);
      env.reg_write(command, 32'd2);
      wait_event("switch", IRQ_SWITCH, 4);
      expect_event("switch_to_port1", IRQ_SWITCH, 0);
      env.wait_frames(10);
      env.reg_write(command, 32'd1);
      wait_event("switch", IRQ_SWITCH, 4);
      expect_event("switch_to_port0", IRQ_SWITCH, 0);
      env.wait_frames(10);
    endtask

    // A sink TCM1 sees the client's STAT 000 and declares LTC
    task lo_defect();
      clear_events("lo");
      note($sformatf("ctx %0d TCM1 sink", target.ctx));
      env.reg_write(REG_CTX_LOOH_CFG + 16'(4 * target.ctx), CFG_ENABLE | (32'h2 << 4));
      wait_event("lo", IRQ_LO, int'(12.0 * lo_frame_cycles(target) / 525.5) + 10);
      expect_event("lo_defect", IRQ_LO, 0);
      env.reg_write(REG_CTX_LOOH_CFG + 16'(4 * target.ctx), 32'h0);
      env.wait_frames(10);
    endtask

    task egress_overflow();
      bit [31:0] prior;
      bit [31:0] later;
      clear_events("egress");
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 4), prior);
      note("egress stalls for 8,000 cycles");
      env.sink.stall_left = 8000;
      env.wait_cycles(8200);
      wait_event("egress", IRQ_EGR_OVERFLOW, 4);
      env.reg_read(REG_CTX_LIVE + 16'(16 * target.ctx + 4), later);
      $display("RESULT egress_overflows ctx %0d %0d", target.ctx, later - prior);
      if (later == prior) env.scoreboard.error("no egress overflow counted");
      expect_event("egress_overflow", IRQ_EGR_OVERFLOW, 0);
    endtask

    task table_switch();
      clear_events("table");
      write_bank(!bank);
      switch_to(!bank);
      expect_event("table_switch", IRQ_TABLE, 0);
      write_bank(!bank);
    endtask

    task ingress_foreign();
      clear_events("ingress");
      foreign.running = 1;
      foreign.pending = 1;
      wait_event("ingress", IRQ_ING_OVERFLOW, 2);
      expect_event("ingress_context_100", IRQ_ING_OVERFLOW, 0);
    endtask

    // SAME-CYCLE RULE
    // irq follows the bit after a fixed delay, so the edge at which irq rises
    // after an event and falls after a write of 1 give the write whose effect
    // lands in the event's cycle. Writes up to that one leave the bit set,
    // later ones clear it.
    task watch_irq();
      bit last;
      last = env.ctl_vif.irq;
      while (watching) begin
        @(posedge env.ctl_vif.clk);
        if (env.ctl_vif.irq === 1'b1 && last !== 1'b1 && irq_high_edge == 0) irq_high_edge = edge_now();
        if (env.ctl_vif.irq === 1'b0 && last === 1'b1 && irq_low_edge == 0) irq_low_edge = edge_now();
        if (env.ing_vif.tvalid && env.ing_vif.tready && env.ing_vif.tdest == 7'd100) begin
          foreign_edge = edge_now();
        end
        last = env.ctl_vif.irq;
      end
    endtask

    // Returns the edge of the later of the two write handshakes
    task timed_write(bit [15:0] address, bit [31:0] data, output longint unsigned handshake);
      bit address_done;
      bit data_done;
      env.axil.vif.awaddr <= address;
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.wdata <= data;
      env.axil.vif.wstrb <= 4'hF;
      env.axil.vif.wvalid <= 1'b1;
      env.axil.vif.bready <= 1'b1;
      address_done = 0;
      data_done = 0;
      while (!(address_done && data_done)) begin
        @(posedge env.ctl_vif.clk);
        if (env.axil.vif.awvalid && env.axil.vif.awready) begin
          address_done = 1;
          env.axil.vif.awvalid <= 1'b0;
        end
        if (env.axil.vif.wvalid && env.axil.vif.wready) begin
          data_done = 1;
          env.axil.vif.wvalid <= 1'b0;
        end
      end
      handshake = edge_now();
      do @(posedge env.ctl_vif.clk); while (!env.axil.vif.bvalid);
      env.axil.vif.bready <= 1'b0;
    endtask

    // The event's edge: the edge that samples pm_tick, or the ingress handshake
    task launch(int unsigned bit_index, output longint unsigned at);
      if (bit_index == IRQ_TICK) begin
        env.ctl_vif.pm_tick <= 1'b1;
        @(posedge env.ctl_vif.clk);
        at = edge_now();
        env.ctl_vif.pm_tick <= 1'b0;
      end else begin
        foreign_edge = 0;
        foreign.running = 1;
        foreign.pending = 1;
        while (foreign_edge == 0) @(posedge env.ctl_vif.clk);
        at = foreign_edge;
      end
    endtask

    task same_cycle(int unsigned bit_index);
      longint unsigned event_edge;
      longint unsigned write_edge;
      longint unsigned rise;
      longint unsigned fall;
      longint unsigned coincide;
      bit [31:0] events;
      int hits;
      string name;
      name = $sformatf("same_cycle_bit%0d", bit_index);
      env.reg_write(REG_IRQ_ENABLE, 32'h1 << bit_index);
      clear_events(name);
      watching = 1;
      fork
        watch_irq();
      join_none

      // DELAYS
      irq_high_edge = 0;
      launch(bit_index, event_edge);
      env.wait_cycles(40);
      rise = irq_high_edge - event_edge;
      irq_low_edge = 0;
      timed_write(REG_IRQ_STATUS, 32'h1 << bit_index, write_edge);
      env.wait_cycles(20);
      fall = irq_low_edge - write_edge;
      $display("RESULT %s event_to_irq_edges %0d write_to_irq_edges %0d", name, rise, fall);
      if (irq_high_edge == 0 || irq_low_edge == 0 || rise > 30 || fall > 15) begin
        watching = 0;
        env.scoreboard.error($sformatf("%s: irq did not follow the bit", name));
        return;
      end

      // SWEEP
      // The event is launched 12 cycles into each try and the write aimed at
      // the planned offset from its cycle. Offsets are judged from the edges
      // seen, and the sweep is repeated until one write met the event.
      hits = 0;
      for (int round = 0; round < 3 && hits == 0; round++) begin
        for (int planned = -4; planned <= 4; planned++) begin
          int offset;
          int lead;
          bit want;
          env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
          env.wait_cycles(10);
          lead = 12 + int'(rise) - int'(fall) + planned;
          if (lead < 0) lead = 0;
          fork
            begin
              env.wait_cycles(12);
              launch(bit_index, event_edge);
            end
            begin
              env.wait_cycles(lead);
              timed_write(REG_IRQ_STATUS, 32'h1 << bit_index, write_edge);
            end
          join
          env.wait_cycles(20);
          read_events(events);
          coincide = event_edge + rise - fall;
          offset = int'(write_edge) - int'(coincide);
          want = offset <= 0;
          if (offset == 0) hits++;
          $display("RESULT %s write_offset %0d bit %0b", name, offset, events[bit_index]);
          if (events[bit_index] != want) begin
            env.scoreboard.error($sformatf("%s: write %0d edges from the event's cycle leaves the bit %0b",
                                           name, offset, events[bit_index]));
          end
        end
      end
      watching = 0;
      if (hits == 0) env.scoreboard.error($sformatf("%s: no write met the event's cycle", name));
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);
      env.reg_write(REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(4);
    endtask

    task run();
      bit [31:0] events;
      env.watchdog_cycles = 900_000;
      env.sink.stall_percent = 2;
      env.track_switches = 1;
      reset_first();
      measure_clock();
      target = add_plain(ODUFLEX, 20, 0, flex_nominal(20));
      bring_up_flex(60);
      set_lenient(1);
      set_ais_allowed(1);
      read_events(events);
      $display("RESULT irq_status_after_bring_up %08h", events);

      table_switch();
      ingress_foreign();
      same_cycle(IRQ_ING_OVERFLOW);
      same_cycle(IRQ_TICK);
      fec_uncorrectable(0);
      fec_uncorrectable(1);
      jc_error();
      protection_switch();
      lo_defect();
      egress_overflow();
      for (int p = PORTS - 1; p >= 0; p--) begin
        port_los(p);
        port_lof(p);
        port_lom(p);
      end

      // RECOVERY
      wait_relock("after the port events");
      env.wait_frames(30);
      set_lenient(0);
      set_ais_allowed(0);
      env.wait_frames(30);
      check_defects("end");
      read_events(events);
      $display("RESULT irq_bits_checked %0d irq_status_end %08h", bits_checked, events);
      finish();
    endtask
  endclass

  // LINE TRANSMIT UNDERRUNS
  // Each port in turn holds tx ready low for 45,000 cycles (100 us) while the
  // other carries its context. The interface gives no stimulus that runs a
  // transmit FIFO empty in a legal configuration, so the underrun counter can
  // only be held to what the pins show: a port whose line was never left
  // without a beat while it was ready counts no underrun. The port that kept
  // running must count neither underrun nor overrun and keep its IRQ_STATUS
  // bit clear, because it carries on without loss. The stalled port counts
  // its overruns and sets its bit. Both counters read 0 after reset, and a
  // pm_tick moves them to the snapshot.
  class am_tx_underrun_test extends am_verify3_test;
    am_top_context on_port[PORTS];
    longint unsigned starved[PORTS];
    bit watching;

    function new(am_tb_env env);
      super.new(env);
      foreach (starved[p]) starved[p] = 0;
    endfunction

    task watch_lines();
      while (watching) begin
        @(posedge env.ctl_vif.clk);
        for (int p = 0; p < PORTS; p++) begin
          if (env.line_vif[p].tx_ready && !env.line_vif[p].tx_valid) starved[p]++;
        end
      end
    endtask

    task stall(int port);
      bit [31:0] prior[PORTS][2];
      bit [31:0] later[PORTS][2];
      bit [31:0] events;
      longint unsigned starved_before[PORTS];
      int other;
      other = 1 - port;
      for (int p = 0; p < PORTS; p++) begin
        read_counter(p, COUNT_TX_UNDERRUNS, prior[p][0]);
        read_counter(p, COUNT_TX_OVERRUNS, prior[p][1]);
        starved_before[p] = starved[p];
      end
      env.reg_write(REG_IRQ_STATUS, IRQ_ALL);

      // STALL
      env.starve_check[port] = 0;
      env.monitor[port].demap_enable = 0;
      loosen_port(port);
      note($sformatf("port %0d transmit stalls", port));
      env.tx_gearbox[port].stall_left = 45000;
      env.wait_cycles(45000);
      note($sformatf("port %0d transmit resumes", port));
      env.wait_frames(8);
      begin
        am_tb_line_monitor m;
        m = env.monitor[port];
        $display("RESULT stall%0d_line_realignment fas_errors %0d bad_codewords %0d", port,
                 m.fas_errors, m.fec_bad_codewords);
        m.restart();
        m.fec_bad_codewords = 0;
        m.sm_bip_errors = 0;
        m.pm_bip_errors = 0;
        m.jc_crc_errors = 0;
        m.jc_range_errors = 0;
        m.stuff_errors = 0;
        m.bank_errors = 0;
      end
      env.scoreboard.resync_sink(port);
      env.monitor[port].demap_enable = 1;
      env.starve_check[port] = 1;
      wait_port_bank(port);
      wait_relock($sformatf("port %0d stall", port));
      env.wait_frames(30);
      tighten_port(port);
      env.wait_frames(30);

      // COUNTERS AND EVENT BITS
      for (int p = 0; p < PORTS; p++) begin
        read_counter(p, COUNT_TX_UNDERRUNS, later[p][0]);
        read_counter(p, COUNT_TX_OVERRUNS, later[p][1]);
        $display("RESULT stall%0d_port%0d underruns %0d overruns %0d starved_beats %0d", port, p,
                 later[p][0] - prior[p][0], later[p][1] - prior[p][1], starved[p] - starved_before[p]);
        if (starved[p] == starved_before[p] && later[p][0] != prior[p][0]) begin
          env.scoreboard.error($sformatf("port %0d counted %0d underruns with no beat missing", p,
                                         later[p][0] - prior[p][0]));
        end
      end
      if (later[other][0] != prior[other][0] || later[other][1] != prior[other][1]) begin
        env.scoreboard.error($sformatf("port %0d counted underruns or overruns while port %0d stalled",
                                       other, port));
      end
      if (later[port][1] == prior[port][1]) env.scoreboard.error($sformatf("port %0d counted no overrun", port));
      env.reg_read(REG_IRQ_STATUS, events);
      $display("RESULT stall%0d_irq_status %08h", port, events);
      if (!events[IRQ_TX_FIFO+port] || events[IRQ_TX_FIFO+other]) begin
        env.scoreboard.error($sformatf("IRQ_STATUS %08h after the stall of port %0d", events, port));
      end
      check_defects($sformatf("after the stall of port %0d", port));
    endtask

    task run();
      bit [31:0] value;
      bit [31:0] snapshot;
      env.watchdog_cycles = 600_000;
      env.sink.stall_percent = 2;
      reset_first();
      on_port[0] = add_plain(ODUFLEX, 10, 0, flex_nominal(10));
      on_port[1] = add_plain(ODUFLEX, 10, 1, flex_nominal(10));
      for (int p = 0; p < PORTS; p++) begin
        read_counter(p, COUNT_TX_UNDERRUNS, value);
        if (value != 0) env.scoreboard.error($sformatf("port %0d underruns %0d after reset", p, value));
      end
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(80);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
      watching = 1;
      fork
        watch_lines();
      join_none
      stall(1);
      stall(0);
      watching = 0;

      // SNAPSHOT
      for (int p = 0; p < PORTS; p++) read_counter(p, COUNT_TX_OVERRUNS, value);
      env.pulse_pm_tick();
      env.wait_cycles(10);
      for (int p = 0; p < PORTS; p++) begin
        read_counter(p, COUNT_TX_UNDERRUNS, value);
        read_port(p, 16'h0080 + 16'(4 * COUNT_TX_UNDERRUNS), snapshot);
        $display("RESULT port%0d_underruns snapshot %0d live %0d", p, snapshot, value);
        read_port(p, 16'h0080 + 16'(4 * COUNT_TX_OVERRUNS), snapshot);
        read_counter(p, COUNT_TX_OVERRUNS, value);
        $display("RESULT port%0d_overruns snapshot %0d live %0d", p, snapshot, value);
        if (snapshot == 0 || value != 0) begin
          env.scoreboard.error($sformatf("port %0d overruns: snapshot %0d live %0d after pm_tick", p,
                                         snapshot, value));
        end
      end
      finish();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "oom_lom" || name == "odu4_biae" || name == "irq_events" || name == "tx_underrun";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_oom_lom_test oom_lom;
    am_odu4_biae_test biae;
    am_irq_events_test irq_events;
    am_tx_underrun_test underrun;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "oom_lom": begin
        oom_lom = new(env);
        oom_lom.run();
      end
      "odu4_biae": begin
        biae = new(env);
        biae.run();
      end
      "irq_events": begin
        irq_events = new(env);
        irq_events.run();
      end
      "tx_underrun": begin
        underrun = new(env);
        underrun.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
