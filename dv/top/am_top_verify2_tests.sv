package am_top_verify2_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_prot_tests::*;
  import am_top_maint_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_IRQ_MASK = 16'h0014;
  localparam bit [15:0] REG_GMX_CFG = 16'h0030;
  localparam bit [15:0] REG_LOOH_BANK = 16'h8008;
  localparam bit [15:0] REG_CAP_SEL = 16'h8020;
  localparam bit [15:0] REG_CAP_STATUS = 16'h8024;
  localparam bit [15:0] REG_CAP_DATA = 16'h8040;
  localparam int unsigned COUNTER_TX_UNDERRUNS = 20;
  localparam int unsigned COUNTER_TX_OVERRUNS = 21;
  localparam bit [31:0] CTRL_RESET = 32'h3;
  localparam bit [31:0] GMX_CFG_RESET = 32'd4096;
  localparam int unsigned IRQ_TX_FIFO = 13;  // + port
  localparam int unsigned IRQ_PM_TICK = 16;

  // One multiframe of 80 ODU4 frames at the nominal line rate, in cycles
  localparam real MULTIFRAME_CYCLES = 80.0 * 525.5;

  // LO TTI CAPTURE
  // Each capture names a context, a port and a level. The expected 64 bytes
  // are the chip's own transmit TTI on a level that it sources, and the
  // client's TTI on a level in sink or transparent mode. A capture of a
  // context number above the build's contexts never completes.
  class am_tti_capture_test extends am_looh_test;
    int unsigned mismatches;
    int unsigned captures;

    function new(am_tb_env env);
      super.new(env);
      mismatches = 0;
      captures   = 0;
    endfunction

    function bit [7:0] expected_byte(int c, int level, int unsigned index);
      if (settings[c].sources(level)) return settings[c].tx_tti[level][index];
      return streams[c].tti[level][index];
    endfunction

    task capture(am_top_context entry, int port, int level);
      bit [31:0] select;
      bit [31:0] value;
      int unsigned first_frame;
      int unsigned frames;
      longint unsigned start;
      longint unsigned limit;
      int unsigned wrong;
      int c;
      c = entry.ctx;
      select = 32'(c) | (32'(port) << 8) | (32'(level) << 16);
      env.reg_write(REG_CAP_SEL, select);
      start = env.cycle_count;
      first_frame = streams[c].next_frame();
      env.reg_read(REG_CAP_SEL, value);
      if (value != select) begin
        env.scoreboard.error($sformatf("CAP_SEL reads %08h after writing %08h", value, select));
      end
      env.reg_read(REG_CAP_STATUS, value);
      if (value[0]) begin
        env.scoreboard.error($sformatf("ctx %0d port %0d level %0d: COMPLETE set right after CAP_SEL",
                                       c, port, level));
      end

      // Until COMPLETE, within 64 frames of the context and a few in flight
      limit = start + longint'(lo_frame_cycles(entry) * (TTI_BYTES + 6));
      do begin
        env.wait_frames(1);
        if (env.cycle_count > limit) begin
          abort($sformatf("ctx %0d port %0d level %0d: capture not complete after %0d LO frames", c,
                          port, level, streams[c].next_frame() - first_frame));
        end
        env.reg_read(REG_CAP_STATUS, value);
      end while (!value[0]);
      frames = streams[c].next_frame() - first_frame;
      $display("RESULT capture_ctx%0d_port%0d_level%0d complete_after_frames %0d cycles %0d", c,
               port, level, frames, env.cycle_count - start);

      // The 64 frames received since the write were all written after it,
      // less the one or two that the buffers and the loop hold
      if (frames < TTI_BYTES - 2) begin
        env.scoreboard.error($sformatf(
                             "ctx %0d port %0d level %0d: COMPLETE after only %0d LO frames",
                             c,
                             port,
                             level,
                             frames
                             ));
      end

      // Bytes against the model
      wrong = 0;
      for (int w = 0; w < TTI_BYTES / 4; w++) begin
        env.reg_read(REG_CAP_DATA + 16'(4 * w), value);
        for (int k = 0; k < 4; k++) begin
          bit [7:0] want;
          want = expected_byte(c, level, 4 * w + k);
          if (value[31-8*k-:8] != want) begin
            wrong++;
            if (wrong <= 4) begin
              env.scoreboard.error($sformatf(
                                   "ctx %0d port %0d level %0d: captured byte %0d is %02h, expected %02h",
                                   c,
                                   port,
                                   level,
                                   4 * w + k,
                                   value[31-8*k-:8],
                                   want
                                   ));
            end
          end
        end
      end
      captures++;
      mismatches += wrong;
      $display("RESULT capture_ctx%0d_port%0d_level%0d wrong_bytes %0d", c, port, level, wrong);
    endtask

    // A context number that no build has, watched for as long as a capture takes
    task capture_unmapped(am_top_context pace);
      bit [31:0] value;
      int unsigned goal;
      env.reg_write(REG_CAP_SEL, 32'd100);
      goal = streams[pace.ctx].next_frame() + TTI_BYTES + 4;
      while (streams[pace.ctx].next_frame() < goal) begin
        env.wait_frames(4);
        env.reg_read(REG_CAP_STATUS, value);
        if (value[0]) begin
          env.scoreboard.error("capture of context 100 completed");
          return;
        end
      end
      $display("RESULT capture_ctx100 complete 0 after_frames %0d", TTI_BYTES + 4);
    endtask

    task run();
      am_top_context first;
      am_top_context second;
      am_level_mode_e first_modes[LEVELS];
      env.watchdog_cycles = 1_500_000;
      env.sink.stall_percent = 2;
      env.sink.burst_percent_x10 = 0;
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      first  = add_context(ODUFLEX, 44, flex_nominal(44));
      second = add_context(ODUFLEX, 36, flex_nominal(36));

      // Level modes of the first context: PM both, TCM3 sink, TCM6
      // transparent, TCM1 source, the others both
      first_modes = '{MODE_BOTH, MODE_SOURCE, MODE_BOTH, MODE_SINK, MODE_BOTH, MODE_BOTH,
                      MODE_TRANSPARENT};
      for (int l = 0; l < LEVELS; l++) begin
        settings[first.ctx].mode[l]  = first_modes[l];
        settings[second.ctx].mode[l] = MODE_BOTH;
      end
      foreach (plan[i]) looh_enable(plan[i].ctx);
      bring_up();
      foreach (plan[i]) snc_command(plan[i].ctx, PROT_CMD_LO);
      start_all();
      wait_lo_frames(6);
      allow_gaps(0);
      env.wait_frames(4);

      // CAPTURES
      note("capture of a sourced PM on port 0");
      capture(first, 0, LEVEL_PM);
      note("capture of a sink TCM3 on port 1");
      capture(first, 1, 3);
      note("capture of a transparent TCM6 on port 0");
      capture(first, 0, 6);
      note("capture of the other context, TCM5 on port 1");
      capture(second, 1, 5);
      note("capture of context 100");
      capture_unmapped(first);

      // PM TICK
      // The tick flips the live counter bank and sets its event bit
      begin
        bit [31:0] bank_before;
        bit [31:0] bank_after;
        bit [31:0] events;
        env.reg_write(REG_IRQ_STATUS, 32'h1F_FFFF);
        env.reg_read(REG_LOOH_BANK, bank_before);
        env.pulse_pm_tick();
        env.wait_cycles(40);
        env.reg_read(REG_LOOH_BANK, bank_after);
        env.reg_read(REG_IRQ_STATUS, events);
        $display("RESULT looh_bank %0d then %0d irq_status %08h", bank_before, bank_after, events);
        if (bank_after[0] == bank_before[0] || bank_after[31:1] != 0) begin
          env.scoreboard.error($sformatf("LOOH_BANK %08h before pm_tick and %08h after",
                                         bank_before, bank_after));
        end
        if (!events[IRQ_PM_TICK]) begin
          env.scoreboard.error($sformatf("IRQ_STATUS %08h after pm_tick", events));
        end
      end
      $display("RESULT captures %0d wrong_bytes %0d", captures, mismatches);
      check_defects_all("after the captures");
      check_overhead("captures");
      report_prot();
    endtask
  endclass

  // A SCOREBOARD THAT NOTES THE FIRST ODU-AIS FRAME OF ONE CONTEXT
  // The frame-start word of ODU-AIS keeps its FAS and MFAS, so it is the one
  // AIS word that an all-ones fill word can't imitate.
  class am_idle_scoreboard extends am_tb_scoreboard;
    am_tb_env env;
    int watch_ctx;
    longint unsigned ais_frame_cycle[PORTS];

    function new(am_tb_env env);
      super.new();
      this.env  = env;
      watch_ctx = -1;
      foreach (ais_frame_cycle[p]) ais_frame_cycle[p] = 0;
    endfunction

    function void watch(int c);
      watch_ctx = c;
      foreach (ais_frame_cycle[p]) ais_frame_cycle[p] = 0;
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      if (sink < PORTS && int'(ctx) == watch_ctx && ais_frame_cycle[sink] == 0 && is_ais(data) &&
          data !== '1) begin
        ais_frame_cycle[sink] = env.cycle_count;
      end
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction
  endclass

  // AIS_IDLE_CYCLES AT THREE VALUES
  // The target's client stops. The first ODU-AIS frame start of the target on
  // each line must come no earlier than AIS_IDLE_CYCLES after its last
  // ingress word, and no later than that plus two multiframes and two LO
  // frames (the first AIS frame start may trail the turn to AIS by up to a
  // frame). The other context is checked strictly throughout.
  class am_ais_idle_test extends am_verify_test;
    am_idle_scoreboard idle_sb;
    am_top_context target;
    am_top_context other;
    int unsigned late;

    function new(am_tb_env env);
      super.new(env);
      idle_sb = new(env);
      env.scoreboard = idle_sb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = idle_sb;
      late = 0;
    endfunction

    task round(int unsigned idle_cycles);
      bit [31:0] value;
      longint unsigned last_word;
      longint unsigned limit;
      int unsigned accepted;
      real bound;
      int c;
      c = target.ctx;
      env.reg_write(REG_GMX_CFG, idle_cycles);
      env.reg_read(REG_GMX_CFG, value);
      if (value != idle_cycles) begin
        env.scoreboard.error($sformatf("GMX_CFG reads %0d after writing %0d", value, idle_cycles));
      end

      // CLIENT STOPS
      // An offer already on the bus still completes, so the last word is the
      // last one that ingress accepted
      env.scoreboard.ais_allowed[c] = 1;
      env.scoreboard.lenient[c] = 1;
      idle_sb.watch(c);
      target.client.running = 0;
      last_word = env.cycle_count;
      accepted  = env.ingress.accepted[c];
      repeat (64) begin
        @(posedge env.ctl_vif.clk);
        if (env.ingress.accepted[c] != accepted) begin
          accepted  = env.ingress.accepted[c];
          last_word = env.cycle_count;
        end
      end
      note($sformatf("ctx %0d client stops, AIS_IDLE_CYCLES %0d", c, idle_cycles));

      bound = real'(idle_cycles) + 2.0 * MULTIFRAME_CYCLES + 2.0 * lo_frame_cycles(target);
      limit = last_word + longint'(bound) + 4000;
      while ((idle_sb.ais_frame_cycle[0] == 0 || idle_sb.ais_frame_cycle[1] == 0) &&
             env.cycle_count < limit) begin
        env.wait_cycles(100);
      end
      // A late frame is still timed, for the record, up to two more multiframes
      if (idle_sb.ais_frame_cycle[0] == 0 || idle_sb.ais_frame_cycle[1] == 0) begin
        while ((idle_sb.ais_frame_cycle[0] == 0 || idle_sb.ais_frame_cycle[1] == 0) &&
               env.cycle_count < limit + longint'(2.0 * MULTIFRAME_CYCLES)) begin
          env.wait_cycles(100);
        end
        for (int p = 0; p < PORTS; p++) begin
          $display("RESULT idle_%0d_line%0d_late_ais_frame_after_cycles %0d (0 is none)",
                   idle_cycles, p,
                   (idle_sb.ais_frame_cycle[p] == 0) ? 0 : idle_sb.ais_frame_cycle[p] - last_word);
          if (idle_sb.ais_frame_cycle[p] > limit) idle_sb.ais_frame_cycle[p] = 0;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        longint unsigned delay;
        if (idle_sb.ais_frame_cycle[p] == 0) begin
          late++;
          env.scoreboard.error($sformatf("idle %0d: line %0d shows no ODU-AIS frame of ctx %0d within %0d cycles",
                                         idle_cycles, p, c, limit - last_word));
          continue;
        end
        delay = idle_sb.ais_frame_cycle[p] - last_word;
        $display("RESULT idle_%0d_line%0d_ais_frame_after_cycles %0d bound %0d to %0d", idle_cycles,
                 p, delay, idle_cycles, longint'(bound));
        if (delay < idle_cycles) begin
          env.scoreboard.error($sformatf(
                               "idle %0d: line %0d ODU-AIS frame of ctx %0d %0d cycles after its last word",
                               idle_cycles,
                               p,
                               c,
                               delay
                               ));
        end else if (delay > longint'(bound)) begin
          late++;
          env.scoreboard.error($sformatf(
                               "idle %0d: line %0d ODU-AIS frame of ctx %0d only %0d cycles after its last word",
                               idle_cycles,
                               p,
                               c,
                               delay
                               ));
        end
      end

      // CLIENT RESUMES
      // Data returns at a frame boundary, after which the target is strict again
      target.client.running = 1;
      env.wait_frames(10 + int'(4.0 * lo_frame_cycles(target) / 525.5));
      env.scoreboard.lenient[c] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.resync_context(s, c);
      env.wait_frames(10);
      env.scoreboard.ais_allowed[c] = 0;
      env.wait_frames(5);
    endtask

    task run();
      bit [31:0] value;
      int unsigned first_idle;
      env.watchdog_cycles = 1_200_000;
      env.wait_cycles(3);
      env.reset_dut(20, REG_GMX_CFG, GMX_CFG_RESET);
      env.reg_read(REG_GMX_CFG, value);
      $display("RESULT gmx_cfg_reset %0d", value);
      target = add_plain(ODUFLEX, 40, 0, flex_nominal(40));
      other  = add_plain(ODUFLEX, 20, 0, flex_nominal(20));
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(60);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);

      // +IDLE_FIRST gives the first round another value
      if (!$value$plusargs("IDLE_FIRST=%d", first_idle)) first_idle = 65535;
      round(first_idle);
      round(30000);
      round(1500);
      check_defects("after the idle rounds");
      $display("RESULT ais_idle_late_or_missing %0d", late);
      finish();
    endtask
  endclass

  // TX0_EN AND TX1_EN
  // One context is selected on each port. While a transmitter is disabled,
  // the context on the other port must lose nothing on its line or at
  // egress, and the other transmitter must count no underrun or overrun.
  // The disabled line is not judged, because what a disabled port sends is
  // not specified. Once enabled again, that port must count an overrun,
  // lock again with a clean line and carry its context back to egress.
  class am_tx_enable_test extends am_verify_test;
    am_top_context on_port[PORTS];

    function new(am_tb_env env);
      super.new(env);
    endfunction

    task disable_port(int port);
      bit [31:0] value;
      bit [31:0] overruns;
      bit [31:0] underruns;
      bit [31:0] other_before[2];
      bit [31:0] other_after[2];
      longint unsigned beats;
      int other;
      am_top_context victim;
      other  = 1 - port;
      victim = on_port[port];
      read_counter(other, COUNTER_TX_UNDERRUNS, other_before[0]);
      read_counter(other, COUNTER_TX_OVERRUNS, other_before[1]);
      env.reg_write(REG_IRQ_STATUS, 32'h1F_FFFF);
      env.reg_write(REG_IRQ_MASK, 32'h1 << (IRQ_TX_FIFO + port));

      // DISABLED
      // The loop brings the disabled line back to the port's own receiver, so
      // the context selected there fails and may send ODU-AIS
      env.scoreboard.ais_allowed[victim.ctx] = 1;
      env.scoreboard.lenient[victim.ctx] = 1;
      env.starve_check[port] = 0;
      env.monitor[port].demap_enable = 0;
      env.reg_write(REG_CTRL, CTRL_RESET & ~(32'h1 << port));
      env.reg_read(REG_CTRL, value);
      if (value != (CTRL_RESET & ~(32'h1 << port))) begin
        env.scoreboard.error($sformatf("CTRL reads %08h with TX%0d_EN cleared", value, port));
      end
      note($sformatf("TX%0d_EN cleared", port));
      beats = env.tx_beats[port];
      env.wait_frames(60);
      $display("RESULT tx%0d_disabled_beats_in_60_frames %0d", port, env.tx_beats[port] - beats);

      // ENABLED AGAIN
      env.reg_write(REG_CTRL, CTRL_RESET);
      note($sformatf("TX%0d_EN set", port));
      env.wait_frames(8);
      // The line may show one realignment, and its monitor starts afresh
      // after it, with a new frame lock and a new Cm for every context
      begin
        am_tb_line_monitor m;
        m = env.monitor[port];
        $display("RESULT tx%0d_enable_realignment fas_errors %0d bad_codewords %0d bip_errors %0d",
                 port, m.fas_errors, m.fec_bad_codewords, m.sm_bip_errors + m.pm_bip_errors);
        $display("RESULT tx%0d_enable_realignment jc_crc_errors %0d stuff_errors %0d bank_errors %0d",
                 port, m.jc_crc_errors, m.stuff_errors, m.bank_errors);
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
      wait_relock($sformatf("TX%0d_EN set", port));
      env.wait_frames(20 + int'(4.0 * lo_frame_cycles(victim) / 525.5));
      env.scoreboard.lenient[victim.ctx] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.resync_context(s, victim.ctx);
      env.wait_frames(20);
      env.scoreboard.ais_allowed[victim.ctx] = 0;
      env.wait_frames(30);
      check_defects($sformatf("TX%0d_EN back", port));

      // COUNTERS
      read_counter(port, COUNTER_TX_OVERRUNS, overruns);
      read_counter(port, COUNTER_TX_UNDERRUNS, underruns);
      read_counter(other, COUNTER_TX_UNDERRUNS, other_after[0]);
      read_counter(other, COUNTER_TX_OVERRUNS, other_after[1]);
      $display("RESULT tx%0d_disable overruns %0d underruns %0d other_port_underruns %0d overruns %0d",
               port, overruns, underruns, other_after[0] - other_before[0],
               other_after[1] - other_before[1]);
      if (overruns == 0) env.scoreboard.error($sformatf("port %0d counted no overrun", port));

      // EVENT BITS
      // The transmit FIFO event of the disabled port is set and drives irq
      // through its mask, that of the other port is not, and a write of one
      // clears the bit
      env.reg_read(REG_IRQ_STATUS, value);
      $display("RESULT tx%0d_disable irq_status %08h irq %0b", port, value, env.ctl_vif.irq);
      if (!value[IRQ_TX_FIFO+port] || value[IRQ_TX_FIFO+other] || env.ctl_vif.irq !== 1'b1) begin
        env.scoreboard.error($sformatf("IRQ_STATUS %08h irq %0b after TX%0d_EN was cleared", value,
                                       env.ctl_vif.irq, port));
      end
      env.reg_write(REG_IRQ_STATUS, 32'h1 << (IRQ_TX_FIFO + port));
      env.wait_cycles(4);
      env.reg_read(REG_IRQ_STATUS, value);
      if (value[IRQ_TX_FIFO+port] || env.ctl_vif.irq !== 1'b0) begin
        env.scoreboard.error($sformatf("IRQ_STATUS %08h irq %0b after the clear", value,
                                       env.ctl_vif.irq));
      end
      env.reg_write(REG_IRQ_MASK, 32'h0);
      if (other_after[0] != other_before[0] || other_after[1] != other_before[1]) begin
        env.scoreboard.error($sformatf("port %0d counted transmit underruns or overruns", other));
      end
    endtask

    task run();
      bit [31:0] value;
      env.watchdog_cycles = 1_200_000;
      env.wait_cycles(3);
      env.reset_dut(20, REG_CTRL, CTRL_RESET);
      on_port[0] = add_plain(ODUFLEX, 10, 0, flex_nominal(10));
      on_port[1] = add_plain(ODUFLEX, 10, 1, flex_nominal(10));
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(80);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
      check_defects("before");
      disable_port(1);
      disable_port(0);
      env.reg_read(REG_CTRL, value);
      if (value != CTRL_RESET) env.scoreboard.error($sformatf("CTRL reads %08h at the end", value));
      finish();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "tti_capture" || name == "ais_idle" || name == "tx_enable";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_tti_capture_test capture_test;
    am_ais_idle_test idle_test;
    am_tx_enable_test enable_test;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "tti_capture": begin
        capture_test = new(env);
        capture_test.run();
      end
      "ais_idle": begin
        idle_test = new(env);
        idle_test.run();
      end
      "tx_enable": begin
        enable_test = new(env);
        enable_test.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
