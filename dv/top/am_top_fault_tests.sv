package am_top_fault_tests;
  import am_pkg::*;
  import am_tb_pkg::*;
  import am_top_tests::*;

  localparam int unsigned SETTLE_FRAMES = 250;
  localparam int unsigned STRICT_FRAMES = 120;
  localparam int unsigned OTU_MF_BYTE = 3 * OTU_COLS + 7;  // row 4 column 8
  localparam int unsigned OTU_PM_STATUS = 3 * OTU_COLS;  // row 4 column 1
  localparam int unsigned COUNTER_FEC_CORRECTED = 0;
  localparam bit [15:0] REG_CTX_COUNTERS = 16'h5000;

  typedef enum int {
    FRAME_CLEAN,
    FRAME_FAS,  // FAS bytes only
    FRAME_MFAS,  // MFAS byte only
    FRAME_BOTH,  // FAS and MFAS
    FRAME_RANDOM,  // random words, FAS and MFAS wrong
    FRAME_RANDOM_79,  // random words, index 79, PM STAT 001
    FRAME_RANDOM_79_MFAS  // as above with the MFAS the frame replaces, so only FAS is wrong
  } frame_fault_e;

  // LINE CHANNEL THAT CORRUPTS FRAME OVERHEAD
  // Frames leave the transmitter word aligned, so with the line monitor
  // locked at bit offset 0 the monitor's beat is the beat of the word pushed
  // here. A fault takes effect from the next frame start, one frame each,
  // and the frame phase never moves.
  class am_line_fault_channel extends am_tb_channel;
    am_tb_line_monitor monitor;
    frame_fault_e plan[$];
    frame_fault_e current;
    longint unsigned frames_hit[FRAME_RANDOM_79_MFAS+1];
    longint unsigned bytes_hit;

    function new(int unsigned delay, am_tb_line_monitor monitor);
      super.new(delay);
      this.monitor = monitor;
      current = FRAME_CLEAN;
      bytes_hit = 0;
      foreach (frames_hit[k]) frames_hit[k] = 0;
    endfunction

    function bit idle();
      return plan.size() == 0 && current == FRAME_CLEAN;
    endfunction

    static function logic [7:0] nonzero_byte();
      return 8'($urandom_range(255, 1));
    endfunction

    function logic [WORD_BITS-1:0] random_word();
      logic [WORD_BITS-1:0] data;
      for (int k = 0; k < WORD_BITS / 32; k++) data[32*k+:32] = $urandom();
      return data;
    endfunction

    // One to three FAS bytes, each with a non-zero error
    function void hit_fas(ref logic [WORD_BITS-1:0] data);
      int unsigned mask;
      mask = $urandom_range(7, 1);
      for (int k = OH_FAS0; k <= OH_FAS2; k++) begin
        if (!mask[k]) continue;
        data[WORD_BITS-1-8*k-:8] ^= nonzero_byte();
        bytes_hit++;
      end
    endfunction

    function void hit_mfas(ref logic [WORD_BITS-1:0] data);
      data[WORD_BITS-1-8*OH_MFAS-:8] ^= nonzero_byte();
      bytes_hit++;
    endfunction

    // Byte b of the frame as the descrambler will see it
    static function void put_byte(ref logic [WORD_BITS-1:0] data, input int unsigned b,
                                  input bit [7:0] value);
      data[WORD_BITS-1-8*(b%WORD_BYTES)-:8] = value ^ am_tb_line_code::keystream[b];
    endfunction

    function void random_frame_word(int unsigned beat, ref logic [WORD_BITS-1:0] data);
      logic [WORD_BITS-1:0] genuine;
      genuine = data;
      data = random_word();
      if (beat == 0) begin
        if (data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN) data[WORD_BITS-1] ^= 1'b1;
        if (current == FRAME_RANDOM_79_MFAS) begin
          data[WORD_BITS-1-8*OH_MFAS-:8] = genuine[WORD_BITS-1-8*OH_MFAS-:8];
        end else if (data[WORD_BITS-1-8*OH_MFAS-:8] == genuine[WORD_BITS-1-8*OH_MFAS-:8]) begin
          data[WORD_BITS-1-8*OH_MFAS] ^= 1'b1;
        end
      end
      if (current != FRAME_RANDOM && beat == OTU_MF_BYTE / WORD_BYTES) begin
        put_byte(data, OTU_PM_STATUS, 8'h01);
        put_byte(data, OTU_MF_BYTE, {1'($urandom_range(1)), 7'd79});
      end
    endfunction

    virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
      int unsigned beat;
      if (monitor.locked && monitor.offset == 0) begin
        beat = monitor.beat;
        if (beat == 0) begin
          current = (plan.size() > 0) ? plan.pop_front() : FRAME_CLEAN;
          frames_hit[current]++;
        end
        case (current)
          FRAME_FAS: if (beat == 0) hit_fas(data);
          FRAME_MFAS: if (beat == 0) hit_mfas(data);
          FRAME_BOTH:
          if (beat == 0) begin
            hit_fas(data);
            hit_mfas(data);
          end
          FRAME_RANDOM, FRAME_RANDOM_79, FRAME_RANDOM_79_MFAS: random_frame_word(beat, data);
          default: ;
        endcase
      end
      super.push(data, now);
    endfunction
  endclass

  // COMMON STEPS
  // Most contexts take port 0, the port under test, held there by lockout.
  // The others are forced onto port 1 and must never see a fault.
  class am_fault_test extends am_top_test;
    am_line_fault_channel faults;
    bit tested[CONTEXTS];  // selects port 0
    longint unsigned jumps_base[CONTEXTS];
    longint unsigned strict_base[CONTEXTS];
    bit [31:0] port_base[PORTS][24];

    function new(am_tb_env env);
      super.new(env);
      faults = new(env.channel[0].delay, env.monitor[0]);
      env.channel[0] = faults;
      foreach (tested[c]) tested[c] = 0;
      env.sink.stall_percent = 3;
      env.sink.burst_cycles = 40;
    endfunction

    function am_top_context add(am_odu_kind_e kind, int unsigned slot_count, int port);
      am_top_context entry;
      real ppm;
      int c;
      int s;
      entry = new();
      do c = $urandom_range(CONTEXTS - 1); while (used_ctx[c]);
      used_ctx[c] = 1;
      entry.ctx = c;
      entry.kind = kind;
      repeat (slot_count) begin
        do s = $urandom_range(SLOTS - 1); while (used_slot[s]);
        used_slot[s] = 1;
        entry.slots.push_back(s);
      end
      entry.port = port;
      ppm = real'($urandom_range(200)) - 100.0;
      entry.client = env.add_client(c, kind, ppm);
      tested[c] = port == 0;
      plan.push_back(entry);
      $display("RESULT ctx %0d kind %s slots %0d first %0d port %0d ppm %0.0f", c, kind.name(),
               slot_count, entry.lowest_slot(), port, ppm);
      return entry;
    endfunction

    task bring_up_faults();
      repeat (5) void'(add(ODU0, 1, 0));
      void'(add(ODU1, 2, 0));
      void'(add(ODU2, 8, 0));
      repeat (2) void'(add(ODU0, 1, 1));
      void'(add(ODU1, 2, 1));
      env.wait_cycles(3);
      env.reset_dut(20, REG_ID, ID_VALUE);
      bring_up();
      wait_selectors(this, "bring_up");
      foreach (plan[i]) begin
        start(plan[i]);
        env.scoreboard.lenient[plan[i].ctx] = 1;
      end
      env.wait_frames(SETTLE_FRAMES);
      if (env.monitor[0].offset != 0) abort("line 0 monitor is not at bit offset 0");
      foreach (plan[i]) strict(plan[i].ctx);
      set_ais_allowed(0);
      for (int k = 0; k < 24; k++) read_counter(0, k, port_base[0][k]);
    endtask

    // From here every word must follow the one before, after one jump at most
    function void strict(int c);
      env.scoreboard.lenient[c] = 0;
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) env.scoreboard.resync_context(s, c);
      strict_base[c] = env.scoreboard.words[am_tb_scoreboard::EGRESS][c];
    endfunction

    // Contexts on port 0 may miss words and send ODU-AIS, never a foreign word
    function void loosen();
      foreach (plan[i]) begin
        if (!tested[plan[i].ctx]) continue;
        env.scoreboard.lenient[plan[i].ctx] = 1;
        env.scoreboard.ais_allowed[plan[i].ctx] = 1;
        jumps_base[plan[i].ctx] = env.scoreboard.jumps[plan[i].ctx];
      end
    endfunction

    task tighten(string when);
      foreach (plan[i]) begin
        if (!tested[plan[i].ctx]) continue;
        strict(plan[i].ctx);
        env.scoreboard.ais_allowed[plan[i].ctx] = 0;
      end
      note($sformatf("strict again after %s", when));
    endtask

    task wait_channel();
      while (!faults.idle()) env.wait_frames(1);
    endtask

    // Every context of port 0 back in frame and delivering, then held strict.
    // The last disturbed frame is still in the channel and the receive path
    // when the channel goes idle, so the polls start a few frames later.
    task recover(string when);
      env.wait_frames(4);
      wait_port_bank(0);
      wait_relock(when);
      env.wait_frames(150);
      tighten(when);
      env.wait_frames(STRICT_FRAMES);
      check_resumed(when);
    endtask

    task check_resumed(string when);
      bit [31:0] failed[3];
      for (int i = 0; i < 3; i++) env.reg_read(REG_CTX_SF + 16'(4 * i), failed[i]);
      foreach (plan[i]) begin
        int c;
        longint unsigned delivered;
        c = plan[i].ctx;
        delivered = env.scoreboard.words[am_tb_scoreboard::EGRESS][c] - strict_base[c];
        $display("RESULT %s_ctx%0d_words_after %0d", when, c, delivered);
        if (failed[c/32][c%32]) env.scoreboard.error($sformatf("%s: ctx %0d still failed", when, c));
        if (delivered < longint'(STRICT_FRAMES) * 3) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d delivered %0d words in %0d frames",
                               when,
                               c,
                               delivered,
                               STRICT_FRAMES
                               ));
        end
      end
    endtask

    // Line counters of port 0 that must not move
    task check_port(int unsigned k, string name);
      bit [31:0] value;
      read_counter(0, k, value);
      $display("RESULT port0_%s %0d", name, value - port_base[0][k]);
      if (value != port_base[0][k]) env.scoreboard.error($sformatf("port 0 %s moved by %0d", name,
                                                                   value - port_base[0][k]));
    endtask

    task check_overflows();
      bit [31:0] value;
      foreach (plan[i]) begin
        for (int k = 0; k < 2; k++) begin
          env.reg_read(REG_CTX_COUNTERS + 16'(16 * plan[i].ctx + 4 * k), value);
          if (value != 0) begin
            env.scoreboard.error($sformatf("ctx %0d: %s overflows %0d", plan[i].ctx,
                                           (k == 0) ? "ingress" : "egress", value));
          end
        end
      end
    endtask

    function void report_channel();
      for (int k = 0; k <= int'(FRAME_RANDOM_79_MFAS); k++) begin
        frame_fault_e kind;
        kind = frame_fault_e'(k);
        $display("RESULT frames_%s %0d", kind.name(), faults.frames_hit[k]);
      end
      $display("RESULT overhead_bytes_hit %0d", faults.bytes_hit);
    endfunction
  endclass

  // FRAME OVERHEAD ERRORS
  // FAS or MFAS errors alone cost nothing. A frame with both wrong is not
  // demapped, which costs the contexts of port 0 the words of that frame.
  class am_oh_errors_test extends am_fault_test;
    localparam int unsigned SINGLE_FRAMES = 24;
    localparam int unsigned BOTH_ROUNDS = 3;

    function new(am_tb_env env);
      super.new(env);
    endfunction

    task single_errors();
      int unsigned fas;
      int unsigned mfas;
      fas = 0;
      mfas = 0;
      note("single FAS and MFAS errors on port 0");
      for (int i = 0; i < SINGLE_FRAMES; i++) begin
        if ($urandom_range(1)) begin
          faults.plan.push_back(FRAME_FAS);
          fas++;
        end else begin
          faults.plan.push_back(FRAME_MFAS);
          mfas++;
        end
        repeat ($urandom_range(4, 1)) faults.plan.push_back(FRAME_CLEAN);
      end
      wait_channel();
      env.wait_frames(20);
      $display("RESULT single_fas_frames %0d mfas_frames %0d", fas, mfas);
      check_port(COUNTER_OOF, "oof_entries");
      check_port(COUNTER_SM_BIP, "sm_bip_errors");
      check_port(COUNTER_PM_BIP, "pm_bip_errors");
      check_port(COUNTER_FEC_UNCORRECTABLE, "fec_uncorrectable");
      check_port(COUNTER_JC, "jc_errors");
    endtask

    task both_errors(int round);
      string when;
      when = $sformatf("both_%0d", round);
      loosen();
      note($sformatf("FAS and MFAS errors in one frame of port 0 (round %0d)", round));
      faults.plan.push_back(FRAME_BOTH);
      wait_channel();
      recover(when);

      // The frame writes no data word, so every context of port 0 lost some
      foreach (plan[i]) begin
        int c;
        c = plan[i].ctx;
        if (!tested[c]) continue;
        $display("RESULT %s_ctx%0d_jumps %0d", when, c, env.scoreboard.jumps[c] - jumps_base[c]);
        if (env.scoreboard.jumps[c] == jumps_base[c]) begin
          env.scoreboard.error($sformatf(
                               "%s: ctx %0d lost no word to a frame with FAS and MFAS wrong", when, c));
        end
      end
    endtask

    task run();
      bit [31:0] corrected;
      env.watchdog_cycles = longint'((SETTLE_FRAMES + 200 + BOTH_ROUNDS * 900) * OTU_BEATS / LINE_RATE);
      bring_up_faults();
      single_errors();
      for (int r = 0; r < BOTH_ROUNDS; r++) both_errors(r);
      // Every overhead byte hit is a single byte error in its codeword
      read_counter(0, COUNTER_FEC_CORRECTED, corrected);
      corrected -= port_base[0][COUNTER_FEC_CORRECTED];
      $display("RESULT port0_fec_corrected_bytes %0d of %0d", corrected, faults.bytes_hit);
      if (corrected != faults.bytes_hit) begin
        env.scoreboard.error($sformatf("port 0 corrected %0d bytes, %0d were hit", corrected,
                                       faults.bytes_hit));
      end
      check_port(COUNTER_SM_BIP, "sm_bip_errors");
      check_port(COUNTER_PM_BIP, "pm_bip_errors");
      check_port(COUNTER_FEC_UNCORRECTABLE, "fec_uncorrectable");
      check_overflows();
      report_channel();
      report_errors();
      finish();
    endtask

    function void report_errors();
      int unsigned bip_errors;
      int unsigned byte_errors;
      bip_errors = 0;
      byte_errors = 0;
      foreach (plan[i]) begin
        bip_errors += env.scoreboard.bip_ctx_errors[plan[i].ctx];
        byte_errors += env.scoreboard.ctx_errors[plan[i].ctx];
      end
      $display("RESULT byte_errors %0d bip_errors %0d", byte_errors, bip_errors);
      for (int s = 0; s < am_tb_scoreboard::SINKS; s++) begin
        $display("RESULT %s_bip_checks %0d errors %0d", env.scoreboard.sink_name(s),
                 env.scoreboard.bip_checks[s], env.scoreboard.bip_errors[s]);
      end
    endfunction
  endclass

  // SHORT FAILURES OF THE SELECTED PORT
  // A few frames of LOF at the old frame phase, then a short LOS after which
  // the framer passes random frames at that phase, two of them with index 79.
  // The first keeps the MFAS that the receiver expects, so that it is not a
  // missed frame and its index is trusted. The contexts stay on port 0.
  class am_short_fail_test extends am_fault_test;
    localparam int unsigned LOF_FRAMES = 2;
    localparam int unsigned LOS_HOLD_CYCLES = 600;

    function new(am_tb_env env);
      super.new(env);
    endfunction

    // OOF after 5 errored FAS, LOF LOF_FRAMES later, and back in frame after
    // 2 good FAS, with genuine words all along
    task lof();
      bit [31:0] status;
      env.reg_write(env.port_reg(0, REG_LRX_LOF_FRAMES), 32'(LOF_FRAMES));
      loosen();
      note("FAS errors on port 0 until LOF");
      repeat (5 + LOF_FRAMES + 2) faults.plan.push_back(FRAME_FAS);
      wait_lof(0);
      env.reg_read(env.port_reg(0, REG_LRX_STATUS), status);
      $display("RESULT lof_status %08h", status);
      wait_channel();
      recover("lof");
    endtask

    // rx valid held low without losing a word, so the line comes back at its
    // old phase, and the frames pushed meanwhile are replaced
    task los();
      bit [31:0] status;
      int unsigned permille;
      loosen();
      note("short LOS on port 0, then random frames");
      permille = env.rx_gearbox[0].valid_permille;
      env.rx_gearbox[0].valid_permille = 0;
      faults.plan.push_back(FRAME_RANDOM_79_MFAS);
      faults.plan.push_back(FRAME_RANDOM_79);
      faults.plan.push_back(FRAME_RANDOM);
      env.wait_cycles(LOS_HOLD_CYCLES);
      env.reg_read(env.port_reg(0, REG_LRX_STATUS), status);
      $display("RESULT los_status %08h", status);
      if (!status[4]) env.scoreboard.error($sformatf("no LOS on port 0 (LRX_STATUS %08h)", status));
      env.rx_gearbox[0].valid_permille = permille;
      wait_channel();
      recover("los");
    endtask

    task run();
      env.watchdog_cycles = longint'((SETTLE_FRAMES + 2 * 900) * OTU_BEATS / LINE_RATE);
      bring_up_faults();
      lof();
      los();
      check_overflows();
      report_channel();
      finish();
    endtask
  endclass

  function automatic bit owns();
    string name;
    if (!$value$plusargs("TEST=%s", name)) return 0;
    return name == "oh_errors" || name == "short_fail";
  endfunction

  task automatic run(am_tb_env env);
    string name;
    am_oh_errors_test oh_errors;
    am_short_fail_test short_fail;
    void'($value$plusargs("TEST=%s", name));
    case (name)
      "oh_errors": begin
        oh_errors = new(env);
        oh_errors.run();
      end
      "short_fail": begin
        short_fail = new(env);
        short_fail.run();
      end
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask
endpackage
