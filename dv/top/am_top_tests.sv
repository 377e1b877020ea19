package am_top_tests;
  import am_pkg::*;
  import am_tb_pkg::*;

  localparam int unsigned POLL_FRAMES = 400;
  localparam int unsigned REG_TX_OVERRUNS = 21;
  localparam bit [15:0] REG_CTX_COUNTER_LIVE = 16'h5000;

  // One context of a test plan
  class am_top_context;
    int unsigned ctx;
    am_odu_kind_e kind;
    int slots[$];
    int port;
    am_tb_client client;
    longint unsigned running_since;
  endclass

  // COMMON STEPS
  class am_top_test;
    am_tb_env env;
    am_top_context plan[$];
    bit bank;
    bit used_slot[SLOTS];
    bit used_ctx[CONTEXTS];
    am_tb_link_e link[PORTS];
    longint unsigned clean_since[PORTS];
    longint unsigned lock_cycles[$];

    function new(am_tb_env env);
      this.env = env;
      clean_since[0] = 0;
      clean_since[1] = 0;
      foreach (used_slot[s]) used_slot[s] = 0;
      foreach (used_ctx[c]) used_ctx[c] = 0;
      link[0] = LINK_CLEAN;
      link[1] = LINK_CLEAN;
    endfunction

    function void note(string message);
      $display("NOTE %0t: %s", $time, message);
    endfunction

    task abort(string message);
      env.scoreboard.error(message);
      env.report();
      $display("TEST FAILED");
      $finish;
    endtask

    function am_top_context add_odu0(int port);
      am_top_context entry;
      real ppm;
      int s;
      int c;
      entry = new();
      do c = $urandom_range(CONTEXTS - 1); while (used_ctx[c]);
      do s = $urandom_range(SLOTS - 1); while (used_slot[s]);
      used_ctx[c] = 1;
      used_slot[s] = 1;
      entry.ctx = c;
      entry.kind = ODU0;
      entry.slots = '{s};
      entry.port = port;
      ppm = real'($urandom_range(200)) - 100.0;
      entry.client = env.add_client(c, ODU0, ppm);
      plan.push_back(entry);
      $display("RESULT ctx %0d slot %0d port %0d ppm %0.0f", c, s, port, ppm);
      return entry;
    endfunction

    function void start(am_top_context entry);
      entry.client.running = 1;
      entry.running_since  = env.cycle_count;
    endfunction

    // A LO ODU0 frame spans about 84 ODU4 frames and LO frame lock needs two,
    // so a context is only expected to be clear 200 frames after it started
    // and after its port came back.
    function bit settled(am_top_context entry);
      longint unsigned since;
      since = entry.running_since;
      if (clean_since[entry.port] > since) since = clean_since[entry.port];
      return env.cycle_count - since > longint'(200 * OTU_BEATS / LINE_RATE);
    endfunction

    function void set_link(int port, am_tb_link_e value);
      if (value == LINK_CLEAN && link[port] != LINK_CLEAN) clean_since[port] = env.cycle_count;
      link[port] = value;
      if (value == LINK_CLEAN && env.rx_gearbox[port].link != LINK_CLEAN) begin
        env.rx_gearbox[port].restart($urandom_range(WORD_BITS - 1));
      end
      env.rx_gearbox[port].link = value;
    endfunction

    task configure_lines();
      for (int p = 0; p < PORTS; p++) begin
        env.reg_write(env.port_reg(p, REG_LRX_LOF_FRAMES), 32'd8);
        env.reg_write(env.port_reg(p, REG_LRX_LOM_FRAMES), 32'd8);
        env.reg_write(env.port_reg(p, REG_LRX_LOS_CYCLES), 32'd256);
      end
    endtask

    // Every context of the plan into one bank, through the register window
    task write_bank(bit target);
      bit [31:0] control;
      env.reg_read(REG_TABLE_CTRL, control);
      env.reg_write(REG_TABLE_CTRL, 32'(target) << 4);
      foreach (plan[i]) begin
        am_top_context entry;
        bit [31:0] nominal;
        entry   = plan[i];
        nominal = am_tb_line_code::cm_nominal(entry.kind);
        env.tables.add_direct(target, entry.ctx, entry.kind, entry.slots, nominal);
        foreach (entry.slots[k]) begin
          env.reg_write(REG_SLOT_BASE + 16'(4 * entry.slots[k]), 32'h80 | entry.ctx);
        end
        env.reg_write(REG_CONTEXT_BASE + 16'(16 * entry.ctx) + 16'h4, 32'd0);
        env.reg_write(REG_CONTEXT_BASE + 16'(16 * entry.ctx) + 16'h8, nominal);
        env.reg_write(REG_CONTEXT_BASE + 16'(16 * entry.ctx), env.tables.cfg0_word(target, entry.ctx
                      ));
      end
    endtask

    task switch_to(bit target);
      bit [31:0] value;
      env.reg_write(REG_TABLE_CTRL, (32'(target) << 4) | 32'h1);
      for (int i = 0; i < POLL_FRAMES; i++) begin
        env.reg_read(REG_TABLE_CTRL, value);
        if (value[8] == target && !value[9]) begin
          bank = target;
          return;
        end
        env.wait_frames(1);
      end
      abort($sformatf("transmit bank did not switch to %0d (TABLE_CTRL %08h)", target, value));
    endtask

    task wait_port_bank(int port);
      bit [31:0] control;
      bit [31:0] status;
      longint unsigned start;
      start = env.cycle_count;
      for (int i = 0; i < POLL_FRAMES; i++) begin
        env.reg_read(REG_TABLE_CTRL, control);
        env.reg_read(env.port_reg(port, REG_LRX_STATUS), status);
        if (control[10+2*port] == bank && control[11+2*port] && status[4:0] == 5'b0) begin
          lock_cycles.push_back(env.cycle_count - start);
          return;
        end
        env.wait_frames(1);
      end
      abort($sformatf(
            "port %0d did not accept bank %0d (TABLE_CTRL %08h, LRX_STATUS %08h)",
            port,
            bank,
            control,
            status
            ));
    endtask

    task wait_lof(int port);
      bit [31:0] status;
      for (int i = 0; i < POLL_FRAMES; i++) begin
        env.reg_read(env.port_reg(port, REG_LRX_STATUS), status);
        if (status[1]) return;
        env.wait_frames(1);
      end
      abort($sformatf("port %0d never declared LOF (LRX_STATUS %08h)", port, status));
    endtask

    task select_ports();
      bit [31:0] select[3];
      foreach (select[i]) select[i] = '0;
      foreach (plan[i]) select[plan[i].ctx/32][plan[i].ctx%32] = plan[i].port[0];
      foreach (select[i]) env.reg_write(REG_EGR_SEL + 16'(4 * i), select[i]);
    endtask

    // Tables loaded into both banks, traffic ports locked
    task bring_up();
      bit [31:0] control;
      configure_lines();
      env.reg_read(REG_TABLE_CTRL, control);
      bank = control[8];
      write_bank(!bank);
      switch_to(!bank);
      select_ports();
      for (int p = 0; p < PORTS; p++) if (link[p] == LINK_CLEAN) wait_port_bank(p);
      write_bank(!bank);
      for (int p = 0; p < PORTS; p++) env.starve_check[p] = 1;
    endtask

    // Port status, backward defect and context failure against the links
    task check_defects(string when);
      bit [31:0] status;
      bit [31:0] ohm;
      bit [31:0] failed_contexts[3];
      bit failed;
      for (int p = 0; p < PORTS; p++) begin
        failed = link[p] != LINK_CLEAN;
        env.reg_read(env.port_reg(p, REG_LRX_STATUS), status);
        env.reg_read(env.port_reg(p, REG_OHM_STATUS), ohm);
        case (link[p])
          LINK_CLEAN: begin
            if (status[4:0] != 0) begin
              env.scoreboard.error(
                  $sformatf("%s: port %0d LRX_STATUS %08h on a clean line", when, p, status));
            end
          end
          LINK_LOS: begin
            if (!status[4]) begin
              env.scoreboard.error($sformatf(
                                   "%s: port %0d LRX_STATUS %08h without LOS", when, p, status));
            end
          end
          default: begin
            if (!status[1] || status[4]) begin
              env.scoreboard.error(
                  $sformatf("%s: port %0d LRX_STATUS %08h, expected LOF only", when, p, status));
            end
          end
        endcase
        if (ohm[0] != failed) begin
          env.scoreboard.error($sformatf("%s: port %0d SERVER_FAIL %0b", when, p, ohm[0]));
        end
        if (env.monitor[p].last_sm_bdi != failed) begin
          env.scoreboard.error(
              $sformatf("%s: line %0d sends SM BDI %0b", when, p, env.monitor[p].last_sm_bdi));
        end
        if (!failed && env.monitor[p].last_sm_bei != 0) begin
          env.scoreboard.error(
              $sformatf("%s: line %0d sends SM BEI %0d", when, p, env.monitor[p].last_sm_bei));
        end
      end
      for (int i = 0; i < 3; i++) env.reg_read(REG_CTX_SF + 16'(4 * i), failed_contexts[i]);
      foreach (plan[i]) begin
        failed = link[plan[i].port] != LINK_CLEAN;
        if (!failed && !settled(plan[i])) continue;
        if (failed_contexts[plan[i].ctx/32][plan[i].ctx%32] != failed) begin
          env.scoreboard.error($sformatf("%s: CTX_SF of ctx %0d is %0b", when, plan[i].ctx, !failed
                               ));
        end
      end
    endtask

    task read_counter(int p, int unsigned k, output bit [31:0] value);
      env.reg_read(env.port_reg(p, REG_COUNTER_LIVE + 16'(4 * k)), value);
    endtask

    task set_ais_allowed(bit allowed);
      foreach (plan[i]) env.scoreboard.ais_allowed[plan[i].ctx] = allowed;
    endtask

    task finish();
      am_tb_scoreboard sb;
      sb = env.scoreboard;

      // LINE FIGURES
      for (int p = 0; p < PORTS; p++) begin
        am_tb_line_monitor m;
        m = env.monitor[p];
        if (m.fec_bad_codewords != 0 || m.sm_bip_errors != 0 || m.pm_bip_errors != 0 ||
            m.jc_crc_errors != 0 || m.jc_range_errors != 0 || m.stuff_errors != 0 ||
            m.bank_errors != 0) begin
          sb.error($sformatf("line %0d: monitor errors (see RESULT lines)", p));
        end
        if (env.tx_starved[p] != 0) begin
          sb.error($sformatf("line %0d starved for %0d beats", p, env.tx_starved[p]));
        end
      end

      // STREAM BALANCE PER CONTEXT
      foreach (plan[i]) begin
        int unsigned c;
        int unsigned line_next;
        int unsigned egress_next;
        int unsigned written;
        c = plan[i].ctx;
        line_next = sb.next_seq[plan[i].port][c];
        egress_next = sb.next_seq[am_tb_scoreboard::EGRESS][c];
        written = plan[i].client.stream.next_seq;
        for (int p = 0; p < PORTS; p++) begin
          if (sb.words[p][c] == 0) sb.error($sformatf("line %0d carried no word of ctx %0d", p, c));
          $display("RESULT ctx%0d_line%0d_words %0d cm_min %0d cm_max %0d", c, p, sb.words[p][c],
                   sb.cm_min[p][c], sb.cm_max[p][c]);
        end
        $display("RESULT ctx%0d_written %0d egress_words %0d egress_ais_words %0d", c, written,
                 sb.words[am_tb_scoreboard::EGRESS][c], sb.ais_words[am_tb_scoreboard::EGRESS][c]);
        $display("RESULT ctx%0d_egress_frames_skipped_at_start %0d unaligned_resumes %0d", c,
                 sb.skipped_frames[c], sb.unaligned_resumes[c]);
        $display("RESULT ctx%0d_line_ahead_of_egress %0d written_ahead_of_line %0d", c,
                 int'(line_next) - int'(egress_next), int'(written) - int'(line_next));
        if (sb.words[am_tb_scoreboard::EGRESS][c] == 0) begin
          sb.error($sformatf("no egress word of ctx %0d", c));
        end else if (egress_next > line_next || line_next - egress_next > 20 + 64 + 16) begin
          sb.error($sformatf(
                   "ctx %0d: line at seq %0d, egress at seq %0d", c, line_next, egress_next));
        end
        if (written < line_next || written - line_next > 20 + 64 + 8) begin
          sb.error($sformatf(
                   "ctx %0d: written up to seq %0d, line at seq %0d", c, written, line_next));
        end
        if (env.ctl_vif.probe_valid) begin
          $display("RESULT ctx%0d_fill_max ingress %0d egress %0d", c, env.fill_max[0][c],
                   env.fill_max[1][c]);
        end
      end
      foreach (lock_cycles[i]) $display("RESULT port_lock_cycles_%0d %0d", i, lock_cycles[i]);
      $display("RESULT reset_accept_errors %0d", env.reset_accept_errors);
      if (env.reset_accept_errors != 0) sb.error("a port was active during reset");
      env.report();
      $display("RESULT scoreboard_errors %0d", sb.errors);
      if (sb.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endtask
  endclass

  // ONE ODU0 THROUGH ONE LOOPED PORT
  // The other port receives random words (port 0 under test) or no valid beat
  // (port 1 under test), so the path can only run through the port under test.
  class am_top_odu0_test extends am_top_test;
    int port;
    bit stall_other;
    am_top_context entry;

    function new(am_tb_env env, int port);
      super.new(env);
      this.port   = port;
      stall_other = 0;
    endfunction

    // Single bit errors far enough apart that no codeword holds two
    task fec_phase();
      bit [31:0] corrected;
      bit [31:0] uncorrectable;
      bit [31:0] sm_bip;
      bit [31:0] pm_bip;
      bit [31:0] jc;
      int unsigned injected;
      env.pulse_pm_tick();
      note("single bit errors on the channel");
      injected = 0;
      for (int i = 0; i < 20; i++) begin
        env.channel[port].bit_errors_pending = 1;
        injected++;
        env.wait_cycles(700);
      end
      env.wait_frames(4);
      read_counter(port, COUNTER_FEC_BYTES, corrected);
      read_counter(port, COUNTER_FEC_UNCORRECTABLE, uncorrectable);
      read_counter(port, COUNTER_SM_BIP, sm_bip);
      read_counter(port, COUNTER_PM_BIP, pm_bip);
      read_counter(port, COUNTER_JC, jc);
      $display("RESULT fec_injected_bit_errors %0d", injected);
      $display("RESULT fec_corrected_bytes %0d", corrected);
      $display("RESULT fec_uncorrectable %0d", uncorrectable);
      $display("RESULT sm_bip_errors_after_fec %0d", sm_bip);
      if (corrected != injected || uncorrectable != 0 || sm_bip != 0 || pm_bip != 0 || jc != 0) begin
        env.scoreboard.error($sformatf(
                             "after %0d single-bit errors: corrected %0d, uncorrectable %0d, SM BIP %0d, PM BIP %0d, JC %0d",
                             injected,
                             corrected,
                             uncorrectable,
                             sm_bip,
                             pm_bip,
                             jc
                             ));
      end
    endtask

    // The other transmitter holds ready low for 100 us (45000 cycles). Its own
    // line may lose words and frames meanwhile, so that sink is resynced.
    task stall_phase(int stalled);
      bit [31:0] overruns;
      bit [31:0] overflows;
      env.starve_check[stalled] = 0;
      env.monitor[stalled].demap_enable = 0;
      note($sformatf("port %0d transmit stalls", stalled));
      env.tx_gearbox[stalled].stall_left = 45000;
      env.wait_cycles(45000);
      note($sformatf("port %0d transmit resumes", stalled));

      // The stalled port recenters and restarts its frame, so its own line may show one
      // realignment (a cut frame, its codewords and the next BIP-8) but nothing after.
      env.wait_frames(8);
      begin
        am_tb_line_monitor m;
        m = env.monitor[stalled];
        $display("RESULT stalled_line_realignment fas_errors %0d bad_codewords %0d bip_errors %0d",
                 m.fas_errors, m.fec_bad_codewords, m.sm_bip_errors + m.pm_bip_errors);
        m.fec_bad_codewords = 0;
        m.sm_bip_errors = 0;
        m.pm_bip_errors = 0;
      end
      env.scoreboard.resync_sink(stalled);
      env.monitor[stalled].demap_enable = 1;
      env.wait_frames(100);
      read_counter(stalled, REG_TX_OVERRUNS, overruns);
      env.reg_read(REG_CTX_COUNTER_LIVE + 16'(16 * entry.ctx), overflows);
      $display("RESULT stalled_port_overruns %0d", overruns);
      $display("RESULT ingress_overflows %0d", overflows);
      if (overflows != 0)
        env.scoreboard.error($sformatf("ctx %0d overflowed on ingress", entry.ctx));
      env.starve_check[stalled] = 1;
    endtask

    task run();
      int other;
      other = 1 - port;
      if (!stall_other) set_link(other, (port == 0) ? LINK_GARBAGE : LINK_LOS);
      env.watchdog_cycles = 1_200_000;
      $display("RESULT rx_start_offset %0d", env.rx_gearbox[port].offset);

      // BRING-UP
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      entry = add_odu0(port);
      bring_up();
      start(entry);
      env.wait_frames(120);
      set_ais_allowed(0);

      // TRAFFIC CHANGE
      note("ingress hold of 400 cycles");
      entry.client.hold_cycles = 400;
      env.wait_frames(120);
      check_defects("first run");
      if (stall_other) stall_phase(other);
      fec_phase();

      // RESET UNDER TRAFFIC
      set_ais_allowed(1);
      note("reset under traffic");
      env.reset_dut(40, REG_VERSION, VERSION_VALUE);
      bring_up();
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(200);
      check_defects("after reset");
      finish();
    endtask
  endclass

  // FAILURES AND TABLE CHANGES ON BOTH PORTS
  class am_top_failure_test extends am_top_test;
    function new(am_tb_env env);
      super.new(env);
    endfunction

    task expect_ais(string when, longint unsigned baseline[CONTEXTS], int unsigned least);
      foreach (plan[i]) begin
        longint unsigned seen;
        seen = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][plan[i].ctx] - baseline[plan[i].ctx];
        $display("RESULT %s_ctx%0d_egress_ais_words %0d", when, plan[i].ctx, seen);
        if (seen < least) begin
          env.scoreboard.error(
              $sformatf("%s: ctx %0d sent %0d AIS words on egress", when, plan[i].ctx, seen));
        end
      end
    endtask

    task run();
      am_top_context   first;
      am_top_context   second;
      longint unsigned ais_before[CONTEXTS];
      env.watchdog_cycles = 1_500_000;

      // BRING-UP ON BOTH PORTS
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      first = add_odu0(0);
      bring_up();
      start(first);
      env.wait_frames(100);
      set_ais_allowed(0);

      // TABLE SWITCH WHILE PORT 1 IS IN LOF
      second = add_odu0(0);
      write_bank(!bank);
      note("port 1 receives garbage");
      set_link(1, LINK_GARBAGE);
      wait_lof(1);
      note("switch with port 1 in LOF");
      switch_to(!bank);
      wait_port_bank(0);
      start(second);
      env.wait_frames(20);
      check_defects("switch during LOF");

      // PORT 1 BACK, SECOND CONTEXT MOVED TO IT
      note("port 1 clean again");
      set_link(1, LINK_CLEAN);
      wait_port_bank(1);
      write_bank(!bank);
      env.scoreboard.ais_allowed[second.ctx] = 1;
      second.port = 1;
      note($sformatf("ctx %0d moves to port 1", second.ctx));
      select_ports();
      env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, second.ctx);
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("after the move");

      // BOTH PORTS DOWN, BACK IN REVERSE ORDER
      set_ais_allowed(1);
      foreach (ais_before[c]) ais_before[c] = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][c];
      foreach (plan[i]) env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, plan[i].ctx);
      note("both ports lose signal");
      set_link(0, LINK_LOS);
      set_link(1, LINK_LOS);
      env.wait_frames(60);
      check_defects("both ports down");
      expect_ais("both_down", ais_before, 100);
      note("port 1 back");
      set_link(1, LINK_CLEAN);
      wait_port_bank(1);
      env.wait_frames(10);
      check_defects("port 1 back");
      note("port 0 back");
      set_link(0, LINK_CLEAN);
      wait_port_bank(0);
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(100);
      check_defects("both ports back");
      finish();
    endtask
  endclass

  task automatic run(am_tb_env env);
    string name;
    int port;
    am_top_odu0_test odu0;
    am_top_failure_test failure;
    if (!$value$plusargs("TEST=%s", name)) name = "odu0";
    if (!$value$plusargs("PORT=%d", port)) port = 0;
    case (name)
      "odu0": begin
        odu0 = new(env, port);
        odu0.run();
      end
      "tx_stall": begin
        odu0 = new(env, port);
        odu0.stall_other = 1;
        odu0.run();
      end
      "failures": begin
        failure = new(env);
        failure.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
