package am_top_tests;
  import am_pkg::*;
  import am_tb_pkg::*;

  localparam int unsigned POLL_FRAMES = 400;
  localparam int unsigned RECOVER_FRAMES = 300;
  localparam int unsigned REG_TX_OVERRUNS = 21;
  localparam bit [15:0] REG_CTX_COUNTER_LIVE = 16'h5000;
  localparam int unsigned CTX_COUNTERS = 4;
  localparam bit [15:0] REG_TTI_SEL = 16'h8010;
  localparam bit [15:0] REG_TTI_DATA = 16'h8014;
  localparam bit [15:0] REG_LOOH_CTX_STATUS = 16'h8800;
  localparam bit [15:0] REG_BIP_SNAP = 16'h9000;
  localparam bit [15:0] REG_BEI_SNAP = 16'h9020;

  // One context of a test plan
  class am_top_context;
    int unsigned ctx;
    am_odu_kind_e kind;
    int slots[$];
    int port;
    am_tb_client client;
    longint unsigned running_since;
    bit [31:0] nominal;  // UQ16.16, 0 for the kind's own

    function int lowest_slot();
      int lowest;
      lowest = SLOTS;
      foreach (slots[k]) if (slots[k] < lowest) lowest = slots[k];
      return lowest;
    endfunction

    function bit [31:0] cm_nominal();
      return (nominal != 0) ? nominal : am_tb_line_code::cm_nominal(kind);
    endfunction
  endclass

  // COMMON STEPS
  class am_top_test;
    am_tb_env env;
    am_top_context plan[$];
    bit bank;
    bit used_slot[SLOTS];
    bit used_ctx[CONTEXTS];
    am_tb_link_e link[PORTS];
    longint unsigned switched_at;  // cycle at which TABLE_CTRL last showed a switch done
    longint unsigned clean_since[PORTS];
    longint unsigned lock_cycles[$];
    am_tb_looh_stream streams[CONTEXTS];  // contexts with LO overhead only
    am_tb_looh_setting settings[CONTEXTS];
    int unsigned checks;  // named checks of verdict()
    int unsigned failures;

    function new(am_tb_env env);
      this.env = env;
      clean_since[0] = 0;
      clean_since[1] = 0;
      switched_at = 0;
      checks = 0;
      failures = 0;
      foreach (used_slot[s]) used_slot[s] = 0;
      foreach (used_ctx[c]) used_ctx[c] = 0;
      foreach (streams[c]) begin
        streams[c]  = null;
        settings[c] = null;
      end
      link[0] = LINK_CLEAN;
      link[1] = LINK_CLEAN;
    endfunction

    function void note(string message);
      $display("NOTE %0t: %s", $time, message);
    endfunction

    function void verdict(string name, bit ok, string detail);
      checks++;
      if (ok) begin
        $display("PASS %s: %s", name, detail);
        return;
      end
      failures++;
      $display("FAIL %s: %s", name, detail);
      env.scoreboard.error($sformatf("%s: %s", name, detail));
    endfunction

    task abort(string message);
      env.scoreboard.error(message);
      env.report();
      $display("TEST FAILED");
      $finish;
    endtask

    // PLAN
    function int free_context();
      int c;
      do c = $urandom_range(CONTEXTS - 1); while (used_ctx[c]);
      used_ctx[c] = 1;
      return c;
    endfunction

    function void take_slots(int unsigned count, ref int slots[$]);
      int s;
      slots.delete();
      repeat (count) begin
        do s = $urandom_range(SLOTS - 1); while (used_slot[s]);
        used_slot[s] = 1;
        slots.push_back(s);
      end
    endfunction

    static function real random_ppm();
      return real'($urandom_range(200)) - 100.0;
    endfunction

    // An ODUflex of n slots at 95% of their capacity
    static function bit [31:0] flex_nominal(int unsigned slot_count);
      return 32'(longint'(real'(PAYLOAD_WORDS * slot_count) * 0.95 * 65536.0));
    endfunction

    function am_top_context add_odu0(int port);
      am_top_context entry;
      real ppm;
      entry = new();
      entry.ctx = free_context();
      entry.kind = ODU0;
      take_slots(1, entry.slots);
      entry.port = port;
      ppm = random_ppm();
      entry.client = env.add_client(entry.ctx, ODU0, ppm);
      plan.push_back(entry);
      $display("RESULT ctx %0d slot %0d port %0d ppm %0.0f", entry.ctx, entry.slots[0], port, ppm);
      return entry;
    endfunction

    // A context of the kind on random free slots, selected on the port, or on a random port
    // where port is negative
    function am_top_context add_plain(am_odu_kind_e kind, int unsigned slot_count, int port,
                                      bit [31:0] nominal = 0);
      am_top_context entry;
      real ppm;
      entry = new();
      entry.ctx = free_context();
      entry.kind = kind;
      entry.nominal = nominal;
      take_slots(slot_count, entry.slots);
      entry.port = (port < 0) ? $urandom_range(PORTS - 1) : port;
      ppm = random_ppm();
      entry.client = env.add_client(entry.ctx, kind, ppm, nominal);
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", entry.ctx,
               kind.name(), slot_count, entry.lowest_slot(), entry.port, ppm);
      return entry;
    endfunction

    function void start(am_top_context entry);
      entry.client.running = 1;
      entry.running_since  = env.cycle_count;
    endfunction

    // Cycles of one LO frame of a context at its client's rate
    function real lo_frame_cycles(am_top_context entry);
      return real'(ODU_WORDS) / entry.client.words_per_cycle;
    endfunction

    // A LO ODU0 frame spans about 84 ODU4 frames and LO frame lock needs two,
    // so a context is only expected to be clear 200 frames after it started
    // and after its port came back.
    virtual function bit settled(am_top_context entry);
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

    task reset_first();
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
    endtask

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
        nominal = entry.cm_nominal();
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
          switched_at = env.cycle_count;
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

    // Lockout holds a context on port 0. A forced switch puts it on port 1 and
    // needs the lockout cleared first, because a lockout refuses it.
    task select_ports();
      foreach (plan[i]) begin
        bit [15:0] command;
        command = REG_SNC_COMMAND + 16'(16 * plan[i].ctx);
        if (plan[i].port == 0) begin
          env.reg_write(command, 32'd1);
        end else begin
          env.reg_write(command, 32'd0);
          env.reg_write(command, 32'd2);
        end
      end
    endtask

    // The plan into one bank, in the way the test keeps its tables
    virtual task write_tables(bit target);
      write_bank(target);
    endtask

    // Tables loaded into both banks, traffic ports locked
    task bring_up();
      bit [31:0] control;
      configure_lines();
      env.reg_read(REG_TABLE_CTRL, control);
      bank = control[8];
      write_tables(!bank);
      switch_to(!bank);
      select_ports();
      for (int p = 0; p < PORTS; p++) if (link[p] == LINK_CLEAN) wait_port_bank(p);
      write_tables(!bank);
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

    // A recovered context leaves server failure at the second LO FAS after the next
    // multiframe start: one multiframe of 80 frames and two ODU0 frames of about 84 frames
    // each in the worst case, so 300 frames bound it with room for the register polls.
    task wait_relock(string when);
      bit [31:0] failed_contexts[3];
      bit pending;
      for (int f = 0; f < RECOVER_FRAMES; f++) begin
        for (int i = 0; i < 3; i++) env.reg_read(REG_CTX_SF + 16'(4 * i), failed_contexts[i]);
        pending = 0;
        foreach (plan[i]) begin
          if (link[plan[i].port] == LINK_CLEAN && failed_contexts[plan[i].ctx/32][plan[i].ctx%32])
            pending = 1;
        end
        if (!pending) return;
        env.wait_frames(1);
      end
      env.scoreboard.error(
          $sformatf(
          "%s: a context is still failed %0d frames after its port came back", when, RECOVER_FRAMES
          ));
    endtask

    // REGISTERS
    task read_port(int p, bit [15:0] offset, output bit [31:0] value);
      env.reg_read(env.port_reg(p, offset), value);
    endtask

    task write_port(int p, bit [15:0] offset, bit [31:0] value);
      env.reg_write(env.port_reg(p, offset), value);
    endtask

    task read_counter(int p, int unsigned k, output bit [31:0] value);
      env.reg_read(env.port_reg(p, REG_COUNTER_LIVE + 16'(4 * k)), value);
    endtask

    task read_context_counters(int c, output bit [31:0] value[CTX_COUNTERS]);
      for (int k = 0; k < CTX_COUNTERS; k++) begin
        env.reg_read(REG_CTX_COUNTER_LIVE + 16'(16 * c + 4 * k), value[k]);
      end
    endtask

    function bit [15:0] snc_reg(bit [15:0] base, int c);
      return base + 16'(16 * c);
    endfunction

    task set_ais_allowed(bit allowed);
      foreach (plan[i]) env.scoreboard.ais_allowed[plan[i].ctx] = allowed;
    endtask

    // Words of one context on its line and on egress against what it wrote
    function void balance(am_top_context entry);
      am_tb_scoreboard sb;
      int unsigned c;
      int unsigned line_next;
      int unsigned egress_next;
      int unsigned written;
      int unsigned reserve;
      int unsigned in_channel;
      sb = env.scoreboard;
      c = entry.ctx;
      reserve = 20 * entry.slots.size() + 64;

      // The line monitors sit ahead of the channel, so the words in flight
      // there are also allowed between line and egress
      in_channel = int'(real'(env.channel[entry.port].delay) * entry.client.words_per_cycle) + 1;
      line_next = sb.next_seq[entry.port][c];
      egress_next = sb.next_seq[am_tb_scoreboard::EGRESS][c];
      written = entry.client.stream.next_seq;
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
      end else if (egress_next > line_next || line_next - egress_next > reserve + in_channel + 16) begin
        sb.error($sformatf("ctx %0d: line at seq %0d, egress at seq %0d", c, line_next, egress_next
                 ));
      end
      if (written < line_next || written - line_next > reserve + 8) begin
        sb.error($sformatf("ctx %0d: written up to seq %0d, line at seq %0d", c, written, line_next
                 ));
      end
      if (env.ctl_vif.probe_valid) begin
        $display("RESULT ctx%0d_fill_max ingress %0d egress %0d", c, env.fill_max[0][c],
                 env.fill_max[1][c]);
      end
    endfunction

    // LO OVERHEAD
    task write_tti(int c, int level, bit expected, bit [7:0] bytes[TTI_BYTES]);
      int unsigned words;
      words = expected ? TTI_SAPI_DAPI_BYTES / 4 : TTI_BYTES / 4;
      env.reg_write(REG_TTI_SEL, 32'(c) | (32'(level) << 8) | (32'(expected) << 12));
      for (int w = 0; w < words; w++) begin
        env.reg_write(REG_TTI_DATA, {bytes[4*w], bytes[4*w+1], bytes[4*w+2], bytes[4*w+3]});
      end
    endtask

    task looh_status(int c, int p, output bit [7:0] defects[LEVELS]);
      bit [31:0] value[2];
      for (int k = 0; k < 2; k++) begin
        env.reg_read(REG_LOOH_CTX_STATUS + 16'(16 * c + 8 * p + 4 * k), value[k]);
      end
      for (int l = 0; l < LEVELS; l++) defects[l] = value[l/4][8*(l%4)+:8];
    endtask

    task looh_counters(int c, int p, output bit [31:0] bip[LEVELS], output bit [31:0] bei[LEVELS]);
      for (int l = 0; l < LEVELS; l++) begin
        env.reg_read(REG_BIP_SNAP + 16'(128 * c + 64 * p + 4 * l), bip[l]);
        env.reg_read(REG_BEI_SNAP + 16'(128 * c + 64 * p + 4 * l), bei[l]);
      end
    endtask

    // Until one context has carried the given number of its own frames
    task wait_ctx_frames(am_top_context entry, int unsigned frames);
      int unsigned goal;
      longint unsigned limit;
      goal  = streams[entry.ctx].next_frame() + frames;
      limit = env.cycle_count + longint'(lo_frame_cycles(entry) * (frames + 2) * 1.5);
      while (streams[entry.ctx].next_frame() < goal) begin
        if (env.cycle_count > limit) begin
          abort($sformatf("ctx %0d wrote frame %0d, %0d not reached", entry.ctx,
                          streams[entry.ctx].next_frame(), goal));
        end
        env.wait_frames(1);
      end
    endtask

    // CHECKS
    // Strict from here on, after one forward jump at most
    function void make_strict(int c);
      env.scoreboard.lenient[c] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.resync_context(s, c);
    endfunction

    function void check_line_errors(int p);
      if (env.monitor[p].has_errors()) begin
        env.scoreboard.error($sformatf("line %0d: monitor errors (see RESULT lines)", p));
      end
      if (env.tx_starved[p] != 0) begin
        env.scoreboard.error($sformatf("line %0d starved for %0d beats", p, env.tx_starved[p]));
      end
    endfunction

    function void report_verdict();
      am_tb_scoreboard sb;
      sb = env.scoreboard;
      $display("RESULT reset_accept_errors %0d", env.reset_accept_errors);
      if (env.reset_accept_errors != 0) sb.error("a port was active during reset");
      env.report();
      $display("RESULT scoreboard_errors %0d", sb.errors);
      if (sb.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endfunction

    task finish();
      for (int p = 0; p < PORTS; p++) check_line_errors(p);
      foreach (plan[i]) balance(plan[i]);
      foreach (lock_cycles[i]) $display("RESULT port_lock_cycles_%0d %0d", i, lock_cycles[i]);
      report_verdict();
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
      reset_first();
      entry = add_odu0(port);
      bring_up();
      start(entry);
      // With port 0 down, both copies count as failed until port 1 has locked the LO frame, and
      // the selector then takes port 1 from its next word, which is inside a frame.
      if (port == 1) env.scoreboard.expect_zero[am_tb_scoreboard::EGRESS][entry.ctx] = 0;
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
      reset_first();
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
      wait_relock("both ports back");
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(100);
      check_defects("both ports back");
      finish();
    endtask
  endclass

  // Selector status of a context
  localparam bit [15:0] REG_SNC_STATUS = 16'h6800;
  localparam int unsigned SNC_SELECTED = 4;

  // SELECTORS SETTLED BEFORE TRAFFIC
  // Until its client starts, a context is sent as ODU-AIS, on which both
  // copies find their LO frame. A forced switch written while the protection
  // copy has not found it yet is refused, so it is written again until it holds.
  // It then takes effect before any data reaches egress, as it would for a user
  // who commands the selectors before the traffic is turned up.
  task automatic wait_selectors(am_top_test test, string when);
    wait_selected(test.env, test.plan, when);
  endtask

  // Each context of the list on its port, with a refused forced switch written again
  task automatic wait_selected(am_tb_env env, am_top_context contexts[$], string when);
    bit [31:0] status;
    bit [31:0] command;
    bit pending;
    for (int f = 0; f <= RECOVER_FRAMES; f++) begin
      pending = 0;
      foreach (contexts[i]) begin
        env.reg_read(REG_SNC_STATUS + 16'(16 * contexts[i].ctx), status);
        if (status[SNC_SELECTED] != contexts[i].port[0]) begin
          pending = 1;

          // A forced switch written while SF-P was in force is refused, so it is written again
          if (contexts[i].port == 1) begin
            env.reg_read(REG_SNC_COMMAND + 16'(16 * contexts[i].ctx), command);
            if (command[2:0] != 3'd2) begin
              env.reg_write(REG_SNC_COMMAND + 16'(16 * contexts[i].ctx), 32'd2);
            end
          end
        end
      end
      if (!pending) begin
        $display("RESULT %s_selectors_settled_frames %0d", when, f);
        return;
      end
      env.wait_frames(1);
    end
    foreach (contexts[i]) begin
      env.reg_read(REG_SNC_STATUS + 16'(16 * contexts[i].ctx), status);
      if (status[SNC_SELECTED] != contexts[i].port[0]) begin
        env.scoreboard.error($sformatf(
                             "%s: ctx %0d SNC_STATUS %03h after %0d frames, port %0d wanted",
                             when,
                             contexts[i].ctx,
                             status[11:0],
                             RECOVER_FRAMES,
                             contexts[i].port
                             ));
      end
    end
  endtask

  // SELECTORS FOLLOWED THROUGH THEIR STATUS
  // The raw defects and signal fails are taken from SNC_STATUS, and the model
  // decides the request and the port from them. Signal fail after hold-off is
  // taken as the design shows it, since the hold-off timing has checks of its
  // own. A WTR that starts here is dated from the reads around the moment
  // REQUEST left SF, because a context leaves server failure only when its
  // words flow again, long after the port itself is back.
  class am_top_selector_reads;
    localparam real FRAME_CYCLES = 525.5;
    localparam int unsigned ST_SELECTED = 4;
    localparam int unsigned ST_WTR = 5;
    localparam int unsigned ST_SF_W = 6;
    localparam int unsigned ST_DEFECT_W = 8;
    am_tb_env env;
    am_tb_prot_model model;
    bit order_clears;  // both signal fails may clear between two reads
    longint unsigned last_check[CONTEXTS];
    bit status_sf[CONTEXTS];  // REQUEST was SF at the last status read
    longint unsigned sf_read_start[CONTEXTS];  // start of the last read showing SF
    longint unsigned sf_clear_early[CONTEXTS];  // cycles within which SF last gave way
    longint unsigned sf_clear_late[CONTEXTS];
    int unsigned commands_written;
    int unsigned ambiguous_clears;

    function new(am_tb_env env, am_tb_prot_model model, bit order_clears);
      this.env = env;
      this.model = model;
      this.order_clears = order_clears;
      foreach (last_check[c]) begin
        last_check[c] = 0;
        status_sf[c] = 0;
        sf_read_start[c] = 0;
        sf_clear_early[c] = 0;
        sf_clear_late[c] = 0;
      end
      commands_written = 0;
      ambiguous_clears = 0;
    endfunction

    // Every read notes when REQUEST leaves SF, which is where WTR starts
    task read_status(int c, output bit [31:0] value);
      longint unsigned start;
      start = env.cycle_count;
      env.reg_read(REG_SNC_STATUS + 16'(16 * c), value);
      if (value[3:0] == 4'(PROT_SF)) begin
        status_sf[c] = 1;
        sf_read_start[c] = start;
      end else if (status_sf[c]) begin
        status_sf[c] = 0;
        sf_clear_early[c] = sf_read_start[c];
        sf_clear_late[c] = env.cycle_count;
      end
    endtask

    task sync(int c, output bit [31:0] status);
      am_tb_prot_selector selector;
      longint unsigned read_early;
      longint unsigned read_late;
      selector = model.selector[c];
      read_early = env.cycle_count;
      read_status(c, status);
      read_late = env.cycle_count;
      selector.external_sf = 1;

      // With order_clears set, a selector found on protection with neither
      // signal fail left, and no command that holds it there, saw working
      // clear last, so the model passes through SF on working alone first
      if (order_clears && selector.sf[0] && selector.sf[1] &&
          status[ST_SF_W+1:ST_SF_W] == 2'b00 && status[ST_SELECTED] &&
          selector.command_held != PROT_CMD_FS && selector.command_held != PROT_CMD_LO) begin
        selector.sf[1] = 0;
        selector.visit(0);
        ambiguous_clears++;
      end
      for (int p = 0; p < PORTS; p++) begin
        selector.defect[p] = status[ST_DEFECT_W+p];
        selector.sf[p] = status[ST_SF_W+p];
      end
      selector.visit_poll(read_early, read_late, sf_clear_early[c], sf_clear_late[c],
                           last_check[c], status[ST_WTR], FRAME_CYCLES);
      last_check[c] = read_early;
    endtask

    // Status and command against the model, with ok clear where they differ
    task check(int c, string when, output bit [31:0] status, output bit ok);
      bit [31:0] command;
      am_tb_prot_selector selector;
      selector = model.selector[c];
      sync(c, status);
      env.reg_read(REG_SNC_COMMAND + 16'(16 * c), command);
      ok = status[3:0] == 4'(selector.request) && status[ST_SELECTED] == selector.selected &&
          status[ST_WTR] == selector.wtr_running && command[2:0] == 3'(selector.command_held);
      if (!ok) begin
        env.scoreboard.error($sformatf(
                             "%s: ctx %0d SNC_STATUS %03h command %0d, model request %s port %0d wtr %0b command %0d",
                             when, c, status[11:0], command[2:0], selector.request.name(),
                             selector.selected, selector.wtr_running, selector.command_held));
      end
    endtask

    // The design may serve a visit between the status read before the write
    // and the write itself. When the request after the write would rank the
    // command otherwise, either outcome is allowed and SNC_COMMAND decides.
    task send_command(int c, am_tb_prot_command_e command);
      am_tb_prot_selector selector;
      am_tb_prot_command_e held_before;
      bit [31:0] status;
      bit [31:0] value;
      bit accepted;
      selector = model.selector[c];
      sync(c, status);
      held_before = selector.command_held;
      accepted = selector.write_command(command);
      $display("NOTE %0t: ctx %0d command %s (model %s)", $time, c, command.name(),
               accepted ? "accepts" : "refuses");
      env.reg_write(REG_SNC_COMMAND + 16'(16 * c), 32'(command));

      // SAME VERDICT AFTER THE WRITE
      read_status(c, status);
      selector.command_held = held_before;
      if (selector.accepts(command, am_tb_prot_request_e'(status[3:0])) != accepted) begin
        env.reg_read(REG_SNC_COMMAND + 16'(16 * c), value);
        accepted = value[2:0] == 3'(command);
        $display("NOTE %0t: ctx %0d command %s met a visit, SNC_COMMAND reads %0d", $time, c,
                 command.name(), value[2:0]);
      end
      if (accepted) selector.command_held = command;
      commands_written++;
    endtask
  endclass

  // MIXED TRIBUTARIES UNDER RECONFIGURATION AND FAILURE
  // A core set of contexts is never touched. The others are failed, removed
  // and re-slotted, and new ones are added, one table switch per round.
  class am_top_isolation_test extends am_top_test;
    localparam int unsigned SETTLE_FRAMES = 200;
    localparam int unsigned ROUND_FRAMES = 300;
    localparam int unsigned FILL_STEP_LIMIT = 4;
    localparam int unsigned RESYNC_FRAMES = 800;
    int unsigned run_frames;
    longint unsigned traffic_start;
    longint unsigned frames_at_start;
    am_top_context churn[$];
    am_top_context retired[$];
    am_top_context to_start[$];
    am_top_context failed;
    int to_free[$];
    bit untouched[CONTEXTS];
    bit [31:0] counter_base[CONTEXTS][CTX_COUNTERS];
    longint unsigned ais_base;
    int unsigned adds;
    int unsigned removes;
    int unsigned reslots;
    int unsigned failures;
    int unsigned restores;
    int unsigned switches;
    int unsigned ais_missing;
    longint unsigned resync_until[CONTEXTS];

    function new(am_tb_env env, int unsigned run_frames);
      super.new(env);
      this.run_frames = run_frames;
      failed = null;
      foreach (untouched[c]) untouched[c] = 0;
      foreach (resync_until[c]) resync_until[c] = 0;
      adds = 0;
      removes = 0;
      reslots = 0;
      failures = 0;
      restores = 0;
      switches = 0;
      ais_missing = 0;
    endfunction

    task rearm_forever();
      forever begin
        env.wait_frames(1);
        for (int c = 0; c < CONTEXTS; c++) begin
          env.scoreboard.lenient[c] = resync_until[c] >= env.cycle_count;
        end
      end
    endtask

    // Touched contexts can stay out of LO frame for about seven of their own
    // frames, so only untouched ones are held to CTX_SF
    virtual function bit settled(am_top_context entry);
      return untouched[entry.ctx] && super.settled(entry);
    endfunction

    function int unsigned free_slots();
      int unsigned count;
      count = 0;
      foreach (used_slot[s]) if (!used_slot[s]) count++;
      return count;
    endfunction

    function int unsigned slots_in_use();
      int unsigned count;
      count = 0;
      foreach (plan[i]) count += plan[i].slots.size();
      return count;
    endfunction

    function int unsigned frames_run();
      return int'((env.cycle_count - traffic_start) * LINE_RATE / OTU_BEATS);
    endfunction

    // Context on random free slots and a random port at a random offset, not yet running
    function am_top_context add_context(am_odu_kind_e kind, int unsigned slot_count,
                                        bit [31:0] nominal);
      return add_plain(kind, slot_count, -1, nominal);
    endfunction

    // A touched context may jump forward more than once, because the ingress
    // flush and the egress recenter reach egress at different times, and its
    // egress frame start flag waits for LO frame delineation to recover. Both
    // are counted for it instead of failing, and words must still never repeat.
    function void touch(am_top_context entry);
      untouched[entry.ctx] = 0;
      entry.running_since = env.cycle_count;
      resync_until[entry.ctx] = env.cycle_count + longint'(RESYNC_FRAMES * OTU_BEATS / LINE_RATE);
      env.fill_watch[entry.ctx] = 0;
      env.scoreboard.ais_allowed[entry.ctx] = 1;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        env.scoreboard.resync_context(s, entry.ctx);
      end
    endfunction

    // Only the differences from the bank as last written, so that entries
    // that do not change are never rewritten
    task write_plan(bit target);
      am_slot_entry_t slot_want[SLOTS];
      am_ctx_cfg_t ctx_want[CONTEXTS];
      bit [15:0] base;
      foreach (slot_want[s]) slot_want[s] = '0;
      foreach (ctx_want[c]) ctx_want[c] = '0;
      foreach (plan[i]) begin
        ctx_want[plan[i].ctx].enable = 1'b1;
        ctx_want[plan[i].ctx].kind = plan[i].kind;
        ctx_want[plan[i].ctx].slot_count = SLOT_W'(plan[i].slots.size());
        ctx_want[plan[i].ctx].first_slot = SLOT_W'(plan[i].lowest_slot());
        ctx_want[plan[i].ctx].cm_nominal = plan[i].cm_nominal();
        for (int k = 0; k < plan[i].slots.size(); k++) begin
          slot_want[plan[i].slots[k]].valid = 1'b1;
          slot_want[plan[i].slots[k]].ctx   = CTX_W'(plan[i].ctx);
        end
      end
      env.reg_write(REG_TABLE_CTRL, 32'(target) << 4);
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_want[s] == env.tables.slot[target][s]) continue;
        env.tables.slot[target][s] = slot_want[s];
        env.reg_write(REG_SLOT_BASE + 16'(4 * s), 32'(slot_want[s]));
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ctx_want[c] == env.tables.contexts[target][c]) continue;
        env.tables.contexts[target][c] = ctx_want[c];
        base = REG_CONTEXT_BASE + 16'(16 * c);
        env.reg_write(base + 16'h4, 32'd0);
        env.reg_write(base + 16'h8, ctx_want[c].cm_nominal);
        env.reg_write(base, env.tables.cfg0_word(target, c));
      end
    endtask

    virtual task write_tables(bit target);
      write_plan(target);
    endtask

    task change_tables();
      write_plan(!bank);
      select_ports();
      switch_to(!bank);
      for (int p = 0; p < PORTS; p++) wait_port_bank(p);
      write_plan(!bank);
      switches++;
      foreach (to_free[i]) used_slot[to_free[i]] = 0;
      to_free.delete();
      foreach (to_start[i]) begin
        start(to_start[i]);
        resync_until[to_start[i].ctx] = env.cycle_count +
            longint'(RESYNC_FRAMES * OTU_BEATS / LINE_RATE);
      end
      to_start.delete();
    endtask

    // EVENTS
    function am_top_context pick_churn(int unsigned max_slots, am_top_context avoid);
      am_top_context choice[$];
      foreach (churn[i]) begin
        if (churn[i] != avoid && churn[i].client.running && churn[i].slots.size() <= max_slots)
        begin
          choice.push_back(churn[i]);
        end
      end
      if (choice.size() == 0) return null;
      return choice[$urandom_range(choice.size()-1)];
    endfunction

    function void drop_from(ref am_top_context list[$], am_top_context entry);
      foreach (list[i]) begin
        if (list[i] == entry) begin
          list.delete(i);
          return;
        end
      end
    endfunction

    task fail_one();
      am_top_context entry;
      entry = pick_churn(SLOTS, null);
      if (entry == null) return;
      touch(entry);
      entry.client.running = 0;
      failed = entry;
      ais_base = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][entry.ctx];
      failures++;
      note($sformatf("ctx %0d (%s) client stops", entry.ctx, entry.kind.name()));
    endtask

    task restore_one();
      longint unsigned ais;
      if (failed == null) return;
      ais = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][failed.ctx] - ais_base;
      $display("RESULT failed_ctx%0d_egress_ais_words %0d", failed.ctx, ais);
      if (ais == 0) begin
        ais_missing++;
        env.scoreboard.error($sformatf(
                             "ctx %0d: no ODU-AIS on egress after its client stopped", failed.ctx));
      end
      touch(failed);
      failed.client.running = 1;
      restores++;
      note($sformatf("ctx %0d client resumes", failed.ctx));
      failed = null;
    endtask

    function void remove_one(am_top_context avoid);
      am_top_context entry;
      entry = pick_churn(SLOTS, avoid);
      if (entry == null) return;
      touch(entry);
      entry.client.running = 0;
      drop_from(plan, entry);
      drop_from(churn, entry);
      retired.push_back(entry);
      foreach (entry.slots[k]) to_free.push_back(entry.slots[k]);
      removes++;
      note($sformatf("ctx %0d (%s) removed", entry.ctx, entry.kind.name()));
    endfunction

    function am_top_context reslot_one();
      am_top_context entry;
      entry = pick_churn(free_slots(), null);
      if (entry == null) return null;
      touch(entry);
      foreach (entry.slots[k]) to_free.push_back(entry.slots[k]);
      take_slots(entry.slots.size(), entry.slots);
      reslots++;
      note($sformatf(
           "ctx %0d (%s) re-slotted to first slot %0d",
           entry.ctx,
           entry.kind.name(),
           entry.lowest_slot()
           ));
      return entry;
    endfunction

    function void add_one();
      am_top_context entry;
      int unsigned room;
      int pick;
      room = free_slots();
      if (room == 0) return;
      pick = $urandom_range(3);
      if (pick == 3 && room >= 8) entry = add_context(ODU2, 8, 0);
      else if (pick == 2 && room >= 3) entry = add_context(ODUFLEX, 3, flex_nominal(3));
      else if (pick == 1 && room >= 2) entry = add_context(ODU1, 2, 0);
      else entry = add_context(ODU0, 1, 0);
      untouched[entry.ctx] = 0;
      churn.push_back(entry);
      to_start.push_back(entry);
      adds++;
      note($sformatf("ctx %0d (%s) added", entry.ctx, entry.kind.name()));
    endfunction

    // CHECKS
    task check_untouched();
      bit [31:0] value[CTX_COUNTERS];
      int unsigned counted;
      int unsigned byte_errors;
      int unsigned bip_errors;
      int unsigned counter_events;
      int unsigned sof_errors;
      int unsigned step_max[2];
      am_tb_scoreboard sb;
      sb = env.scoreboard;
      counted = 0;
      byte_errors = 0;
      bip_errors = 0;
      counter_events = 0;
      sof_errors = 0;
      step_max[0] = 0;
      step_max[1] = 0;
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        if (!untouched[c]) continue;
        counted++;
        byte_errors += sb.ctx_errors[c];
        bip_errors += sb.bip_ctx_errors[c];
        sof_errors += sb.sof_errors[c];
        for (int b = 0; b < 2; b++) begin
          if (env.fill_step_max[b][c] > step_max[b]) step_max[b] = env.fill_step_max[b][c];
        end
        read_context_counters(c, value);
        for (int k = 0; k < CTX_COUNTERS; k++) begin
          if (value[k] != counter_base[c][k]) begin
            counter_events++;
            sb.error($sformatf(
                     "untouched ctx %0d: counter %0d moved from %0d to %0d",
                     c,
                     k,
                     counter_base[c][k],
                     value[k]
                     ));
          end
        end
        if (sb.words[am_tb_scoreboard::EGRESS][c] < 2 * ODU_WORDS) begin
          sb.error(
              $sformatf(
              "untouched ctx %0d: only %0d egress words", c, sb.words[am_tb_scoreboard::EGRESS][c]
              ));
        end
      end
      $display("RESULT untouched_tributaries %0d", counted);
      $display("RESULT untouched_byte_errors %0d", byte_errors);
      $display("RESULT untouched_bip_errors %0d", bip_errors);
      $display("RESULT untouched_frame_start_flag_errors_at_start %0d", sof_errors);
      $display("RESULT untouched_counter_events %0d", counter_events);
      $display("RESULT untouched_fill_step_max ingress %0d egress %0d", step_max[0], step_max[1]);
    endtask

    task report_figures();
      am_tb_scoreboard sb;
      int unsigned byte_errors;
      int unsigned bip_errors;
      int unsigned sof_errors;
      int unsigned jumps;
      sb = env.scoreboard;
      byte_errors = 0;
      bip_errors = 0;
      sof_errors = 0;
      jumps = 0;
      foreach (sb.ctx_errors[c]) begin
        if (untouched[c]) continue;
        byte_errors += sb.ctx_errors[c];
        bip_errors += sb.bip_ctx_errors[c];
        sof_errors += sb.sof_errors[c];
        jumps += sb.jumps[c];
      end
      $display("RESULT isolation_frames %0d", frames_run());
      $display("RESULT line0_frames_in_run %0d", env.monitor[0].frames - frames_at_start);
      $display("RESULT tributaries_at_end %0d slots %0d", plan.size(), slots_in_use());
      $display("RESULT tributaries_removed %0d", retired.size());
      $display("RESULT touched_byte_errors %0d", byte_errors);
      $display("RESULT touched_frame_start_flag_errors %0d forward_jumps %0d", sof_errors, jumps);
      $display("RESULT touched_bip_errors %0d", bip_errors);
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        $display("RESULT %s_bip_checks %0d errors %0d", sb.sink_name(s), sb.bip_checks[s],
                 sb.bip_errors[s]);
      end
      $display("RESULT events adds %0d removes %0d reslots %0d failures %0d restores %0d", adds,
               removes, reslots, failures, restores);
      $display("RESULT table_switches %0d", switches);
      $display("RESULT failures_without_egress_ais %0d", ais_missing);
      if (env.scoreboard.bip_checks[am_tb_scoreboard::EGRESS] == 0) begin
        env.scoreboard.error("no egress PM BIP-8 was checked");
      end
    endtask

    // Both banks written, selectors settled and every context started
    task bring_up_plan();
      bring_up();
      wait_selectors(this, "bring_up");
      traffic_start   = env.cycle_count;
      frames_at_start = env.monitor[0].frames;
      foreach (plan[i]) begin
        resync_until[plan[i].ctx] = env.cycle_count + longint'(SETTLE_FRAMES * OTU_BEATS / LINE_RATE);
      end
      fork
        rearm_forever();
      join_none
      foreach (plan[i]) start(plan[i]);
    endtask

    // Untouched contexts are held to no AIS and their counters are taken as the base
    task settle_untouched();
      env.wait_frames(SETTLE_FRAMES);
      foreach (plan[i]) begin
        if (!untouched[plan[i].ctx]) continue;
        env.scoreboard.ais_allowed[plan[i].ctx] = 0;
        env.watch_fill_start(plan[i].ctx);
        read_context_counters(plan[i].ctx, counter_base[plan[i].ctx]);
      end
      env.fill_step_limit = FILL_STEP_LIMIT;
    endtask

    task run();
      env.watchdog_cycles = longint'((run_frames + 600) * OTU_BEATS / LINE_RATE);

      // The full payload load is about 0.85 words a cycle, so the sink stalls
      // less than in the other tests to keep up with it
      env.sink.stall_percent = 3;
      env.sink.burst_percent_x10 = 0;

      // INITIAL MIX
      reset_first();
      void'(add_context(ODU3, 31, 0));
      void'(add_context(ODU2E, 8, 0));
      void'(add_context(ODU1, 2, 0));
      repeat (14) void'(add_context(ODU0, 1, 0));
      foreach (plan[i]) untouched[plan[i].ctx] = 1;
      churn.push_back(add_context(ODU2, 8, 0));
      churn.push_back(add_context(ODU1, 2, 0));
      churn.push_back(add_context(ODUFLEX, 3, flex_nominal(3)));
      repeat (8) churn.push_back(add_context(ODU0, 1, 0));
      $display("RESULT tributaries_at_start %0d slots %0d", plan.size(), slots_in_use());
      if (slots_in_use() > SLOTS) abort($sformatf("%0d slots planned", slots_in_use()));

      // BRING-UP AND SETTLE
      bring_up_plan();
      settle_untouched();

      // ROUNDS
      while (frames_run() + ROUND_FRAMES + 100 < run_frames) begin
        longint unsigned round_start;
        am_top_context   reslotted;
        round_start = env.cycle_count;
        note($sformatf("round %0d at frame %0d", switches + 1, frames_run()));
        restore_one();
        fail_one();
        reslotted = reslot_one();
        add_one();
        remove_one(reslotted);
        change_tables();
        while (env.cycle_count - round_start < longint'(ROUND_FRAMES * OTU_BEATS / LINE_RATE)) begin
          env.wait_frames(1);
        end
      end
      restore_one();

      // LAST STRETCH
      while (frames_run() < run_frames) env.wait_frames(1);
      check_defects("end of run");
      check_untouched();
      report_figures();
      finish();
    endtask
  endclass

  // CM AT BOTH ENDS OF ITS RANGE
  // One ODUflex over all 80 slots, first at a low rate, then after a reset
  // under traffic at the full payload rate, where Cm reaches P.
  class am_top_cm_range_test extends am_top_test;
    localparam int unsigned FULL = PAYLOAD_WORDS * SLOTS;
    int unsigned low_words;
    int unsigned phase_frames;

    function new(am_tb_env env, int unsigned low_words, int unsigned phase_frames);
      super.new(env);
      this.low_words = low_words;
      this.phase_frames = phase_frames;
    endfunction

    function am_top_context add_flex(int unsigned words, real ppm);
      am_top_context entry;
      entry = new();
      entry.ctx = free_context();
      entry.kind = ODUFLEX;
      entry.nominal = 32'(words) << 16;
      for (int s = 0; s < SLOTS; s++) entry.slots.push_back(s);
      entry.port   = $urandom_range(PORTS - 1);
      entry.client = env.add_client(entry.ctx, ODUFLEX, ppm, entry.nominal);
      plan.push_back(entry);
      $display("RESULT ctx %0d oduflex slots 80 nominal_cm %0d port %0d ppm %0.1f", entry.ctx,
               words, entry.port, ppm);
      return entry;
    endfunction

    // Cm over the steady part of a phase, on both lines
    task measure(string name, am_top_context entry, int unsigned lowest, int unsigned highest);
      am_tb_scoreboard sb;
      sb = env.scoreboard;
      for (int p = 0; p < PORTS; p++) begin
        sb.cm_clear(p, entry.ctx);
      end
      env.wait_frames(phase_frames);
      for (int p = 0; p < PORTS; p++) begin
        int unsigned count;
        count = sb.cm_count[p][entry.ctx];
        $display(
            "RESULT %s_line%0d multiframes %0d cm_min %0d cm_max %0d cm_sum %0d data_words %0d",
            name, p, count, sb.cm_min[p][entry.ctx], sb.cm_max[p][entry.ctx],
            sb.cm_sum[p][entry.ctx], sb.cm_data[p][entry.ctx]);
        if (count == 0) sb.error($sformatf("%s: no multiframe seen on line %0d", name, p));
        else if (sb.cm_min[p][entry.ctx] < int'(lowest) || sb.cm_max[p][entry.ctx] > int'(highest))
          sb.error($sformatf("%s: line %0d Cm outside %0d to %0d", name, p, lowest, highest));
      end
    endtask

    task run();
      am_top_context low;
      am_top_context high;
      env.watchdog_cycles = longint'((3 * phase_frames + 1200) * OTU_BEATS / LINE_RATE);
      env.sink.stall_percent = 3;
      env.sink.burst_percent_x10 = 0;

      // LOW END
      reset_first();
      low = add_flex(low_words, 50.0);
      bring_up();
      start(low);
      env.wait_frames(300);
      set_ais_allowed(0);
      measure("low", low, 0, 2 * low_words);
      check_defects("low end");
      balance(low);

      // RESET UNDER TRAFFIC, THEN THE TOP END
      // The client runs 3 ppm below the full payload rate, so the fill loop
      // holds Cm at P with a rare P-1.
      set_ais_allowed(1);
      note("reset under traffic");
      env.reset_dut(40, REG_VERSION, VERSION_VALUE);
      low.client.running = 0;
      plan.delete();
      foreach (used_slot[s]) used_slot[s] = 0;
      high = add_flex(FULL, -3.0);
      bring_up();
      start(high);
      env.wait_frames(150);
      set_ais_allowed(0);
      measure("high", high, FULL - 16, FULL);
      for (int p = 0; p < PORTS; p++) begin
        if (env.scoreboard.cm_max[p][high.ctx] != int'(FULL)) begin
          env.scoreboard.error($sformatf("line %0d: Cm never reached %0d", p, FULL));
        end
      end
      check_defects("high end");
      finish();
    endtask
  endclass

  // PROTECTION SELECTORS
  // ODU0 contexts start on port 0 under automatic selection. One is moved by a
  // manual switch while the others run on, then a fibre cut and random data
  // move every selector, and WTR and hold-off are timed in frames.
  class am_top_protection_test extends am_top_test;
    localparam bit [15:0] REG_SNC_CFG = 16'h6000;
    localparam bit [15:0] REG_SNC_HOLDOFF = 16'h6004;
    localparam bit [15:0] REG_SNC_WTR = 16'h6008;
    localparam bit [15:0] REG_SNC_STATUS = 16'h6800;
    localparam real FRAME_CYCLES = OTU_BEATS / LINE_RATE;
    localparam int MOVE_LIMIT_CYCLES = 3 * 525;
    localparam int unsigned RELOCK_FRAMES = 250;  // LO frame lock of an ODU0 takes 2 of its frames

    function new(am_tb_env env);
      super.new(env);
    endfunction

    task write_all(bit [15:0] base, bit [31:0] value);
      foreach (plan[i]) env.reg_write(base + 16'(16 * plan[i].ctx), value);
    endtask

    task expect_status(string when, int request, int selected);
      bit [31:0] status;
      foreach (plan[i]) begin
        env.reg_read(REG_SNC_STATUS + 16'(16 * plan[i].ctx), status);
        if (status[3:0] != 4'(request) || status[4] != selected[0]) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d SNC_STATUS %08h, expected request %0d on port %0d",
                               when,
                               plan[i].ctx,
                               status,
                               request,
                               selected
                               ));
        end
      end
    endtask

    // Every context on the failed port is resynced, and AIS is allowed until it settles
    task expect_move(string when, int to_port);
      note($sformatf("%s: contexts expected on port %0d", when, to_port));
      foreach (plan[i]) begin
        env.scoreboard.ais_allowed[plan[i].ctx] = 1;
        env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, plan[i].ctx);
        plan[i].port = to_port;
      end
    endtask

    // Cycles from the port failure changing to the last selector of the mask reaching the target
    task time_move(string what, int port, bit rising, bit [CONTEXTS-1:0] mask, bit target,
                   int least_cycles, int most_cycles);
      longint unsigned declared;
      longint unsigned cycles;
      bit [CONTEXTS-1:0] want;
      want = target ? mask : '0;
      for (int i = 0; i < 400_000 && env.ctl_vif.port_sf[port] != rising; i++) env.wait_cycles(1);
      if (env.ctl_vif.port_sf[port] != rising) begin
        abort($sformatf("%s: port %0d failure never changed", what, port));
      end
      declared = env.cycle_count;
      while ((env.ctl_vif.sel_port & mask) != want
             && env.cycle_count - declared < 2 * longint'(most_cycles)) begin
        env.wait_cycles(1);
      end
      cycles = env.cycle_count - declared;
      $display("MEASURE top_%s cycles %0d frames %.3f", what, cycles, real'(cycles) / FRAME_CYCLES);
      if ((env.ctl_vif.sel_port & mask) != want) begin
        env.scoreboard.error(
            $sformatf(
            "%s: selectors %020h never reached port %0d", what, env.ctl_vif.sel_port, target));
      end else if (int'(cycles) < least_cycles || int'(cycles) > most_cycles) begin
        env.scoreboard.error($sformatf(
                             "%s: moved after %0d cycles, allowed %0d to %0d",
                             what,
                             cycles,
                             least_cycles,
                             most_cycles
                             ));
      end
    endtask

    // WTR of every context in the mask, dated from the status reads around the visit that
    // clears its SF on working, since a context leaves server failure after its port does.
    // The port can fail again shortly after its signal returns (the framer first keeps its old
    // alignment), and SF then comes back and restarts WTR. Each context is therefore read until
    // its selector moves, and only its last clear of SF counts. A clear read counts only when
    // port 0 was up throughout that read.
    task time_wtr(string what, bit [CONTEXTS-1:0] mask, int wtr_frames);
      localparam int STATUS_SF_W = 6;
      localparam int VISIT_SLACK_CYCLES = 432;
      longint unsigned recovered;
      longint unsigned limit;
      longint unsigned start;
      longint unsigned port_change;  // last change of port 0's failure
      longint unsigned sf_read[CONTEXTS];  // start of the last read showing SF on working
      longint unsigned clear_read[CONTEXTS];  // end of the first read showing it clear after that
      longint unsigned moved_at[CONTEXTS];
      longint unsigned least;
      longint unsigned most;
      longint unsigned clear_latest;
      longint unsigned wtr_shortest;
      longint unsigned wtr_longest;
      bit [CONTEXTS-1:0] cleared;
      bit [CONTEXTS-1:0] moved;
      bit [31:0] status;
      bit port_down;
      bit done;
      int port_returns;

      for (int i = 0; i < 400_000 && env.ctl_vif.port_sf[0]; i++) env.wait_cycles(1);
      if (env.ctl_vif.port_sf[0]) abort($sformatf("%s: port 0 failure never cleared", what));
      recovered = env.cycle_count;
      port_change = recovered;
      port_down = 0;
      port_returns = 0;
      done = 0;
      cleared = ~mask;
      moved = ~mask;
      foreach (sf_read[c]) begin
        sf_read[c] = recovered;
        clear_read[c] = 0;
        moved_at[c] = 0;
      end

      // PORT 0 FAILING AGAIN, AND THE MOVES, IN EVERY CYCLE
      fork
        while (!done) begin
          if (env.ctl_vif.port_sf[0] != port_down) begin
            port_down = env.ctl_vif.port_sf[0];
            port_change = env.cycle_count;
            if (port_down) begin
              port_returns++;
              cleared &= moved;
            end
          end
          for (int m = 0; m < CONTEXTS; m++) begin
            if (!moved[m] && !env.ctl_vif.sel_port[m]) begin
              moved[m] = 1'b1;
              moved_at[m] = env.cycle_count;
            end
          end
          env.wait_cycles(1);
        end
      join_none

      // SF PER CONTEXT, UNTIL EVERY SELECTOR HAS MOVED
      limit = recovered + longint'((200 + wtr_frames) * FRAME_CYCLES);
      while (moved != '1 && env.cycle_count < limit) begin
        for (int c = 0; c < CONTEXTS; c++) begin
          if (moved[c]) continue;
          start = env.cycle_count;
          env.reg_read(REG_SNC_STATUS + 16'(16 * c), status);
          if (status[STATUS_SF_W]) begin
            sf_read[c] = start;
            cleared[c] = 1'b0;
          end else if (!cleared[c] && !port_down && port_change < start) begin
            cleared[c] = 1'b1;
            clear_read[c] = env.cycle_count;
          end
        end
        env.wait_cycles(1);
      end
      done = 1;
      $display("RESULT %s_port0_failures_after_recovery %0d", what, port_returns);
      if (moved != '1) begin
        env.scoreboard.error($sformatf("%s: selectors %020h never returned to port 0", what, ~moved
                             ));
      end

      // BOUNDS FROM THE LAST SF CLEAR
      clear_latest = 0;
      wtr_shortest = '1;
      wtr_longest  = 0;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!mask[c] || moved_at[c] == 0) continue;
        if (!cleared[c]) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d returned at %0d without a read showing SF clear",
                               what,
                               c,
                               moved_at[c]
                               ));
          continue;
        end
        least = sf_read[c] + longint'((wtr_frames - 1) * FRAME_CYCLES);
        most  = clear_read[c] + longint'(wtr_frames * FRAME_CYCLES) + VISIT_SLACK_CYCLES;
        if (moved_at[c] < least || moved_at[c] > most) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d SF cleared between cycles %0d and %0d, moved at %0d, allowed %0d to %0d",
                               what,
                               c,
                               sf_read[c],
                               clear_read[c],
                               moved_at[c],
                               least,
                               most
                               ));
        end
        if (clear_read[c] > clear_latest) clear_latest = clear_read[c];
        if (moved_at[c] - clear_read[c] < wtr_shortest) wtr_shortest = moved_at[c] - clear_read[c];
        if (moved_at[c] - sf_read[c] > wtr_longest) wtr_longest = moved_at[c] - sf_read[c];
      end
      $display("MEASURE top_%s_sf_clear cycles %0d frames %.3f", what, clear_latest - recovered,
               real'(clear_latest - recovered) / FRAME_CYCLES);
      $display("MEASURE top_%s cycles %0d to %0d frames %.3f to %.3f", what, wtr_shortest,
               wtr_longest, real'(wtr_shortest) / FRAME_CYCLES, real'(wtr_longest) / FRAME_CYCLES);
    endtask

    task run();
      am_top_context moved;
      bit [CONTEXTS-1:0] all;
      bit [CONTEXTS-1:0] idle;
      int wtr_frames;
      int holdoff_frames;
      env.watchdog_cycles = 3_000_000;
      if (!env.ctl_vif.snc_probe_valid) abort("the protection probes are not wired");

      // BRING-UP ON PORT 0, THEN AUTOMATIC SELECTION
      // A context's LO frame locks on each port in its own time, so the lockout of bring-up
      // is cleared only once both copies are up.
      reset_first();
      for (int i = 0; i < 4; i++) void'(add_odu0(0));
      bring_up();
      foreach (plan[i]) start(plan[i]);
      env.wait_frames(200);
      set_ais_allowed(0);
      write_all(REG_SNC_COMMAND, 32'd0);
      all  = '1;
      idle = '1;
      foreach (plan[i]) idle[plan[i].ctx] = 1'b0;
      env.wait_frames(20);
      check_defects("bring-up");
      expect_status("bring-up", 0, 0);

      // MANUAL SWITCH OF ONE CONTEXT, THE OTHERS UNTOUCHED
      moved = plan[0];
      note($sformatf("ctx %0d manual switch to port 1", moved.ctx));
      env.scoreboard.ais_allowed[moved.ctx] = 1;
      env.scoreboard.resync_context(am_tb_scoreboard::EGRESS, moved.ctx);
      env.reg_write(REG_SNC_COMMAND + 16'(16 * moved.ctx), 32'd3);
      moved.port = 1;
      env.wait_frames(120);
      env.scoreboard.ais_allowed[moved.ctx] = 0;
      env.wait_frames(40);
      check_defects("manual switch");

      // FIBRE CUT ON PORT 0: RX VALID HELD LOW
      note("port 0 fibre cut");
      expect_move("fibre cut", 1);
      set_link(0, LINK_LOS);
      time_move("fibre_cut_port0_all_80", 0, 1, all, 1, 0, MOVE_LIMIT_CYCLES);
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("port 0 cut");
      expect_status("port 0 cut", 5, 1);

      // PORT 0 BACK, NON-REVERTIVE
      note("port 0 back");
      set_link(0, LINK_CLEAN);
      wait_port_bank(0);
      env.wait_frames(RELOCK_FRAMES);
      check_defects("port 0 back");
      expect_status("port 0 back", 1, 1);

      // RANDOM DATA ON PORT 1
      // Until the port declares LOF its demapper passes random words, which reach egress.
      note("port 1 receives random data");
      expect_move("random data", 0);
      foreach (plan[i]) env.scoreboard.foreign_allowed[plan[i].ctx] = 1;
      set_link(1, LINK_GARBAGE);
      time_move("random_data_port1_all_80", 1, 1, all, 0, 0, MOVE_LIMIT_CYCLES);
      env.wait_frames(120);
      foreach (plan[i]) begin
        $display("RESULT ctx%0d_egress_words_before_lof %0d", plan[i].ctx,
                 env.scoreboard.foreign_words[plan[i].ctx]);
        env.scoreboard.foreign_allowed[plan[i].ctx] = 0;
      end
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("port 1 random data");
      expect_status("port 1 random data", 7, 0);
      set_link(1, LINK_CLEAN);
      wait_port_bank(1);
      env.wait_frames(RELOCK_FRAMES);
      expect_status("port 1 back", 0, 0);

      // REVERTIVE WITH WAIT-TO-RESTORE
      // Only the contexts without traffic are timed, because those with traffic start WTR when
      // their LO frame locks again on port 0.
      wtr_frames = 30;
      note($sformatf("revertive, WTR %0d frames, port 0 cut and back", wtr_frames));
      for (int c = 0; c < CONTEXTS; c++) begin
        env.reg_write(REG_SNC_CFG + 16'(16 * c), 32'h10);
        env.reg_write(REG_SNC_WTR + 16'(16 * c), wtr_frames);
      end
      expect_move("WTR cut", 1);
      set_link(0, LINK_LOS);
      time_move("wtr_cut_port0_all_80", 0, 1, all, 1, 0, MOVE_LIMIT_CYCLES);
      env.wait_frames(100);
      set_ais_allowed(0);
      env.wait_frames(20);
      set_link(0, LINK_CLEAN);
      expect_move("WTR revert", 0);
      time_wtr("wtr_revert", idle, wtr_frames);
      wait_port_bank(0);
      env.wait_frames(RELOCK_FRAMES + wtr_frames);
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("after WTR");
      expect_status("after WTR", 0, 0);

      // HOLD-OFF: A SHORT CUT IS RIDDEN OUT, A LONG ONE SWITCHES
      // Only the contexts without traffic get the hold-off, because a context with traffic
      // loses its LO frame for longer than the cut.
      holdoff_frames = 40;
      note($sformatf("hold-off %0d frames, port 0 cut for 10 frames", holdoff_frames));
      for (int c = 0; c < CONTEXTS; c++) begin
        env.reg_write(REG_SNC_CFG + 16'(16 * c), 32'h0);
        env.reg_write(REG_SNC_HOLDOFF + 16'(16 * c), idle[c] ? holdoff_frames : 0);
      end
      expect_move("short cut", 1);
      set_link(0, LINK_LOS);
      env.wait_frames(10);
      set_link(0, LINK_CLEAN);
      env.wait_frames(holdoff_frames + 10);
      if ((env.ctl_vif.sel_port & idle) != '0) begin
        env.scoreboard.error($sformatf(
                             "a cut inside hold-off moved selectors %020h", env.ctl_vif.sel_port));
      end
      wait_port_bank(0);
      env.wait_frames(RELOCK_FRAMES);
      expect_move("manual back", 0);
      foreach (plan[i]) env.reg_write(REG_SNC_COMMAND + 16'(16 * plan[i].ctx), 32'd4);
      env.wait_frames(20);
      write_all(REG_SNC_COMMAND, 32'd0);
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("short cut");
      note("port 0 cut beyond hold-off");
      expect_move("long cut", 1);
      set_link(0, LINK_LOS);
      time_move("holdoff_expiry", 0, 1, idle, 1, int'((holdoff_frames - 1) * FRAME_CYCLES) - 80,
                int'(holdoff_frames * FRAME_CYCLES) + 240);
      env.wait_frames(120);
      set_ais_allowed(0);
      env.wait_frames(40);
      check_defects("long cut");
      finish();
    endtask
  endclass

  // COMMON STEPS ON DIRECT CONTEXTS
  class am_direct_test extends am_top_test;
    localparam int unsigned SETTLE_FRAMES = 250;

    function new(am_tb_env env);
      super.new(env);
    endfunction

    function void set_lenient(bit value);
      foreach (plan[i]) begin
        if (value) env.scoreboard.lenient[plan[i].ctx] = 1;
        else make_strict(plan[i].ctx);
      end
    endfunction

    // Bring-up on the plan's ports, then strict checks once every context has settled
    task bring_up_settled();
      reset_first();
      start_settled(SETTLE_FRAMES);
    endtask

    task start_settled(int unsigned settle_frames);
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(settle_frames);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
    endtask

    // The monitor of a port whose line was interrupted starts afresh, and the port must take its
    // bank again and relock its contexts
    task resume_line(int port, string when);
      env.monitor[port].restart();
      env.monitor[port].clear_errors();
      env.scoreboard.resync_sink(port);
      env.monitor[port].demap_enable = 1;
      env.starve_check[port] = 1;
      wait_port_bank(port);
      wait_relock(when);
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

  // AN OVERHEAD CHANNEL ON EACH PORT, AHEAD OF THE RECEIVE GEARBOX
  class am_channel_test extends am_direct_test;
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
        make_strict(plan[i].ctx);
        env.scoreboard.ais_allowed[plan[i].ctx] = 0;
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

    // Bring-up with ODUflex contexts, whose short LO frames relock quickly
    task bring_up_flex(int unsigned settle_frames);
      start_settled(settle_frames);
      for (int p = 0; p < PORTS; p++) begin
        if (env.monitor[p].offset != 0) abort($sformatf("line %0d monitor is not at bit offset 0", p));
      end
    endtask
  endclass

  task automatic run(am_tb_env env);
    string name;
    int port;
    am_top_odu0_test odu0;
    am_top_failure_test failure;
    am_top_isolation_test isolation;
    am_top_cm_range_test cm_range;
    am_top_protection_test protection;
    int unsigned frames;
    int unsigned low_words;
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
      "isolation": begin
        if (!$value$plusargs("FRAMES=%d", frames)) frames = 2000;
        isolation = new(env, frames);
        isolation.run();
      end
      "cm_range": begin
        if (!$value$plusargs("FRAMES=%d", frames)) frames = 240;
        if (!$value$plusargs("CM_LOW=%d", low_words)) low_words = 954;
        cm_range = new(env, low_words, frames);
        cm_range.run();
      end
      "protection": begin
        protection = new(env);
        protection.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
