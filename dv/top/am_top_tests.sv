package am_top_tests;
  import am_pkg::*;
  import am_tb_pkg::*;

  localparam int unsigned LOCK_POLL_FRAMES = 400;

  // ONE ODU0 THROUGH ONE LOOPED PORT
  class am_top_odu0_test;
    am_tb_env env;
    int port;
    int unsigned ctx;
    int unsigned slot;
    real ppm;
    bit bank;
    am_tb_client client;
    am_tb_link_e link[PORTS];
    longint unsigned lock_cycles[$];
    bit stall_other;

    function new(am_tb_env env, int port);
      this.env = env;
      this.port = port;
      ctx = $urandom_range(CONTEXTS - 1);
      slot = $urandom_range(SLOTS - 1);
      ppm = real'($urandom_range(200)) - 100.0;
      stall_other = 0;
    endfunction

    task abort(string message);
      env.scoreboard.error(message);
      env.report();
      $display("TEST FAILED");
      $finish;
    endtask

    task configure_lines();
      for (int p = 0; p < PORTS; p++) begin
        env.reg_write(env.port_reg(p, REG_LRX_LOF_FRAMES), 32'd8);
        env.reg_write(env.port_reg(p, REG_LRX_LOM_FRAMES), 32'd8);
        env.reg_write(env.port_reg(p, REG_LRX_LOS_CYCLES), 32'd256);
      end
    endtask

    // Write the idle bank, switch to it and wait for the transmit side
    task switch_tables();
      bit [31:0] value;
      bit [31:0] nominal;
      int slots[$];
      env.reg_read(REG_TABLE_CTRL, value);
      bank = !value[8];
      env.reg_write(REG_TABLE_CTRL, 32'(bank) << 4);
      nominal = am_tb_line_code::cm_nominal(ODU0);
      slots   = '{slot};
      env.tables.add_direct(bank, ctx, ODU0, slots, nominal);
      env.reg_write(REG_SLOT_BASE + 16'(4 * slot), 32'h80 | ctx);
      env.reg_write(REG_CONTEXT_BASE + 16'(16 * ctx) + 16'h4, 32'd0);
      env.reg_write(REG_CONTEXT_BASE + 16'(16 * ctx) + 16'h8, nominal);
      env.reg_write(REG_CONTEXT_BASE + 16'(16 * ctx), env.tables.cfg0_word(bank, ctx));
      env.reg_write(REG_TABLE_CTRL, (32'(bank) << 4) | 32'h1);
      for (int i = 0; i < LOCK_POLL_FRAMES; i++) begin
        env.reg_read(REG_TABLE_CTRL, value);
        if (value[8] == bank && !value[9]) return;
        env.wait_frames(1);
      end
      abort($sformatf("transmit bank did not switch to %0d (TABLE_CTRL %08h)", bank, value));
    endtask

    task select_port();
      bit [31:0] value;
      value = 32'(port) << (ctx % 32);
      env.reg_write(REG_EGR_SEL + 16'(4 * (ctx / 32)), value);
    endtask

    task wait_port_locked();
      bit [31:0] control;
      bit [31:0] status;
      longint unsigned start;
      start = env.cycle_count;
      for (int i = 0; i < LOCK_POLL_FRAMES; i++) begin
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

    task bring_up();
      configure_lines();
      switch_tables();
      select_port();
      wait_port_locked();
      for (int p = 0; p < PORTS; p++) env.starve_check[p] = 1;
    endtask

    // Port status and backward defect against the link each port was given
    task check_defects(string when);
      bit [31:0] status;
      bit [31:0] ohm;
      bit failed;
      for (int p = 0; p < PORTS; p++) begin
        failed = link[p] != LINK_CLEAN;
        env.reg_read(env.port_reg(p, REG_LRX_STATUS), status);
        env.reg_read(env.port_reg(p, REG_OHM_STATUS), ohm);
        case (link[p])
          LINK_CLEAN:
          if (status[4:0] != 0)
            env.scoreboard.error($sformatf(
                                 "%s: port %0d LRX_STATUS %08h on a clean line", when, p, status));
          LINK_LOS:
          if (!status[4])
            env.scoreboard.error($sformatf(
                                 "%s: port %0d LRX_STATUS %08h without LOS", when, p, status));
          default:
          if (!status[1] || status[4])
            env.scoreboard.error(
                $sformatf("%s: port %0d LRX_STATUS %08h, expected LOF only", when, p, status));
        endcase
        if (ohm[0] != failed) begin
          env.scoreboard.error($sformatf("%s: port %0d SERVER_FAIL %0b", when, p, ohm[0]));
        end
        if (env.monitor[p].last_sm_bdi != failed) begin
          env.scoreboard.error(
              $sformatf("%s: line %0d sends SM BDI %0b", when, p, env.monitor[p].last_sm_bdi));
        end
        if (link[p] == LINK_CLEAN && env.monitor[p].last_sm_bei != 0) begin
          env.scoreboard.error(
              $sformatf("%s: line %0d sends SM BEI %0d", when, p, env.monitor[p].last_sm_bei));
        end
      end
      env.reg_read(REG_CTX_SF + 16'(4 * (ctx / 32)), status);
      if (status[ctx%32]) env.scoreboard.error($sformatf("%s: CTX_SF set for ctx %0d", when, ctx));
    endtask

    task read_counter(int p, int unsigned k, output bit [31:0] value);
      env.reg_read(env.port_reg(p, REG_COUNTER_LIVE + 16'(4 * k)), value);
    endtask

    // Single bit errors far enough apart that no codeword holds two
    task fec_phase();
      bit [31:0] corrected;
      bit [31:0] uncorrectable;
      bit [31:0] sm_bip;
      bit [31:0] pm_bip;
      bit [31:0] jc;
      int unsigned injected;
      env.pulse_pm_tick();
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
      env.tx_gearbox[stalled].stall_left = 45000;
      env.wait_cycles(45000);
      env.wait_frames(4);
      env.scoreboard.resync_sink(stalled);
      env.monitor[stalled].demap_enable = 1;
      env.wait_frames(100);
      read_counter(stalled, 21, overruns);
      env.reg_read(16'h5000 + 16'(16 * ctx), overflows);
      $display("RESULT stalled_port_overruns %0d", overruns);
      $display("RESULT ingress_overflows %0d", overflows);
      if (overflows != 0) env.scoreboard.error($sformatf("ctx %0d overflowed on ingress", ctx));
      if (env.scoreboard.words[stalled][ctx] == 0)
        env.scoreboard.error("stalled line never resumed");
      env.starve_check[stalled] = 1;
    endtask

    task run();
      int other;
      longint unsigned phase_start;
      longint unsigned phase_words;
      other = 1 - port;
      link[port] = LINK_CLEAN;
      link[other] = (port == 0) ? LINK_GARBAGE : LINK_LOS;
      if (stall_other) link[other] = LINK_CLEAN;
      env.rx_gearbox[other].link = link[other];
      env.watchdog_cycles = 1_200_000;
      $display("RESULT port %0d", port);
      $display("RESULT ctx %0d", ctx);
      $display("RESULT slot %0d", slot);
      $display("RESULT client_ppm %0.0f", ppm);
      $display("RESULT rx_start_offset %0d", env.rx_gearbox[port].offset);

      // BRING-UP
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      client = env.add_client(ctx, ODU0, ppm);
      bring_up();
      client.running = 1;
      env.wait_frames(120);
      env.scoreboard.ais_allowed[ctx] = 0;

      // TRAFFIC CHANGE
      client.hold_cycles = 1500;
      env.wait_frames(120);
      check_defects("first run");
      if (stall_other) stall_phase(other);
      fec_phase();

      // RESET UNDER TRAFFIC
      env.scoreboard.ais_allowed[ctx] = 1;
      env.reset_dut(40, REG_VERSION, VERSION_VALUE);
      bring_up();
      env.wait_frames(120);
      env.scoreboard.ais_allowed[ctx] = 0;
      phase_start = env.cycle_count;
      phase_words = env.scoreboard.words[am_tb_scoreboard::EGRESS][ctx];
      env.wait_frames(200);
      check_defects("after reset");
      finish(phase_start, phase_words);
    endtask

    task finish(longint unsigned phase_start, longint unsigned phase_words);
      int unsigned line_next;
      int unsigned egress_next;
      int unsigned written;
      real egress_rate;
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
        if (env.tx_starved[p] != 0)
          sb.error($sformatf("line %0d starved for %0d beats", p, env.tx_starved[p]));
        if (sb.words[p][ctx] == 0)
          sb.error($sformatf("line %0d carried no word of ctx %0d", p, ctx));
        $display("RESULT line%0d_ctx_words %0d", p, sb.words[p][ctx]);
        $display("RESULT line%0d_cm_min %0d", p, sb.cm_min[p][ctx]);
        $display("RESULT line%0d_cm_max %0d", p, sb.cm_max[p][ctx]);
      end

      // STREAM BALANCE
      line_next = sb.next_seq[port][ctx];
      egress_next = sb.next_seq[am_tb_scoreboard::EGRESS][ctx];
      written = client.stream.next_seq;
      $display("RESULT ingress_words_written %0d", written);
      $display("RESULT words_on_line_not_yet_out %0d", line_next - egress_next);
      $display("RESULT words_written_not_yet_on_line %0d", written - line_next);
      if (sb.words[am_tb_scoreboard::EGRESS][ctx] == 0) sb.error("no egress word");
      else if (egress_next > line_next || line_next - egress_next > 20 + 64 + 16) begin
        sb.error($sformatf("line at seq %0d, egress at seq %0d", line_next, egress_next));
      end
      if (written < line_next || written - line_next > 20 + 64 + 8) begin
        sb.error($sformatf("written up to seq %0d, line at seq %0d", written, line_next));
      end

      // PACING OVER THE LAST PHASE
      egress_rate = real'(sb.words[am_tb_scoreboard::EGRESS][ctx] - phase_words) /
          real'(env.cycle_count - phase_start);
      $display("RESULT egress_rate_ppm_from_client %0.0f",
               (egress_rate / client.words_per_cycle - 1.0) * 1.0e6);
      $display("RESULT egress_ais_words %0d", sb.ais_words[am_tb_scoreboard::EGRESS][ctx]);
      foreach (lock_cycles[i]) $display("RESULT bring_up_lock_cycles_%0d %0d", i, lock_cycles[i]);
      if (env.ctl_vif.probe_valid) begin
        $display("RESULT ingress_fill_max %0d", env.fill_max[0][ctx]);
        $display("RESULT egress_fill_max %0d", env.fill_max[1][ctx]);
      end
      $display("RESULT reset_accept_errors %0d", env.reset_accept_errors);
      if (env.reset_accept_errors != 0) sb.error("a port accepted a transfer during reset");
      env.report();
      $display("RESULT scoreboard_errors %0d", sb.errors);
      if (sb.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endtask
  endclass

  task automatic run(am_tb_env env);
    string name;
    int port;
    am_top_odu0_test odu0;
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
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
