// Testbench of am_fecd against frames decoded by reedsolo.
module am_fecd_tb;
  import am_pkg::*;
  import am_fecd_pkg::*;

  localparam int unsigned DELAY = 255;
  localparam int unsigned ROW_BYTES = RS_N * FEC_CODEWORDS;
  localparam int unsigned MAX_WEIGHT = 17;
  localparam int unsigned MAX_PRINTS = 20;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned STATUS_UNCORRECTABLE = 1;
  localparam int unsigned STATUS_OTHER_CODEWORD = 2;
  localparam int unsigned FAMILY_BOUNDARY = 1;
  localparam int unsigned FAMILY_PARTIAL = 2;
  localparam int unsigned FAMILY_GENERATOR = 3;

  typedef logic [WORD_BITS-1:0] word_t;

  logic clk;
  logic rst_n;
  logic lrx_fecd_valid;
  am_beat_t lrx_fecd_beat;
  am_fecd_cfg_t csr_fecd_cfg;
  logic fecd_ohm_valid;
  am_beat_t fecd_ohm_beat;
  logic fecd_csr_evt_valid;
  am_fecd_evt_t fecd_csr_evt;

  am_fecd u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .lrx_fecd_valid    (lrx_fecd_valid),
      .lrx_fecd_beat     (lrx_fecd_beat),
      .csr_fecd_cfg      (csr_fecd_cfg),
      .fecd_ohm_valid    (fecd_ohm_valid),
      .fecd_ohm_beat     (fecd_ohm_beat),
      .fecd_csr_evt_valid(fecd_csr_evt_valid),
      .fecd_csr_evt      (fecd_csr_evt)
  );

  bind am_fecd am_fecd_chk u_chk (
      .clk(clk),
      .rst_n(rst_n),
      .lrx_fecd_valid(lrx_fecd_valid),
      .lrx_fecd_beat(lrx_fecd_beat),
      .fecd_ohm_valid(fecd_ohm_valid),
      .fecd_ohm_beat(fecd_ohm_beat),
      .fecd_csr_evt_valid(fecd_csr_evt_valid),
      .fecd_csr_evt(fecd_csr_evt),
      .syn_kes_valid(syn_kes_valid),
      .syn_kes_skip(syn_kes_job.skip),
      .kes_queue_busy(u_kes.kes_queue_busy),
      .kes_load(u_kes.load),
      .kes_recirculate(u_kes.recirculate),
      .kes_apply_refused(kes_apply_refused),
      .chien_take({
        g_chien[3].u_chien.take,
        g_chien[2].u_chien.take,
        g_chien[1].u_chien.take,
        g_chien[0].u_chien.take
      }),
      .chien_sweep_valid({
        g_chien[3].u_chien.sweep_valid_q,
        g_chien[2].u_chien.sweep_valid_q,
        g_chien[1].u_chien.sweep_valid_q,
        g_chien[0].u_chien.sweep_valid_q
      }),
      .chien_sweep_last({
        g_chien[3].u_chien.sweep_step_q == 4'hF,
        g_chien[2].u_chien.sweep_step_q == 4'hF,
        g_chien[1].u_chien.sweep_step_q == 4'hF,
        g_chien[0].u_chien.sweep_step_q == 4'hF
      }),
      .chien_list_done({
        g_chien[3].u_chien.list_done,
        g_chien[2].u_chien.list_done,
        g_chien[1].u_chien.list_done,
        g_chien[0].u_chien.list_done
      }),
      .chien_forney_active({
        g_chien[3].u_chien.forney_active_q,
        g_chien[2].u_chien.forney_active_q,
        g_chien[1].u_chien.forney_active_q,
        g_chien[0].u_chien.forney_active_q
      }),
      .chien_apply_valid(chien_apply_valid),
      .chien_apply_write(chien_apply_write),
      .locate_valid_q(u_apply.locate_valid_q),
      .locate_tag_q(u_apply.locate_tag_q),
      .delay_access(in_valid_q),
      .delay_write_bank(u_delay.write_ptr_q[1:0]),
      .delay_read_bank(u_delay.read_ptr[1:0])
  );

  // CLOCK AND WATCHDOG
  longint unsigned cycles;
  longint unsigned watchdog_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > watchdog_cycles) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycles);
    end
  end

  // FRAME STORE
  class frame_store;
    word_t received[$];
    word_t expected[$];
    logic [WORD_BITS-1:0] rows[$];
    int unsigned frames;

    function void load(string dir);
      int fd;
      int code;
      word_t rx;
      word_t ex;
      logic [WORD_BITS-1:0] meta;
      fd = $fopen({dir, "/rows.hex"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/rows.hex", dir);
      code = $fscanf(fd, "%h", frames);
      for (int unsigned i = 0; i < ROWS * frames; i++) begin
        code = $fscanf(fd, "%h", meta);
        if (code != 1) $fatal(1, "short row file");
        rows.push_back(meta);
      end
      $fclose(fd);
      fd = $fopen({dir, "/beats.hex"}, "r");
      if (fd == 0) $fatal(1, "cannot open %s/beats.hex", dir);
      for (int unsigned i = 0; i < OTU_BEATS * frames; i++) begin
        code = $fscanf(fd, "%h %h", rx, ex);
        if (code != 2) $fatal(1, "short beat file");
        received.push_back(rx);
        expected.push_back(ex);
      end
      $fclose(fd);
    endfunction

    function word_t rx_beat(int unsigned frame, int unsigned beat);
      return received[OTU_BEATS*frame+beat];
    endfunction

    function word_t ex_beat(int unsigned frame, int unsigned beat);
      return expected[OTU_BEATS*frame+beat];
    endfunction

    function int unsigned weight(int unsigned frame, int unsigned row, int unsigned k);
      return int'(rows[ROWS*frame+row][WORD_BITS-1-16*k-:8]);
    endfunction

    function int unsigned status(int unsigned frame, int unsigned row, int unsigned k);
      return int'(rows[ROWS*frame+row][WORD_BITS-13-16*k-:4]);
    endfunction

    function int unsigned family(int unsigned frame, int unsigned row, int unsigned k);
      return int'(rows[ROWS*frame+row][WORD_BITS-9-16*k-:8]) >> 4;
    endfunction
  endclass

  // ROW INSTANCES AND SENT BEATS
  class row_instance;
    int unsigned frame;
    int unsigned row;
    bit clean;
    bit decoded;
    logic [FEC_CODEWORDS-1:0] mismatch;
  endclass

  class sent_beat;
    int unsigned frame;
    int unsigned beat;
    am_align_t   align;
    row_instance half_row[2];
  endclass

  // SCOREBOARD
  class scoreboard;
    frame_store store;
    sent_beat sent[$];
    longint in_seq;
    bit have_prev;
    int unsigned prev_beat;
    row_instance current;
    bit bypass;

    longint exp_uncorrectable;
    longint exp_bytes;
    longint exp_ones;
    longint exp_zeros;
    longint got_uncorrectable;
    longint got_bytes;
    longint got_ones;
    longint got_zeros;

    int unsigned checked[MAX_WEIGHT+1];
    int unsigned mismatched[MAX_WEIGHT+1];
    int unsigned uncorrectable_checked;
    int unsigned other_codeword_checked;
    int unsigned boundary_checked;
    int unsigned partial_checked;
    int unsigned generator_checked;
    longint halves_decoded;
    longint halves_passed;
    longint byte_errors;
    longint rows_ended;
    longint rows_refused;
    longint beats_flagged;
    longint flag_errors;

    // Row ends counted since reset, and the end beat of the last decoded row of each parity
    longint row_ends;
    longint decoded_end_seq[2];
    bit decoded_any[2];
    int unsigned errors;

    function new(frame_store store);
      this.store = store;
    endfunction

    function void error(string text);
      errors++;
      if (errors <= MAX_PRINTS) $display("ERROR %s", text);
    endfunction

    function void restart();
      sent.delete();
      in_seq = 0;
      have_prev = 0;
      row_ends = 0;
      decoded_any = '{0, 0};
      current = null;
      exp_uncorrectable = 0;
      exp_bytes = 0;
      exp_ones = 0;
      exp_zeros = 0;
      got_uncorrectable = 0;
      got_bytes = 0;
      got_ones = 0;
      got_zeros = 0;
    endfunction

    // Input beat accepted by the decoder
    function void push(int unsigned frame, int unsigned beat, am_align_t align);
      sent_beat item;
      bit jump;
      jump = !have_prev || beat != (prev_beat + 1) % OTU_BEATS;
      item = new;
      item.frame = frame;
      item.beat = beat;
      item.align = align;
      for (int unsigned h = 0; h < 2; h++) begin
        int unsigned offset;
        int unsigned row;
        int unsigned position;
        offset = WORD_BYTES * beat + HALF_BYTES * h;
        row = offset / ROW_BYTES;
        position = (offset % ROW_BYTES) / FEC_CODEWORDS;
        if (position == 0 || (h == 0 && jump) || current == null) begin
          current = new;
          current.frame = frame;
          current.row = row;
          current.clean = position == 0;
          current.decoded = 0;
          current.mismatch = '0;
        end
        item.half_row[h] = current;
        if (position == RS_N - 1) begin
          row_end(current, frame, row);
        end
      end
      sent.push_back(item);
      in_seq++;
      prev_beat = beat;
      have_prev = 1;
    endfunction

    // A whole row is decoded unless the last decoded row of the same parity ended fewer than
    // 255 beats before it. A refused row counts all its codewords as uncorrectable.
    function void row_end(row_instance inst, int unsigned frame, int unsigned row);
      int unsigned parity;
      parity = row_ends % 2;
      row_ends++;
      if (!inst.clean) return;
      if (decoded_any[parity] && in_seq - decoded_end_seq[parity] < DELAY) begin
        rows_refused++;
        exp_uncorrectable += FEC_CODEWORDS;
        return;
      end
      inst.decoded = 1;
      decoded_any[parity] = 1;
      decoded_end_seq[parity] = in_seq;
      rows_ended++;
      for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
        if (store.status(frame, row, k) == STATUS_UNCORRECTABLE) exp_uncorrectable++;
      end
    endfunction

    // Output beat of the decoder
    function void check(am_beat_t beat);
      sent_beat item;
      word_t rx;
      word_t ex;
      logic want_fail;
      if (sent.size() == 0) begin
        error("output beat without a matching input beat");
        return;
      end
      item = sent.pop_front();
      if (beat.index != BEAT_W'(item.beat) || beat.align != item.align) begin
        error($sformatf(
              "sideband: index %0d align %b, expected %0d %b",
              beat.index,
              beat.align,
              item.beat,
              item.align
              ));
      end
      rx = store.rx_beat(item.frame, item.beat);
      ex = store.ex_beat(item.frame, item.beat);

      // FEC flag
      // A row that was not decoded whole, or that holds a codeword reedsolo cannot decode, flags
      // every beat that carries a byte of it.
      want_fail = 1'b0;
      for (int unsigned h = 0; h < 2; h++) begin
        row_instance inst;
        inst = item.half_row[h];
        if (!inst.decoded) want_fail = 1'b1;
        for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
          if (store.status(inst.frame, inst.row, k) == STATUS_UNCORRECTABLE) want_fail = 1'b1;
        end
      end
      if (want_fail) beats_flagged++;
      if (beat.fec_fail !== want_fail) begin
        flag_errors++;
        error($sformatf(
              "frame %0d beat %0d: FEC flag %b, expected %b",
              item.frame,
              item.beat,
              beat.fec_fail,
              want_fail
              ));
      end

      for (int unsigned h = 0; h < 2; h++) begin
        row_instance inst;
        bit decoded;
        int unsigned position;
        inst = item.half_row[h];
        position = ((WORD_BYTES * item.beat + HALF_BYTES * h) % ROW_BYTES) / FEC_CODEWORDS;
        decoded = inst.decoded;
        if (decoded) halves_decoded++;
        else halves_passed++;
        for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
          int unsigned msb;
          logic [7:0] got;
          logic [7:0] received;
          logic [7:0] corrected;
          logic [7:0] want;
          msb = WORD_BITS - 1 - 8 * (HALF_BYTES * h + k);
          got = beat.data[msb-:8];
          received = rx[msb-:8];
          corrected = decoded ? ex[msb-:8] : received;
          want = bypass ? received : corrected;
          if (got !== want) begin
            byte_errors++;
            inst.mismatch[k] = 1'b1;
            error($sformatf(
                  "frame %0d beat %0d byte %0d: got %02x, expected %02x (received %02x)",
                  item.frame,
                  item.beat,
                  HALF_BYTES * h + k,
                  got,
                  want,
                  received
                  ));
          end
          if (decoded && corrected != received) begin
            exp_bytes++;
            exp_ones += $countones((corrected ^ received) & received);
            exp_zeros += $countones((corrected ^ received) & ~received);
          end
        end
        if (decoded && position == RS_N - 1) begin
          for (int unsigned k = 0; k < FEC_CODEWORDS; k++) begin
            int unsigned w;
            w = store.weight(inst.frame, inst.row, k);
            checked[w]++;
            if (inst.mismatch[k]) mismatched[w]++;
            if (store.status(inst.frame, inst.row, k) == STATUS_UNCORRECTABLE) begin
              uncorrectable_checked++;
            end
            if (store.status(inst.frame, inst.row, k) == STATUS_OTHER_CODEWORD) begin
              other_codeword_checked++;
            end
            if (store.family(inst.frame, inst.row, k) == FAMILY_BOUNDARY) boundary_checked++;
            if (store.family(inst.frame, inst.row, k) == FAMILY_PARTIAL) partial_checked++;
            if (store.family(inst.frame, inst.row, k) == FAMILY_GENERATOR) generator_checked++;
          end
        end
      end
    endfunction

    function void add_event(am_fecd_evt_t evt);
      got_bytes += evt.bytes;
      got_ones += evt.ones;
      got_zeros += evt.zeros;
      got_uncorrectable += evt.uncorrectable;
    endfunction

    function void compare_counts(string phase);
      $display("RESULT %s uncorrectable codewords: expected %0d, counted %0d", phase,
               exp_uncorrectable, got_uncorrectable);
      $display("RESULT %s corrected bytes: expected %0d, counted %0d", phase, exp_bytes, got_bytes);
      $display("RESULT %s corrected ones: expected %0d, counted %0d", phase, exp_ones, got_ones);
      $display("RESULT %s corrected zeros: expected %0d, counted %0d", phase, exp_zeros, got_zeros);
      if (exp_uncorrectable != got_uncorrectable || exp_bytes != got_bytes ||
          exp_ones != got_ones || exp_zeros != got_zeros) begin
        error($sformatf("%s: event counts differ", phase));
      end
    endfunction
  endclass

  // DRIVER
  class driver;
    int unsigned frame;
    int unsigned beat;
    int unsigned frames;

    function new(int unsigned frames);
      this.frames = frames;
    endfunction

    function void jump_to(int unsigned frame, int unsigned beat);
      this.frame = frame % frames;
      this.beat  = beat;
    endfunction

    function void advance();
      beat++;
      if (beat == OTU_BEATS) begin
        beat  = 0;
        frame = (frame + 1) % frames;
      end
    endfunction
  endclass

  frame_store store;
  scoreboard board;
  driver drive;
  int unsigned drive_frame;
  longint back_to_back_beats;

  task automatic present(bit valid);
    lrx_fecd_valid = valid;
    if (valid) begin
      lrx_fecd_beat.fec_fail = 1'($urandom_range(1));
      lrx_fecd_beat.index = BEAT_W'(drive.beat);
      lrx_fecd_beat.align = am_align_t'(drive.beat % 16);
      lrx_fecd_beat.data = store.rx_beat(drive.frame, drive.beat);
      drive_frame = drive.frame;
      drive.advance();
    end else begin
      lrx_fecd_beat = am_beat_t'($urandom());
    end
  endtask

  // Send a number of beats, leaving a cycle idle with the given percent chance
  task automatic send(longint beats, int unsigned gap_percent);
    longint count;
    count = 0;
    while (count < beats) begin
      @(negedge clk);
      if (gap_percent != 0 && $urandom_range(99) < gap_percent) begin
        present(1'b0);
      end else begin
        present(1'b1);
        count++;
        if (gap_percent == 0) back_to_back_beats++;
      end
    end
  endtask

  task automatic idle(int unsigned count);
    repeat (count) begin
      @(negedge clk);
      present(1'b0);
    end
  endtask

  task automatic quiet_reset(bit bypass);
    @(negedge clk);
    present(1'b0);
    rst_n = 1'b0;
    board.restart();
    board.bypass = bypass;
    csr_fecd_cfg.bypass = bypass;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset while beats keep coming, and offer a beat in the first cycle after reset
  task automatic reset_in_traffic(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    board.restart();
    present(1'b1);
    repeat (length - 1) begin
      @(negedge clk);
      present(1'b1);
    end
    @(negedge clk);
    rst_n = 1'b1;
    present(1'b1);
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n && board != null) begin
      if (lrx_fecd_valid) board.push(drive_frame, lrx_fecd_beat.index, lrx_fecd_beat.align);
      if (fecd_ohm_valid) board.check(fecd_ohm_beat);
      if (fecd_csr_evt_valid) board.add_event(fecd_csr_evt);
    end
  end

  // SCENARIOS
  // Frames below correct_frames carry at most 8 errors per codeword, the rest 9 to 16.
  task automatic run_ci(int unsigned correct_frames);
    int unsigned half;
    longint decoded_before;
    longint passed_before;
    half = correct_frames / 2;

    quiet_reset(1'b0);
    drive.jump_to(0, 0);
    send(OTU_BEATS * half, 0);
    idle(DRAIN_CYCLES);
    board.compare_counts("correctable back-to-back");

    quiet_reset(1'b0);
    drive.jump_to(half, 200);
    send(700, 3);
    reset_in_traffic(3);
    send(OTU_BEATS * (correct_frames - half) - 900, 3);
    idle(DRAIN_CYCLES);
    board.compare_counts("correctable with gaps after reset");

    quiet_reset(1'b0);
    drive.jump_to(correct_frames, 0);
    send(OTU_BEATS * (store.frames - correct_frames), 0);
    idle(DRAIN_CYCLES);
    board.compare_counts("beyond back-to-back");

    quiet_reset(1'b1);
    drive.jump_to(correct_frames - 2, 0);
    send(OTU_BEATS * 3, 0);
    idle(DRAIN_CYCLES);
    board.compare_counts("bypass");

    // Index jumps into split beats, row ends and mid-row
    decoded_before = board.halves_decoded;
    passed_before  = board.halves_passed;
    quiet_reset(1'b0);
    drive.jump_to(1, 0);
    send(400, 10);
    drive.jump_to(correct_frames + 1, 300);
    send(200, 10);
    drive.jump_to(3, 127);
    send(5, 10);
    drive.jump_to(correct_frames + 2, 254);
    send(300, 10);
    drive.jump_to(5, 382);
    send(90, 10);
    drive.jump_to(correct_frames + 3, 509);
    send(OTU_BEATS * 3, 10);
    idle(DRAIN_CYCLES);
    board.compare_counts("realignment");

    // A partial row that ends while the solver works on the row before it, and a whole row of
    // the same parity that ends while that row is still leaving the delay line
    quiet_reset(1'b0);
    drive.jump_to(6, 0);
    send(255, 0);
    drive.jump_to(correct_frames + 4, 480);
    send(30, 0);
    drive.jump_to(7, 0);
    send(255, 0);
    drive.jump_to(8, 382);
    send(OTU_BEATS, 0);
    idle(DRAIN_CYCLES);
    board.compare_counts("rows ending close together");
    $display("RESULT realignment halves decoded %0d, passed unchanged %0d",
             board.halves_decoded - decoded_before, board.halves_passed - passed_before);
    $display("RESULT whole rows refused after a jump: %0d, by the decoder: %0d", board.rows_refused,
             u_dut.u_chk.refused_rows);
  endtask

  task automatic run_soak();
    quiet_reset(1'b0);
    drive.jump_to(0, 0);
    send(OTU_BEATS * store.frames, 0);
    idle(DRAIN_CYCLES);
    board.compare_counts("back-to-back");

    quiet_reset(1'b0);
    drive.jump_to(0, 17);
    send(OTU_BEATS * store.frames / 2, 20);
    reset_in_traffic(5);
    send(OTU_BEATS * store.frames / 2, 20);
    idle(DRAIN_CYCLES);
    board.compare_counts("gaps after reset");
  endtask

  initial begin
    string dir;
    string scenario;
    int unsigned correct_frames;
    rst_n = 1'b0;
    lrx_fecd_valid = 1'b0;
    lrx_fecd_beat = '0;
    csr_fecd_cfg = '0;
    cycles = 0;
    back_to_back_beats = 0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "+vectors=DIR is required");
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "ci";
    if (!$value$plusargs("correct_frames=%d", correct_frames)) correct_frames = 0;
    store = new;
    store.load(dir);
    board = new(store);
    drive = new(store.frames);
    watchdog_cycles = 64'(store.frames) * 4 * OTU_BEATS + 200000;

    case (scenario)
      "ci": run_ci(correct_frames);
      "soak": run_soak();
      default: $fatal(1, "unknown scenario %s", scenario);
    endcase

    for (int unsigned w = 0; w <= MAX_WEIGHT; w++) begin
      if (board.checked[w] != 0) begin
        $display("RESULT weight %0d codewords: %0d checked, %0d mismatching", w, board.checked[w],
                 board.mismatched[w]);
      end
    end
    $display("RESULT uncorrectable codewords checked unchanged: %0d", board.uncorrectable_checked);
    $display("RESULT codewords decoded to another codeword as reedsolo does: %0d",
             board.other_codeword_checked);
    $display("RESULT codewords with errors at row, split-beat and parity boundaries: %0d",
             board.boundary_checked);
    $display("RESULT 9 of 16 symbols of the alpha^1..alpha^15 word: %0d", board.partial_checked);
    $display("RESULT 9 to 16 symbols of a weight-17 codeword: %0d", board.generator_checked);
    $display("RESULT rows decoded: %0d, back-to-back beats: %0d", board.rows_ended,
             back_to_back_beats);
    $display("RESULT cycles from row end to last correction written: %0d",
             u_dut.u_chk.max_fix_latency);
    $display("RESULT mismatching bytes: %0d", board.byte_errors);
    $display("RESULT beats with the FEC flag expected: %0d, flag mismatches: %0d",
             board.beats_flagged, board.flag_errors);
    if (board.errors != 0) begin
      $fatal(1, "%0d errors", board.errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
