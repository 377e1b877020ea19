package am_top_prot_amp_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;
  import am_top_amp_tests::*;
  import am_top_fault_tests::*;
  import am_top_maint_tests::*;

  // REGISTERS
  localparam bit [15:0] REG_IRQ_MASK = 16'h0014;
  localparam bit [15:0] REG_GMX_CFG = 16'h0030;
  localparam bit [15:0] REG_LTX_CTRL = 16'h0010;  // port offsets
  localparam bit [15:0] REG_LEVEL_MODE = 16'h0014;
  localparam bit [15:0] REG_OHM_CFG = 16'h0018;
  localparam bit [15:0] REG_LTX_STAT = 16'h001C;
  localparam bit [15:0] REG_FECD_CFG = 16'h0040;
  localparam bit [15:0] REG_SNC_CFG = 16'h6000;
  localparam bit [15:0] REG_SNC_HOLDOFF = 16'h6004;
  localparam bit [15:0] REG_SNC_WTR = 16'h6008;
  localparam bit [15:0] REG_SNC_STATUS = 16'h6800;
  localparam bit [15:0] REG_SNC_SWITCHES = 16'h680C;
  localparam bit [15:0] REG_CTX_LIVE = 16'h5000;
  localparam bit [15:0] REG_CTX_SNAP = 16'h4000;
  localparam bit [15:0] REG_LOOH_CFG = 16'h8000;
  localparam bit [15:0] REG_LOOH_CTX_CFG = 16'h8400;
  localparam bit [15:0] REG_LOOH_CTX_STATUS = 16'h8800;

  // SNC_STATUS fields
  localparam int unsigned ST_SELECTED = 4;
  localparam int unsigned ST_WTR = 5;
  localparam int unsigned ST_SF_W = 6;
  localparam int unsigned ST_DEFECT_W = 8;

  // Reset values of the interface
  localparam bit [31:0] RESET_SNC_WTR = 32'd256_916_400;
  localparam bit [31:0] RESET_GMX_CFG = 32'd4096;
  localparam bit [31:0] RESET_LRX_FRAMES = 32'd2568;
  localparam bit [31:0] RESET_LRX_LOS = 32'd4096;

  // Selector timing
  localparam real FRAME_CYCLES = 525.5;
  localparam int unsigned MOVE_LIMIT_CYCLES = 1576;  // 3 ODU4 frames

  // OTU4 beat 383 + j of a frame carries payload word 358 + j
  localparam int unsigned ROW4_BEAT_TO_WORD = 25;

  // FAR-END RESTART CHANNEL
  // From a chosen beat of one frame the line carries random words, as when
  // the far end restarts there. The next frame is random too, except that its
  // MFAS, PM status and multiframe byte are the ones the receiver expects, so
  // it passes for a frame of the old stream. Random frames with FAS and MFAS
  // both wrong follow, then the old stream comes back at its own phase.
  class am_restart_channel extends am_line_fault_channel;
    localparam int unsigned STAGE_IDLE = 0;
    localparam int unsigned STAGE_RESTART = 1;
    localparam int unsigned STAGE_MATCH = 2;
    localparam int unsigned STAGE_MISSED = 3;
    int unsigned restart_beat;
    int unsigned missed_frames;
    int unsigned stage;
    int unsigned frames_left;
    bit armed;
    longint unsigned mark;  // monitor frame count at beat 0 of the restart frame

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay, monitor);
      stage = STAGE_IDLE;
      armed = 0;
      mark = 0;
    endfunction

    function void arm(int unsigned beat, int unsigned frames);
      restart_beat = beat;
      missed_frames = frames;
      armed = 1;
    endfunction

    function bit busy();
      return armed || stage != STAGE_IDLE;
    endfunction

    function void copy_byte(ref logic [WORD_BITS-1:0] data, input logic [WORD_BITS-1:0] genuine,
                            input int unsigned frame_byte);
      int unsigned k;
      k = frame_byte % WORD_BYTES;
      data[WORD_BITS-1-8*k-:8] = genuine[WORD_BITS-1-8*k-:8];
    endfunction

    virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
      logic [WORD_BITS-1:0] genuine;
      int unsigned beat;
      if (!busy() || !monitor.locked || monitor.offset != 0) begin
        super.push(data, now);
        return;
      end
      beat = monitor.beat;

      // STAGE AT EACH FRAME START
      if (beat == 0) begin
        if (armed) begin
          armed = 0;
          stage = STAGE_RESTART;
          mark  = monitor.frames;
        end else if (stage == STAGE_RESTART) begin
          stage = STAGE_MATCH;
        end else if (stage == STAGE_MATCH) begin
          stage = STAGE_MISSED;
          frames_left = missed_frames;
        end else if (stage == STAGE_MISSED) begin
          frames_left--;
          if (frames_left == 0) stage = STAGE_IDLE;
        end
      end

      // WORDS
      genuine = data;
      case (stage)
        STAGE_RESTART: if (beat >= restart_beat) data = random_word();
        STAGE_MATCH: begin
          data = random_word();
          if (beat == 0) begin
            if (data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN) data[WORD_BITS-1] ^= 1'b1;
            copy_byte(data, genuine, OH_MFAS);
          end
          if (beat == OTU_MF_BYTE / WORD_BYTES) begin
            copy_byte(data, genuine, OTU_PM_STATUS);
            copy_byte(data, genuine, OTU_MF_BYTE);
          end
        end
        STAGE_MISSED: begin
          data = random_word();
          if (beat == 0) begin
            if (data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN) data[WORD_BITS-1] ^= 1'b1;
            if (data[WORD_BITS-1-8*OH_MFAS-:8] == genuine[WORD_BITS-1-8*OH_MFAS-:8]) begin
              data[WORD_BITS-1-8*OH_MFAS] ^= 1'b1;
            end
          end
        end
        default: ;
      endcase
      words.push_back(data);
      stamps.push_back(now);
    endfunction
  endclass

  // SCOREBOARD OF THE RESTART FRAME
  // Line 0 words of the restart frame are split at the cut, where the new
  // stream begins. At egress each watched context notes its last own word
  // before the first word of another stream.
  class am_restart_scoreboard extends am_tb_scoreboard;
    am_tb_line_monitor monitor;
    bit recording;
    longint unsigned record_frame;
    int unsigned cut_word;
    int unsigned before_cut[CONTEXTS];
    int unsigned after_cut[CONTEXTS];
    int first_cut_seq[CONTEXTS];
    bit watching[CONTEXTS];
    bit foreign_seen[CONTEXTS];
    int last_own[CONTEXTS];  // last own word before the first foreign one

    function new(am_tb_line_monitor monitor);
      super.new();
      this.monitor = monitor;
      recording = 0;
      foreach (watching[c]) begin
        watching[c] = 0;
        clear_round(c);
      end
    endfunction

    function void clear_round(int unsigned c);
      before_cut[c] = 0;
      after_cut[c] = 0;
      first_cut_seq[c] = -1;
      foreign_seen[c] = 0;
      last_own[c] = -1;
    endfunction

    virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                     bit sof_known, bit sof, longint unsigned now);
      logic [LANE_BITS-1:0] id_lane;
      int seq;
      id_lane = data[WORD_BITS-1-LANE_BITS-:LANE_BITS];
      seq = int'(id_lane[55:24]);
      if (sink == 0 && recording && ctx < CONTEXTS && monitor.frames == record_frame) begin
        if (monitor.payload_at >= cut_word) begin
          after_cut[ctx]++;
          if (first_cut_seq[ctx] < 0) first_cut_seq[ctx] = seq;
        end else begin
          before_cut[ctx]++;
        end
      end
      if (sink == EGRESS && ctx < CONTEXTS && watching[ctx] && streams[ctx] != null &&
          !is_ais(data) && !foreign_seen[ctx]) begin
        if (id_lane[63:56] == 8'(8'h80 | ctx) && seq < int'(streams[ctx].next_seq)) begin
          last_own[ctx] = seq;
        end else begin
          foreign_seen[ctx] = 1;
        end
      end
      super.check_word(sink, ctx, data, sof_known, sof, now);
    endfunction
  endclass

  // FAR-END RESTART WITH A MATCHING MFAS
  // Five direct contexts of every size take port 0, held there by lockout,
  // and two others are forced onto port 1, which is never touched. In each
  // round port 0 receives the restart case from a random beat of row 4,
  // after the multiframe byte, so the restart frame keeps its own index. The
  // specification says that the restart frame is then delivered with the
  // words of the new stream from the restart on, and that the matching frame
  // after it is dropped because the frame after that is missed. So every
  // context of port 0 must deliver its words of the restart frame up to the
  // cut, then exactly as many foreign words as it has data positions after
  // the cut, and nothing of the matching frame.
  class am_restart_match_test extends am_verify_test;
    localparam int unsigned ROUNDS = 3;
    localparam int unsigned MISSED_FRAMES = 6;
    am_restart_channel channel;
    am_restart_scoreboard rsb;
    int unsigned total_foreign;
    int unsigned total_expected;

    function new(am_tb_env env);
      super.new(env);
      rsb = new(env.monitor[0]);
      env.scoreboard = rsb;
      for (int p = 0; p < PORTS; p++) env.monitor[p].scoreboard = rsb;
      channel = new(env.channel[0].delay, env.monitor[0]);
      env.channel[0] = channel;
      total_foreign = 0;
      total_expected = 0;

      // The 79 slots load egress to 0.87 words per cycle, where an ODU2
      // absorbs a TREADY stall of about 130 cycles, so stall bursts are kept
      // shorter than that
      env.sink.stall_percent = 3;
      env.sink.burst_cycles = 40;
    endfunction

    task read_counters(int c, output bit [31:0] value[4]);
      for (int k = 0; k < 4; k++) env.reg_read(REG_CTX_LIVE + 16'(16 * c + 4 * k), value[k]);
    endtask

    function bit on_port0(am_top_context entry);
      return entry.port == 0;
    endfunction

    task one_round(int round);
      int unsigned beat;
      longint unsigned foreign_base[CONTEXTS];
      longint unsigned limit;
      bit [31:0] counter_base[CONTEXTS][4];
      bit [31:0] counters[4];
      beat = $urandom_range(470, 384);
      foreach (plan[i]) read_counters(plan[i].ctx, counter_base[plan[i].ctx]);

      // ARM
      rsb.cut_word = beat - ROW4_BEAT_TO_WORD;
      foreach (plan[i]) begin
        int c;
        if (!on_port0(plan[i])) continue;
        c = plan[i].ctx;
        rsb.clear_round(c);
        rsb.watching[c] = 1;
        foreign_base[c] = rsb.foreign_words[c];
        rsb.lenient[c] = 1;
        rsb.ais_allowed[c] = 1;
        rsb.foreign_allowed[c] = 1;
      end
      note($sformatf("round %0d: far end restarts at beat %0d (payload word %0d)", round, beat,
                     rsb.cut_word));
      channel.arm(beat, MISSED_FRAMES);
      limit = env.cycle_count + longint'(4 * OTU_BEATS / LINE_RATE);
      while (channel.armed) begin
        if (env.cycle_count > limit) abort("the restart channel never started");
        @(posedge env.ctl_vif.clk);
      end
      rsb.record_frame = channel.mark + 2;
      rsb.recording = 1;
      while (channel.busy()) env.wait_frames(1);
      rsb.recording = 0;

      // RECOVERY
      env.wait_frames(4);
      wait_port_bank(0);
      wait_relock($sformatf("round %0d", round));
      env.wait_frames(10);

      // OUTCOME PER CONTEXT
      foreach (plan[i]) begin
        int c;
        int unsigned seen;
        int want_last;
        if (!on_port0(plan[i])) continue;
        c = plan[i].ctx;
        seen = int'(rsb.foreign_words[c] - foreign_base[c]);
        want_last = (rsb.after_cut[c] > 0) ? rsb.first_cut_seq[c] - 1 : -1;
        total_foreign += seen;
        total_expected += rsb.after_cut[c];
        $display("RESULT round%0d ctx %0d words_before_cut %0d after_cut %0d foreign_at_egress %0d last_own_before_foreign %0d expected %0d",
                 round, c, rsb.before_cut[c], rsb.after_cut[c], seen, rsb.last_own[c], want_last);
        if (rsb.before_cut[c] + rsb.after_cut[c] == 0) begin
          rsb.error($sformatf("round %0d ctx %0d: no word of the restart frame seen on line 0",
                              round, c));
        end
        if (seen != rsb.after_cut[c]) begin
          rsb.error($sformatf(
                    "round %0d ctx %0d: %0d foreign words at egress, the restart frame holds %0d after the cut",
                    round, c, seen, rsb.after_cut[c]));
        end
        if (rsb.after_cut[c] > 0 && rsb.last_own[c] != want_last) begin
          rsb.error($sformatf(
                    "round %0d ctx %0d: last own word before the new stream is seq %0d, the cut is at seq %0d",
                    round, c, rsb.last_own[c], rsb.first_cut_seq[c]));
        end
        rsb.watching[c] = 0;
        rsb.foreign_allowed[c] = 0;
      end

      // STRICT AGAIN
      foreach (plan[i]) begin
        if (!on_port0(plan[i])) continue;
        rsb.lenient[plan[i].ctx] = 0;
        for (int s = 0; s < am_tb_scoreboard::SINKS; s++) rsb.resync_context(s, plan[i].ctx);
        rsb.ais_allowed[plan[i].ctx] = 0;
      end
      env.wait_frames(20);
      check_defects($sformatf("after round %0d", round));

      // Context counters: ingress overflows, egress overflows, JC errors,
      // egress underflows. The contexts of port 1 must not count anything.
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        read_counters(c, counters);
        $display("RESULT round%0d ctx %0d port %0d counter_changes %0d %0d %0d %0d", round, c,
                 plan[i].port, counters[0] - counter_base[c][0], counters[1] - counter_base[c][1],
                 counters[2] - counter_base[c][2], counters[3] - counter_base[c][3]);
        if (!on_port0(plan[i]) && counters != counter_base[c]) begin
          rsb.error($sformatf("round %0d ctx %0d of port 1 counted events", round, c));
        end
      end
    endtask

    task run();
      env.watchdog_cycles = 900_000;
      void'(add_plain(ODU3, 31, 0));
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODU2E, 8, 0));
      void'(add_plain(ODUFLEX, 12, 0, flex_nominal(12)));
      void'(add_plain(ODU1, 2, 0));
      void'(add_plain(ODUFLEX, 10, 1, flex_nominal(10)));
      void'(add_plain(ODU2, 8, 1));
      bring_up_settled();
      if (env.monitor[0].offset != 0) abort("line 0 monitor is not at bit offset 0");
      for (int r = 0; r < int'(ROUNDS); r++) one_round(r);
      $display("RESULT restart_foreign_words %0d expected %0d", total_foreign, total_expected);
      foreach (plan[i]) begin
        if (on_port0(plan[i])) continue;
        $display("RESULT untouched ctx %0d byte_errors %0d bip_errors %0d", plan[i].ctx,
                 rsb.ctx_errors[plan[i].ctx], rsb.bip_ctx_errors[plan[i].ctx]);
      end
      finish();
    endtask
  endclass

  // RESET IN MID-TRAFFIC, THE STATE IT LEAVES AND THE FIRST ACCESS AFTER IT
  // rst_n, the one reset input, falls between clock edges while both lines
  // and both LO streams carry traffic, an ingress word is on offer and an
  // egress word waits for TREADY. Before each reset the registers that keep
  // their value in RAM or flops are written away from their reset values.
  // Round 0 resets with the management port idle, round 1 with a write whose
  // address was taken and whose data was not, round 2 with a read whose
  // response waits for RREADY. The master drops its valids in reset, as
  // AXI4-Lite asks, and in the first cycle after rst_n rises it offers a
  // read and a write of a register kept in RAM together with the held
  // ingress word. From the first edge of reset to the second edge after
  // release no ready of ingress or AXI4-Lite, no transmit valid, no
  // response valid and no egress valid may be high. Afterwards the first
  // read must return the reset value, the first write must take effect (or
  // be refused where the interface refuses it), no response may come for
  // the transaction cut by the reset, and every register listed must read
  // its reset value. The tables are then loaded again and every context
  // must run strict.
  class am_reset_access_test extends am_verify_test;
    localparam int unsigned ROUNDS = 3;
    localparam int unsigned START_FRAMES = 120;
    localparam int unsigned RESETTLE_FRAMES = 30;
    localparam int unsigned WINDOW_CYCLES = 400;
    bit in_reset;
    int unsigned tail_edges;
    int unsigned reset_edges;
    int unsigned ready_edges;
    int unsigned response_edges;
    int unsigned egress_edges;
    int unsigned register_checks;

    function new(am_tb_env env);
      super.new(env);
      in_reset = 0;
      tail_edges = 0;
      reset_edges = 0;
      ready_edges = 0;
      response_edges = 0;
      egress_edges = 0;
      register_checks = 0;
    endfunction

    // The synchronizer holds the logic in reset for two edges after rst_n
    // rises, so those edges are watched too
    task watch_reset();
      forever begin
        @(posedge env.ctl_vif.clk);
        if (!in_reset && tail_edges == 0) continue;
        if (!in_reset) tail_edges--;
        reset_edges++;
        if (env.ing_vif.tready || env.axil.vif.awready || env.axil.vif.wready ||
            env.axil.vif.arready || env.line_vif[0].tx_valid || env.line_vif[1].tx_valid) begin
          ready_edges++;
          if (ready_edges <= 3) begin
            env.scoreboard.error($sformatf(
                                 "reset edge %0d: ing_tready %0b awready %0b wready %0b arready %0b tx_valid %0b%0b",
                                 reset_edges, env.ing_vif.tready, env.axil.vif.awready,
                                 env.axil.vif.wready, env.axil.vif.arready,
                                 env.line_vif[1].tx_valid, env.line_vif[0].tx_valid));
          end
        end
        if (env.axil.vif.bvalid || env.axil.vif.rvalid) begin
          response_edges++;
          if (response_edges <= 3) begin
            env.scoreboard.error($sformatf("reset edge %0d: bvalid %0b rvalid %0b", reset_edges,
                                           env.axil.vif.bvalid, env.axil.vif.rvalid));
          end
        end
        if (env.egr_vif.tvalid) begin
          egress_edges++;
          if (egress_edges <= 3) begin
            env.scoreboard.error($sformatf("reset edge %0d: egr_tvalid high", reset_edges));
          end
        end
      end
    endtask

    function bit [15:0] snc_reg(bit [15:0] base, int c);
      return base + 16'(16 * c);
    endfunction

    task expect_value(bit [15:0] address, bit [31:0] want, string what);
      bit [31:0] value;
      env.reg_read(address, value);
      register_checks++;
      if (value != want) begin
        env.scoreboard.error($sformatf("%s (%04h) reads %08h after reset, reset value %08h", what,
                                       address, value, want));
      end
    endtask

    // Registers moved away from their reset values while traffic runs
    task dirty_registers();
      env.reg_write(REG_IRQ_MASK, 32'h0005_5000);
      env.reg_write(REG_GMX_CFG, 32'd5000);
      env.reg_write(REG_LOOH_CFG, 32'd5);
      for (int p = 0; p < PORTS; p++) env.reg_write(env.port_reg(p, REG_OHM_CFG), 32'd5);
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        env.reg_write(snc_reg(REG_SNC_CFG, c), 32'h10);
        env.reg_write(snc_reg(REG_SNC_HOLDOFF, c), 32'd7);
        env.reg_write(snc_reg(REG_SNC_WTR, c), 32'd77);
        env.reg_write(REG_LOOH_CTX_CFG + 16'(4 * c), 32'h1);
      end
    endtask

    // Every register of the list at its reset value, except the one written
    // in the first cycle
    task check_reset_values(int round, bit [15:0] skip);
      bit [31:0] control;
      bit [31:0] value;
      string when;
      when = $sformatf("reset %0d:", round);
      env.reg_read(REG_TABLE_CTRL, control);
      register_checks++;
      if (control[9:0] != 0) begin
        env.scoreboard.error($sformatf("%s TABLE_CTRL %08h after reset, WBANK, TX_BANK and SWITCH_PENDING 0",
                                       when, control));
      end
      expect_value(REG_CTRL, 32'd3, {when, " CTRL"});
      expect_value(REG_IRQ_MASK, 32'd0, {when, " IRQ_MASK"});
      expect_value(REG_GMX_CFG, RESET_GMX_CFG, {when, " GMX_CFG"});
      expect_value(REG_LOOH_CFG, 32'd3, {when, " LOOH_CFG"});
      for (int p = 0; p < PORTS; p++) begin
        expect_value(env.port_reg(p, REG_LRX_LOF_FRAMES), RESET_LRX_FRAMES, {when, " LRX_LOF_FRAMES"});
        expect_value(env.port_reg(p, REG_LRX_LOM_FRAMES), RESET_LRX_FRAMES, {when, " LRX_LOM_FRAMES"});
        expect_value(env.port_reg(p, REG_LRX_LOS_CYCLES), RESET_LRX_LOS, {when, " LRX_LOS_CYCLES"});
        expect_value(env.port_reg(p, REG_LTX_CTRL), 32'd0, {when, " LTX_CTRL"});
        expect_value(env.port_reg(p, REG_LEVEL_MODE), 32'h3, {when, " LEVEL_MODE"});
        expect_value(env.port_reg(p, REG_OHM_CFG), 32'h3, {when, " OHM_CFG"});
        expect_value(env.port_reg(p, REG_LTX_STAT), 32'h1, {when, " LTX_STAT"});
        expect_value(env.port_reg(p, REG_FECD_CFG), 32'h0, {when, " FECD_CFG"});
      end
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        if (snc_reg(REG_SNC_CFG, c) != skip) expect_value(snc_reg(REG_SNC_CFG, c), 0, {when, " SNC_CFG"});
        if (snc_reg(REG_SNC_HOLDOFF, c) != skip) begin
          expect_value(snc_reg(REG_SNC_HOLDOFF, c), 0, {when, " SNC_HOLDOFF"});
        end
        if (snc_reg(REG_SNC_WTR, c) != skip) begin
          expect_value(snc_reg(REG_SNC_WTR, c), RESET_SNC_WTR, {when, " SNC_WTR"});
        end
        expect_value(snc_reg(REG_SNC_COMMAND, c), 0, {when, " SNC_COMMAND"});

        // The selectors run from the first cycle and can switch while the
        // ports acquire frame, so the switch count is printed only
        env.reg_read(snc_reg(REG_SNC_SWITCHES, c), value);
        $display("RESULT reset%0d ctx %0d switches_since_reset %0d", round, c, value);
        if (REG_LOOH_CTX_CFG + 16'(4 * c) != skip) begin
          expect_value(REG_LOOH_CTX_CFG + 16'(4 * c), 0, {when, " CTX_CFG"});
        end
        for (int p = 0; p < PORTS; p++) begin
          for (int k = 0; k < 2; k++) begin
            expect_value(REG_LOOH_CTX_STATUS + 16'(16 * c + 8 * p + 4 * k), 0, {when, " CTX_STATUS"});
          end
        end
        for (int k = 0; k < 4; k++) begin
          expect_value(REG_CTX_LIVE + 16'(16 * c + 4 * k), 0, {when, " context counter"});
          expect_value(REG_CTX_SNAP + 16'(16 * c + 4 * k), 0, {when, " context counter snapshot"});
        end
      end

      // Both banks of the tables, read through WBANK
      for (int b = 0; b < 2; b++) begin
        env.reg_write(REG_TABLE_CTRL, 32'(b) << 4);
        foreach (plan[i]) begin
          int c;
          c = plan[i].ctx;
          for (int k = 0; k < 3; k++) begin
            expect_value(REG_CONTEXT_BASE + 16'(16 * c + 4 * k), 0, {when, " context table"});
          end
          foreach (plan[i].slots[k]) begin
            expect_value(REG_SLOT_BASE + 16'(4 * plan[i].slots[k]), 0, {when, " slot table"});
          end
        end
      end
      env.reg_write(REG_TABLE_CTRL, 32'd0);
    endtask

    // The transaction that the reset cuts: 1 a write whose address was taken
    // and whose data was never offered, 2 a read whose response waits
    task start_cut(int kind, int c);
      int unsigned waited;
      waited = 0;
      if (kind == 1) begin
        env.axil.vif.awaddr <= REG_GMX_CFG;
        env.axil.vif.awvalid <= 1'b1;
        env.axil.vif.bready <= 1'b0;
        do begin
          @(posedge env.ctl_vif.clk);
          waited++;
        end while (!env.axil.vif.awready && waited < 100);
        env.axil.vif.awvalid <= 1'b0;
        note("write address of GMX_CFG taken, no data offered");
      end else if (kind == 2) begin
        env.axil.vif.araddr <= REG_CTX_LIVE + 16'(16 * c);
        env.axil.vif.arvalid <= 1'b1;
        env.axil.vif.rready <= 1'b0;
        do begin
          @(posedge env.ctl_vif.clk);
          waited++;
        end while (!env.axil.vif.arready && waited < 100);
        env.axil.vif.arvalid <= 1'b0;
        repeat ($urandom_range(12, 2)) @(posedge env.ctl_vif.clk);
        note($sformatf("read of a context counter taken, response held (rvalid %0b)",
                       env.axil.vif.rvalid));
      end
      if (waited >= 100) abort("the transaction to cut was never taken");
    endtask

    task one_reset(int round, int unsigned edges);
      am_top_context first;
      am_top_context second;
      bit [15:0] read_address;
      bit [31:0] read_want;
      bit [15:0] write_address;
      bit [31:0] write_data;
      bit [1:0] write_resp_want;
      bit [31:0] read_data;
      bit [1:0] write_resp;
      bit aw_done;
      bit w_done;
      bit ar_done;
      bit ing_offered;
      bit ing_done;
      int unsigned responses_b;
      int unsigned responses_r;
      int unsigned cycles;
      int unsigned quiet;
      int unsigned ing_at;
      bit [31:0] value;
      first = plan[$urandom_range(plan.size() - 1)];
      second = plan[$urandom_range(plan.size() - 1)];

      // FIRST ACCESSES OF THE ROUND
      case (round)
        0: begin
          read_address = snc_reg(REG_SNC_WTR, first.ctx);
          read_want = RESET_SNC_WTR;
          write_address = snc_reg(REG_SNC_HOLDOFF, second.ctx);
          write_data = 32'd9;
          write_resp_want = 2'b00;
        end
        1: begin
          read_address = REG_CONTEXT_BASE + 16'(16 * first.ctx);
          read_want = 0;
          write_address = REG_SLOT_BASE + 16'(4 * second.slots[0]);
          write_data = 32'h80 | 32'(second.ctx);
          write_resp_want = 2'b10;
        end
        default: begin
          read_address = REG_CTX_LIVE + 16'(16 * first.ctx);
          read_want = 0;
          write_address = REG_LOOH_CTX_CFG + 16'(4 * second.ctx);
          write_data = 32'h1;
          write_resp_want = 2'b00;
        end
      endcase
      note($sformatf("reset %0d: %0d edges, first read %04h, first write %04h", round, edges,
                     read_address, write_address));
      dirty_registers();
      env.wait_frames(2);

      // ASSERTED BETWEEN EDGES
      start_cut(round, first.ctx);
      env.sink.stall_left = 40;
      do @(negedge env.ctl_vif.clk); while (!env.ing_vif.tvalid);
      env.ctl_vif.rst_n = 1'b0;
      in_reset = 1;
      env.axil.vif.awvalid <= 1'b0;
      env.axil.vif.wvalid <= 1'b0;
      env.axil.vif.arvalid <= 1'b0;
      env.axil.vif.bready <= 1'b0;
      env.axil.vif.rready <= 1'b0;
      for (int p = 0; p < PORTS; p++) begin
        env.starve_check[p] = 0;
        env.monitor[p].restart();
      end
      env.scoreboard.resync_all();
      env.tables.clear();
      set_ais_allowed(1);
      set_lenient(1);
      repeat (edges) @(posedge env.ctl_vif.clk);

      // RELEASED, WITH THE FIRST ACCESSES ON OFFER
      @(negedge env.ctl_vif.clk);
      env.ctl_vif.rst_n = 1'b1;
      in_reset = 0;
      tail_edges = 2;
      ing_offered = env.ing_vif.tvalid;
      env.axil.vif.awaddr <= write_address;
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.wdata <= write_data;
      env.axil.vif.wstrb <= 4'hF;
      env.axil.vif.wvalid <= 1'b1;
      env.axil.vif.bready <= 1'b1;
      env.axil.vif.araddr <= read_address;
      env.axil.vif.arvalid <= 1'b1;
      env.axil.vif.rready <= 1'b1;
      aw_done = 0;
      w_done = 0;
      ar_done = 0;
      ing_done = !ing_offered;
      ing_at = 0;
      responses_b = 0;
      responses_r = 0;
      read_data = 0;
      write_resp = 0;
      cycles = 0;
      quiet = 0;

      // Every response is counted until the port has been quiet for a while,
      // so a response to the cut transaction shows as a second one
      while (quiet < WINDOW_CYCLES && cycles < 4000) begin
        @(posedge env.ctl_vif.clk);
        cycles++;
        if (!aw_done && env.axil.vif.awvalid && env.axil.vif.awready) begin
          aw_done = 1;
          env.axil.vif.awvalid <= 1'b0;
        end
        if (!w_done && env.axil.vif.wvalid && env.axil.vif.wready) begin
          w_done = 1;
          env.axil.vif.wvalid <= 1'b0;
        end
        if (!ar_done && env.axil.vif.arvalid && env.axil.vif.arready) begin
          ar_done = 1;
          env.axil.vif.arvalid <= 1'b0;
        end
        if (env.axil.vif.bvalid && env.axil.vif.bready) begin
          responses_b++;
          if (responses_b == 1) write_resp = env.axil.vif.bresp;
        end
        if (env.axil.vif.rvalid && env.axil.vif.rready) begin
          responses_r++;
          if (responses_r == 1) read_data = env.axil.vif.rdata;
        end
        if (!ing_done && env.ing_vif.tvalid && env.ing_vif.tready) begin
          ing_done = 1;
          ing_at = cycles;
        end
        if (aw_done && w_done && ar_done && responses_b > 0 && responses_r > 0 && ing_done) quiet++;
      end
      env.axil.idle();
      $display("RESULT reset%0d_edges %0d write_responses %0d read_responses %0d ingress_taken_at %0d",
               round, edges, responses_b, responses_r, ing_at);
      $display("RESULT reset%0d_first_read %04h %08h first_write %04h response %0d", round,
               read_address, read_data, write_address, write_resp);
      if (!ing_offered) abort($sformatf("reset %0d: no ingress word on offer", round));
      if (!ing_done) env.scoreboard.error($sformatf("reset %0d: the ingress word was never taken", round));
      if (!(aw_done && w_done && ar_done)) begin
        abort($sformatf("reset %0d: first accesses not taken (aw %0b w %0b ar %0b)", round, aw_done,
                        w_done, ar_done));
      end
      if (responses_b != 1 || responses_r != 1) begin
        env.scoreboard.error($sformatf("reset %0d: %0d write and %0d read responses for one of each",
                                       round, responses_b, responses_r));
      end
      if (read_data != read_want) begin
        env.scoreboard.error($sformatf("reset %0d: first read of %04h gave %08h, reset value %08h",
                                       round, read_address, read_data, read_want));
      end
      if (write_resp != write_resp_want) begin
        env.scoreboard.error($sformatf("reset %0d: first write of %04h answered %0d, expected %0d",
                                       round, write_address, write_resp, write_resp_want));
      end

      // WHAT THE FIRST WRITE LEFT
      env.reg_read(write_address, value);
      $display("RESULT reset%0d_first_write_reads %08h", round, value);
      if (write_resp_want == 2'b00 && value != write_data) begin
        env.scoreboard.error($sformatf("reset %0d: %04h reads %08h after the first write of %08h",
                                       round, write_address, value, write_data));
      end
      if (write_resp_want != 2'b00 && value != 0) begin
        env.scoreboard.error($sformatf("reset %0d: refused write left %04h at %08h", round,
                                       write_address, value));
      end
      check_reset_values(round, write_address);
      if (write_resp_want == 2'b00) env.reg_write(write_address, 32'd0);

      // TABLES AGAIN, THEN STRICT
      bring_up();
      env.wait_frames(RESETTLE_FRAMES);
      wait_relock($sformatf("reset %0d", round));
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(20);
      check_defects($sformatf("after reset %0d", round));
    endtask

    // The contexts have LO frames of at most 11 ODU4 frames, so they settle
    // sooner than the 250 frames that an ODU0 needs
    task bring_up_quick();
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      bring_up();
      foreach (plan[i]) start(plan[i]);
      set_lenient(1);
      env.wait_frames(START_FRAMES);
      set_ais_allowed(0);
      set_lenient(0);
      env.wait_frames(10);
    endtask

    task run();
      env.watchdog_cycles = 900_000;
      fork
        watch_reset();
      join_none
      void'(add_plain(ODU2, 8, 0));
      void'(add_plain(ODU3, 31, 0));
      void'(add_plain(ODUFLEX, 12, 1, flex_nominal(12)));
      void'(add_plain(ODU2E, 8, 1));
      bring_up_quick();
      one_reset(0, 1);
      env.wait_frames($urandom_range(10, 5));
      one_reset(1, $urandom_range(10, 2));
      env.wait_frames($urandom_range(10, 5));
      one_reset(2, $urandom_range(100, 20));
      $display("RESULT reset_edges %0d ready_edges %0d response_edges %0d egress_valid_edges %0d registers_checked %0d",
               reset_edges, ready_edges, response_edges, egress_edges, register_checks);
      finish();
    endtask
  endclass

  // LINE CHANNEL WITH FAS ERRORS ON DEMAND
  // While hold is set every frame has its FAS errored, so the port goes out
  // of frame and then declares LOF, and no data word is touched.
  class am_fas_channel extends am_line_fault_channel;
    bit hold;

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay, monitor);
      hold = 0;
    endfunction

    virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
      if (hold && monitor.locked && monitor.offset == 0 && monitor.beat == 0 && plan.size() == 0) begin
        plan.push_back(FRAME_FAS);
      end
      super.push(data, now);
    endfunction
  endclass

  // RANDOM PROTECTION WITH CARRIERS OVER ALL 80 SLOTS
  // An ODU3 carrier (an ODU2 and six ODU1), an ODU2 carrier (three ODU1)
  // and seven direct contexts (ODU2, ODU2e, a 17-slot ODUflex, four ODU1)
  // fill the 80 slots. Every selector is 1+1 without hold-off, revertive
  // with a short WTR or non-revertive at random. Each of two rounds writes
  // two to four random commands, fails a random port, writes one or two more,
  // then fails the other port, and brings the ports back in a random order. The
  // failures are LOS, LOF, ODU4 AIS and random data, shuffled over the four
  // failures. The selector model decides from the raw defects and the
  // commands where every selector must rest after each step, and a failed
  // port must show its defect on every context. The selector probes time
  // each move against the declaration: the port's server failure, or for
  // random data the first missed frame, which starts within one frame of the
  // onset and reaches the demapper two decoder rows later. A move must come
  // within 3 ODU4 frames of it. Until the second port fails, a context that
  // rests on the clean port and was not commanded must see no byte, order,
  // BIP-8 or AIS error and no jump or move. The others may jump and carry
  // AIS, and may carry foreign words only within the far-end restart
  // residual of one ODU4 frame.
  class am_wide_protection_test extends am_amp_test;
    typedef enum int {
      FAIL_LOS,
      FAIL_LOF,
      FAIL_AIS,
      FAIL_RANDOM
    } failure_e;
    localparam int unsigned ROUNDS = 2;
    localparam int unsigned START_FRAMES = 100;
    localparam int unsigned CLEAN_FRAMES = 450;
    localparam int unsigned RANDOM_DECLARE_CYCLES = int'((OTU_BEATS + OTU_BEATS / 2) / LINE_RATE);
    am_tb_prot_model model;
    am_fas_channel faults[PORTS];
    am_top_context checked[$];
    bit revertive[CONTEXTS];
    bit port_failed[PORTS];
    failure_e port_kind[PORTS];
    bit touched_now[CONTEXTS];
    longint unsigned last_check[CONTEXTS];
    bit status_sf[CONTEXTS];
    longint unsigned sf_read_start[CONTEXTS];
    longint unsigned sf_clear_early[CONTEXTS];
    longint unsigned sf_clear_late[CONTEXTS];
    longint unsigned error_base[CONTEXTS];
    longint unsigned ais_base[CONTEXTS];
    int unsigned jump_base[CONTEXTS];
    longint unsigned foreign_base[CONTEXTS];
    longint unsigned pm_bip_base[PORTS];

    // MOVE TIMING
    bit watching;
    longint unsigned sf_rise;
    longint unsigned move_at[CONTEXTS];
    bit sel_before[CONTEXTS];
    real worst_move_frames[4];
    bit move_kind_seen[4];
    int unsigned moves_timed;
    int unsigned untouched_total;
    int unsigned commands_written;
    int unsigned ambiguous_clears;

    function new(am_tb_env env);
      super.new(env);
      model = new();
      for (int p = 0; p < PORTS; p++) begin
        faults[p] = new(env.channel[p].delay, env.monitor[p]);
        env.channel[p] = faults[p];
        port_failed[p] = 0;
      end
      foreach (last_check[c]) begin
        last_check[c] = 0;
        status_sf[c] = 0;
        sf_read_start[c] = 0;
        sf_clear_early[c] = 0;
        sf_clear_late[c] = 0;
        revertive[c] = 0;
        touched_now[c] = 0;
        move_at[c] = 0;
      end
      watching = 0;
      foreach (move_kind_seen[k]) begin
        move_kind_seen[k] = 0;
        worst_move_frames[k] = 0.0;
      end
      moves_timed = 0;
      untouched_total = 0;
      commands_written = 0;
      ambiguous_clears = 0;
    endfunction

    static function string kind_name(failure_e kind);
      case (kind)
        FAIL_LOS: return "los";
        FAIL_LOF: return "lof";
        FAIL_AIS: return "ais";
        default: return "random";
      endcase
    endfunction

    function am_top_context add_flex(int unsigned slot_count, real ppm);
      am_top_context entry;
      entry = new();
      entry.ctx = free_context();
      entry.kind = ODUFLEX;
      take_slots(slot_count, entry.slots);
      entry.port = 0;
      entry.nominal = am_verify_test::flex_nominal(slot_count);
      entry.client = env.add_client(entry.ctx, ODUFLEX, ppm, entry.nominal);
      directs.push_back(entry);
      untouched_direct[entry.ctx] = 1;
      $display("RESULT direct ctx %0d kind ODUFLEX slots %0d ppm %0.0f", entry.ctx, slot_count, ppm);
      return entry;
    endfunction

    function bit [15:0] snc_reg(bit [15:0] base, int c);
      return base + 16'(16 * c);
    endfunction

    // SELECTOR MODEL
    // Every read notes when REQUEST leaves SF, which is where WTR starts
    task snc_status(int c, output bit [31:0] value);
      longint unsigned start;
      start = env.cycle_count;
      env.reg_read(snc_reg(REG_SNC_STATUS, c), value);
      if (value[3:0] == 4'(PROT_SF)) begin
        status_sf[c] = 1;
        sf_read_start[c] = start;
      end else if (status_sf[c]) begin
        status_sf[c] = 0;
        sf_clear_early[c] = sf_read_start[c];
        sf_clear_late[c] = env.cycle_count;
      end
    endtask

    // The raw defects and the signal fail come from the design's status, and
    // the model decides the request and the port from them
    task sync_selector(int c, output bit [31:0] status);
      am_tb_prot_selector selector;
      longint unsigned read_early;
      longint unsigned read_late;
      selector = model.selector[c];
      read_early = env.cycle_count;
      snc_status(c, status);
      read_late = env.cycle_count;
      selector.external_sf = 1;

      // Both signal fails can clear between two reads, and their order
      // decides where the selector rests. One found on protection with
      // neither left, and no command that holds it there, saw working clear
      // last, so the model passes through SF on working alone first.
      if (selector.sf[0] && selector.sf[1] && status[ST_SF_W+1:ST_SF_W] == 2'b00 &&
          status[ST_SELECTED] && selector.command_held != PROT_CMD_FS &&
          selector.command_held != PROT_CMD_LO) begin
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

    task check_selector(int c, string when);
      bit [31:0] status;
      bit [31:0] command;
      am_tb_prot_selector selector;
      selector = model.selector[c];
      sync_selector(c, status);
      env.reg_read(snc_reg(REG_SNC_COMMAND, c), command);
      if (status[3:0] != 4'(selector.request) || status[ST_SELECTED] != selector.selected ||
          status[ST_WTR] != selector.wtr_running || command[2:0] != 3'(selector.command_held)) begin
        env.scoreboard.error($sformatf(
                             "%s: ctx %0d SNC_STATUS %03h command %0d, model request %s port %0d wtr %0b command %0d",
                             when, c, status[11:0], command[2:0], selector.request.name(),
                             selector.selected, selector.wtr_running, selector.command_held));
      end
      for (int p = 0; p < PORTS; p++) begin
        if (port_failed[p] && !(status[ST_DEFECT_W+p] && status[ST_SF_W+p])) begin
          env.scoreboard.error($sformatf("%s: ctx %0d SNC_STATUS %03h, port %0d has failed", when,
                                         c, status[11:0], p));
        end
      end
    endtask

    task check_all(string when);
      foreach (checked[i]) check_selector(checked[i].ctx, when);
      $display("NOTE %0t: selectors checked %s", $time, when);
    endtask

    // A visit between the status read and the write can change how the
    // command ranks, and then SNC_COMMAND decides
    task snc_command(int c, am_tb_prot_command_e command);
      am_tb_prot_selector selector;
      am_tb_prot_command_e held_before;
      bit [31:0] status;
      bit [31:0] value;
      bit accepted;
      selector = model.selector[c];
      sync_selector(c, status);
      held_before = selector.command_held;
      accepted = selector.write_command(command);
      note($sformatf("ctx %0d command %s (model %s)", c, command.name(),
                     accepted ? "accepts" : "refuses"));
      env.reg_write(snc_reg(REG_SNC_COMMAND, c), 32'(command));
      snc_status(c, status);
      selector.command_held = held_before;
      if (selector.accepts(command, am_tb_prot_request_e'(status[3:0])) != accepted) begin
        env.reg_read(snc_reg(REG_SNC_COMMAND, c), value);
        accepted = value[2:0] == 3'(command);
        note($sformatf("ctx %0d command %s met a visit, SNC_COMMAND reads %0d", c, command.name(),
                       value[2:0]));
      end
      if (accepted) selector.command_held = command;
      commands_written++;
    endtask

    // TOUCHED AND UNTOUCHED CONTEXTS
    function void set_touched(int c);
      touched_now[c] = 1;
      touch(c);
      env.scoreboard.switch_expected[c] = 1;
    endfunction

    function void begin_round();
      foreach (checked[i]) begin
        int c;
        c = checked[i].ctx;
        touched_now[c] = 0;
        error_base[c] = env.scoreboard.ctx_errors[c] + env.scoreboard.bip_ctx_errors[c];
        ais_base[c] = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][c];
        jump_base[c] = env.scoreboard.jumps[c];
        foreign_base[c] = env.scoreboard.foreign_words[c];
      end
    endfunction

    // A context is left alone by a failure of port p when it rests on the
    // other port and nothing will bring it back: no WTR, and no return to
    // working once port 0 is back
    function void plan_failure(int p, bit both);
      foreach (checked[i]) begin
        am_tb_prot_selector selector;
        int c;
        c = checked[i].ctx;
        selector = model.selector[c];
        if (both || selector.selected == p[0] || selector.wtr_running ||
            (p == 0 && selector.selected && revertive[c] && selector.command_held != PROT_CMD_FS)) begin
          if (!touched_now[c]) set_touched(c);
        end
      end
    endfunction

    // Words of one ODU4 frame that a context can take, the far-end restart
    // residual
    function int unsigned frame_share(am_top_context entry);
      foreach (subs[i]) begin
        if (subs[i].entry == entry) begin
          int unsigned carrier_words;
          int unsigned slots;
          int unsigned n;
          slots = am_tb_amp_geometry::slots_of(subs[i].carrier.kind);
          n = subs[i].carrier_slots.size();
          carrier_words = (subs[i].carrier.slots.size() * PAYLOAD_WORDS + SLOTS - 1) / SLOTS;
          return n * (carrier_words / slots) + ((n < carrier_words % slots) ? n : carrier_words % slots);
        end
      end
      return (entry.slots.size() * PAYLOAD_WORDS + SLOTS - 1) / SLOTS;
    endfunction

    // MOVE TIMING
    task watch_moves(int p, longint unsigned onset, int unsigned frames);
      longint unsigned limit;
      limit = env.cycle_count + longint'(real'(frames) * FRAME_CYCLES);
      sf_rise = 0;
      foreach (checked[i]) begin
        move_at[checked[i].ctx] = 0;
        sel_before[checked[i].ctx] = env.ctl_vif.sel_port[checked[i].ctx];
      end
      watching = 1;
      while (env.cycle_count < limit) begin
        @(posedge env.ctl_vif.clk);
        if (sf_rise == 0 && env.ctl_vif.port_sf[p]) sf_rise = env.cycle_count;
        foreach (checked[i]) begin
          int c;
          c = checked[i].ctx;
          if (move_at[c] == 0 && env.ctl_vif.sel_port[c] != sel_before[c]) move_at[c] = env.cycle_count;
        end
      end
      watching = 0;
    endtask

    function void judge_moves(string name, failure_e kind, longint unsigned onset,
                              bit moved_model[CONTEXTS]);
      longint unsigned declared;
      longint signed worst;
      int worst_ctx;
      int unsigned moved;
      worst = 0;
      worst_ctx = -1;
      moved = 0;
      declared = sf_rise;
      if (kind == FAIL_RANDOM) begin
        if (declared == 0 || declared > onset + RANDOM_DECLARE_CYCLES) begin
          declared = onset + RANDOM_DECLARE_CYCLES;
        end
      end else if (sf_rise == 0) begin
        env.scoreboard.error($sformatf("%s: no port server failure within the watch", name));
        declared = onset;
      end
      foreach (checked[i]) begin
        int c;
        longint signed took;
        c = checked[i].ctx;
        if (moved_model[c] && move_at[c] == 0) begin
          env.scoreboard.error($sformatf("%s: ctx %0d never moved, the model moves it", name, c));
        end
        if (!moved_model[c] && move_at[c] != 0) begin
          env.scoreboard.error($sformatf("%s: ctx %0d moved at cycle %0d, the model keeps it", name,
                                         c, move_at[c]));
        end
        if (move_at[c] == 0) continue;
        moved++;
        moves_timed++;
        took = longint'(move_at[c]) - longint'(declared);
        if (took > worst) begin
          worst = took;
          worst_ctx = c;
        end
        if (took > longint'(MOVE_LIMIT_CYCLES)) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d moved %0d cycles (%0.2f frames) after the declaration, target 3 frames",
                               name, c, took, real'(took) / FRAME_CYCLES));
        end
      end
      $display("RESULT %s onset_to_declaration %0d contexts_moved %0d worst_move_cycles %0d (%0.2f frames, ctx %0d)",
               name, longint'(declared) - longint'(onset), moved, worst, real'(worst) / FRAME_CYCLES,
               worst_ctx);
      if (!move_kind_seen[kind] || real'(worst) / FRAME_CYCLES > worst_move_frames[kind]) begin
        worst_move_frames[kind] = real'(worst) / FRAME_CYCLES;
      end
      move_kind_seen[kind] = 1;
    endfunction

    // FAILURES
    task fail_port(int p, failure_e kind, string name);
      bit selected_before[CONTEXTS];
      bit moved_model[CONTEXTS];
      longint unsigned onset;
      foreach (checked[i]) begin
        int c;
        c = checked[i].ctx;
        selected_before[c] = model.selector[c].selected;
        if (kind == FAIL_RANDOM && selected_before[c] == p[0]) env.scoreboard.foreign_allowed[c] = 1;
      end

      // ODU4-AIS turns the carriers' words to all-ones at an ODU4 frame
      // start, which falls anywhere in a carrier frame, so a sub-tributary
      // selected there may give one word that mixes data and pattern and
      // then pattern words up to the carrier's frame loss (the interface's
      // faults on a carrier)
      if (kind == FAIL_AIS) begin
        foreach (subs[i]) begin
          if (selected_before[subs[i].entry.ctx] != p[0]) continue;
          amp_sb.arm_fault(subs[i].entry.ctx, am_tb_amp_scoreboard::FAULT_PATTERN, AIS_BYTE,
                           am_tb_amp_geometry::fault_limit(subs[i].carrier_slots.size(),
                                                           subs[i].carrier.kind, 1), 1);
        end
      end
      note($sformatf("%s: port %0d fails by %s", name, p, kind_name(kind)));
      onset = env.cycle_count;
      watching = 1;
      fork
        watch_moves(p, onset, 20);
      join_none
      case (kind)
        FAIL_LOS: set_link(p, LINK_LOS);
        FAIL_LOF: faults[p].hold = 1;
        FAIL_AIS: begin
          pm_bip_base[p] = env.monitor[p].pm_bip_errors;
          env.reg_write(env.port_reg(p, REG_LTX_CTRL), 32'd1);
        end
        default: set_link(p, LINK_GARBAGE);
      endcase
      port_kind[p] = kind;
      while (watching) env.wait_frames(1);
      port_failed[p] = 1;
      check_all(name);
      foreach (checked[i]) begin
        int c;
        c = checked[i].ctx;
        moved_model[c] = selected_before[c] != model.selector[c].selected;
      end
      judge_moves(name, kind, onset, moved_model);
    endtask

    task recover_port(int p, string name);
      note($sformatf("%s: port %0d back from %s", name, p, kind_name(port_kind[p])));
      port_failed[p] = 0;
      case (port_kind[p])
        FAIL_LOS: set_link(p, LINK_CLEAN);
        FAIL_LOF: faults[p].hold = 0;
        FAIL_AIS: begin
          env.reg_write(env.port_reg(p, REG_LTX_CTRL), 32'd0);

          // The line monitor keeps the JC it read before the pattern frames
          // and would demap the next multiframe with it, so it starts afresh
          env.monitor[p].restart();
          env.scoreboard.resync_sink(p);
          foreach (carriers[i]) amp_sb.demux[p][carriers[i].ctx].blind();
        end
        default: set_link(p, LINK_CLEAN);
      endcase
      env.wait_frames(4);

      // The line monitor sees the pattern frames of ODU4-AIS, whose PM BIP-8
      // byte is the pattern, so those counts are taken out
      if (port_kind[p] == FAIL_AIS) begin
        $display("RESULT %s line%0d_pm_bip_errors_under_ais %0d", name, p,
                 env.monitor[p].pm_bip_errors - pm_bip_base[p]);
        env.monitor[p].pm_bip_errors = pm_bip_base[p];
      end
      wait_port_bank(p);
    endtask

    // Until no selector shows a defect, a signal fail or WTR. A context that
    // is clean stays so without a new failure, so only the others are read.
    // Every read steps the model, so it follows the order in which the two
    // copies come back.
    task wait_all_clean(string when);
      bit [31:0] status;
      int pending[$];
      foreach (checked[i]) pending.push_back(checked[i].ctx);
      for (int f = 0; f < int'(CLEAN_FRAMES); f++) begin
        for (int i = 0; i < pending.size(); i++) begin
          sync_selector(pending[i], status);
          if (status[9:6] == 0 && !status[ST_WTR]) begin
            pending.delete(i);
            i--;
          end
        end
        if (pending.size() == 0) begin
          $display("RESULT %s clean_after_frames %0d", when, f);
          return;
        end
        env.wait_frames(1);
      end
      abort($sformatf("%s: a selector still shows a defect or WTR %0d frames on", when, CLEAN_FRAMES));
    endtask

    task random_command(string when);
      int c;
      am_tb_prot_command_e command;
      c = checked[$urandom_range(checked.size() - 1)].ctx;
      command = am_tb_prot_command_e'($urandom_range(4));
      set_touched(c);
      note($sformatf("%s: ctx %0d gets %s", when, c, command.name()));
      snc_command(c, command);
    endtask

    // Contexts left alone so far in the round: no byte, order, BIP-8, AIS
    // or foreign word and no jump
    function void check_untouched(string name);
      int unsigned untouched;
      untouched = 0;
      foreach (checked[i]) begin
        int c;
        longint unsigned errors;
        longint unsigned ais;
        int unsigned jumps;
        longint unsigned foreign;
        c = checked[i].ctx;
        if (touched_now[c]) continue;
        errors = env.scoreboard.ctx_errors[c] + env.scoreboard.bip_ctx_errors[c] - error_base[c];
        ais = env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][c] - ais_base[c];
        jumps = env.scoreboard.jumps[c] - jump_base[c];
        foreign = env.scoreboard.foreign_words[c] - foreign_base[c];
        untouched++;
        $display("RESULT %s untouched ctx %0d errors %0d egress_ais_words %0d jumps %0d", name, c,
                 errors, ais, jumps);
        if (errors != 0 || ais != 0 || jumps != 0 || foreign != 0) begin
          env.scoreboard.error($sformatf(
                               "%s: untouched ctx %0d had %0d errors, %0d egress AIS words, %0d jumps, %0d foreign words",
                               name, c, errors, ais, jumps, foreign));
        end
      end
      untouched_total += untouched;
      $display("RESULT %s untouched_contexts %0d", name, untouched);
    endfunction

    // Touched contexts may jump and carry AIS, but lose no byte in what they
    // deliver, and carry foreign words only within the residual
    function void check_touched(string name);
      foreach (checked[i]) begin
        int c;
        longint unsigned errors;
        longint unsigned foreign;
        c = checked[i].ctx;
        errors = env.scoreboard.ctx_errors[c] + env.scoreboard.bip_ctx_errors[c] - error_base[c];
        foreign = env.scoreboard.foreign_words[c] - foreign_base[c];
        $display("RESULT %s ctx %0d errors %0d egress_ais_words %0d jumps %0d foreign_words %0d bound %0d",
                 name, c, errors, env.scoreboard.ais_words[am_tb_scoreboard::EGRESS][c] - ais_base[c],
                 env.scoreboard.jumps[c] - jump_base[c], foreign, frame_share(checked[i]));
        if (errors != 0) env.scoreboard.error($sformatf("%s: ctx %0d had %0d byte errors", name, c, errors));
        if (foreign > frame_share(checked[i])) begin
          env.scoreboard.error($sformatf("%s: ctx %0d carried %0d foreign words, the residual allows %0d",
                                         name, c, foreign, frame_share(checked[i])));
        end
      end
    endfunction

    task strict_again();
      foreach (checked[i]) begin
        int c;
        c = checked[i].ctx;
        env.scoreboard.foreign_allowed[c] = 0;
        env.scoreboard.switch_expected[c] = 0;
        env.scoreboard.ais_allowed[c] = 0;
        amp_sb.disarm_fault(c);
        make_strict(c);
      end
    endtask

    task one_round(int round, failure_e first_kind, failure_e second_kind);
      string name;
      int p;
      int first_back;
      name = $sformatf("round%0d", round);
      begin_round();

      // COMMANDS
      repeat ($urandom_range(4, 2)) random_command(name);
      env.wait_frames(3);
      check_all({name, " commands"});

      // FIRST PORT
      p = $urandom_range(1);
      plan_failure(p, 0);
      fail_port(p, first_kind, $sformatf("%s_port%0d_%s", name, p, kind_name(first_kind)));
      repeat ($urandom_range(2, 1)) random_command({name, " under failure"});
      env.wait_frames(3);
      check_all({name, " commands under failure"});
      check_untouched($sformatf("%s_port%0d", name, p));

      // SECOND PORT, WHICH TOUCHES EVERY CONTEXT
      foreach (checked[i]) if (!touched_now[checked[i].ctx]) set_touched(checked[i].ctx);
      fail_port(1 - p, second_kind, $sformatf("%s_port%0d_%s", name, 1 - p, kind_name(second_kind)));

      // RECOVERY IN A RANDOM ORDER
      first_back = $urandom_range(1);
      recover_port(first_back, name);
      env.wait_frames(3);
      check_all($sformatf("%s port %0d back", name, first_back));
      recover_port(1 - first_back, name);
      env.wait_frames(3);
      check_all($sformatf("%s port %0d back", name, 1 - first_back));
      wait_all_clean(name);
      check_all({name, " clean"});
      env.wait_frames(5);
      check_touched(name);
      strict_again();
      env.wait_frames(5);
    endtask

    // Egress behind the line by no more than the receive path and the
    // egress capacity of the context (20 words per slot and 67 pool words),
    // and never ahead of it by more than one carrier frame, which the line
    // monitor hands over only when the next one starts
    function void balance_moved(am_top_context entry, int unsigned slot_count);
      am_tb_scoreboard sb;
      int c;
      int unsigned path;
      int line_next;
      int egress_next;
      sb = env.scoreboard;
      c = entry.ctx;
      path = int'(real'(RX_PATH_CYCLES + env.channel[0].delay + env.channel[1].delay) *
                  entry.client.words_per_cycle) + 20 * slot_count + 67;
      line_next = int'(sb.next_seq[0][c] > sb.next_seq[1][c] ? sb.next_seq[0][c] : sb.next_seq[1][c]);
      egress_next = int'(sb.next_seq[am_tb_scoreboard::EGRESS][c]);
      $display("RESULT ctx%0d written %0d line %0d egress %0d egress_words %0d egress_ais_words %0d",
               c, entry.client.stream.next_seq, line_next, egress_next,
               sb.words[am_tb_scoreboard::EGRESS][c], sb.ais_words[am_tb_scoreboard::EGRESS][c]);
      if (sb.words[am_tb_scoreboard::EGRESS][c] == 0) sb.error($sformatf("no egress word of ctx %0d", c));
      if (line_next - egress_next > int'(path) || egress_next - line_next > int'(PAYLOAD_WORDS)) begin
        sb.error($sformatf("ctx %0d: line at seq %0d, egress at seq %0d, %0d apart at most", c,
                           line_next, egress_next, path));
      end
    endfunction

    task finish_wide();
      am_tb_scoreboard sb;
      sb = env.scoreboard;
      for (int p = 0; p < PORTS; p++) begin
        am_tb_line_monitor m;
        m = env.monitor[p];
        if (m.fec_bad_codewords != 0 || m.sm_bip_errors != 0 || m.pm_bip_errors != 0 ||
            m.jc_crc_errors != 0 || m.jc_range_errors != 0 || m.stuff_errors != 0 ||
            m.bank_errors != 0) begin
          sb.error($sformatf("line %0d: monitor errors (see RESULT lines)", p));
        end
        if (env.tx_starved[p] != 0) sb.error($sformatf("line %0d starved for %0d beats", p, env.tx_starved[p]));
      end
      foreach (subs[i]) balance_moved(subs[i].entry, subs[i].carrier_slots.size());
      foreach (directs[i]) balance_moved(directs[i], directs[i].slots.size());
      sb.report_switches("wide");
      for (int k = 0; k < 4; k++) begin
        if (!move_kind_seen[k]) continue;
        $display("RESULT worst_move_%s %0.2f frames", kind_name(failure_e'(k)), worst_move_frames[k]);
      end
      $display("RESULT moves_timed %0d commands %0d untouched_context_checks %0d both_clear_between_reads %0d",
               moves_timed, commands_written, untouched_total, ambiguous_clears);
      $display("RESULT reset_accept_errors %0d", env.reset_accept_errors);
      if (env.reset_accept_errors != 0) sb.error("a port was active during reset");
      env.report();
      $display("RESULT scoreboard_errors %0d", sb.errors);
      if (sb.errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED");
    endtask

    task run();
      am_amp_carrier big;
      am_amp_carrier compact;
      failure_e kinds[4];
      int n;
      env.watchdog_cycles = 1_400_000;
      n = 0;
      big = add_carrier(ODU3);
      compact = add_carrier(ODU2);
      void'(add_sub(big, ODU2, pick_ppm(n++)));
      repeat (6) void'(add_sub(big, ODU1, pick_ppm(n++)));
      repeat (3) void'(add_sub(compact, ODU1, pick_ppm(n++)));
      void'(add_direct(ODU2, 8, pick_ppm(n++), 0));
      void'(add_direct(ODU2E, 8, pick_ppm(n++), 0));
      void'(add_flex(17, pick_ppm(n++)));
      repeat (4) void'(add_direct(ODU1, 2, pick_ppm(n++), 0));
      foreach (subs[i]) checked.push_back(subs[i].entry);
      foreach (directs[i]) checked.push_back(directs[i]);
      bring_up_amp(REG_ID, ID_VALUE);

      // SELECTORS, STILL UNDER THE LOCKOUT OF THE BRING-UP
      foreach (checked[i]) begin
        int c;
        int unsigned wtr;
        c = checked[i].ctx;
        revertive[c] = $urandom_range(1);
        wtr = $urandom_range(10, 4);
        env.reg_write(snc_reg(REG_SNC_CFG, c), 32'(revertive[c]) << 4);
        env.reg_write(snc_reg(REG_SNC_HOLDOFF, c), 32'd0);
        env.reg_write(snc_reg(REG_SNC_WTR, c), 32'(wtr));
        model.selector[c].revertive = revertive[c];
        model.selector[c].hold_off_frames = 0;
        model.selector[c].wtr_frames = wtr;
        model.selector[c].command_held = PROT_CMD_LO;
        $display("RESULT selector ctx %0d revertive %0b wtr_frames %0d", c, revertive[c], wtr);
      end
      env.wait_frames(START_FRAMES);
      for (int p = 0; p < PORTS; p++) begin
        if (env.monitor[p].offset != 0) abort($sformatf("line %0d monitor is not at bit offset 0", p));
      end
      foreach (checked[i]) begin
        command(checked[i].ctx, 0);
        model.selector[checked[i].ctx].command_held = PROT_CMD_CLEAR;
      end
      wait_all_clean("bring_up");
      check_all("start");
      env.track_switches = 1;
      strict_again();
      env.wait_frames(20);

      // ROUNDS
      foreach (kinds[i]) kinds[i] = failure_e'(i);
      for (int i = 3; i > 0; i--) begin
        failure_e swap;
        int j;
        j = $urandom_range(i);
        swap = kinds[i];
        kinds[i] = kinds[j];
        kinds[j] = swap;
      end
      for (int r = 0; r < int'(ROUNDS); r++) one_round(r, kinds[2*r], kinds[2*r+1]);
      finish_wide();
    endtask
  endclass

  // TEST SELECTION
  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "restart_match" || name == "reset_access" || name == "wide_protection";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_restart_match_test restart_test;
    am_reset_access_test reset_test;
    am_wide_protection_test wide_test;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "restart_match": begin
        restart_test = new(env);
        restart_test.run();
      end
      "reset_access": begin
        reset_test = new(env);
        reset_test.run();
      end
      "wide_protection": begin
        wide_test = new(env);
        wide_test.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
