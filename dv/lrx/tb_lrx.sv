// Framer testbench with its own OTU4 line generator and alignment model.
module tb_lrx;
  import am_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // Persistence settings and line load, overridden by plusargs of the same names
  int unsigned lof_frames = 3;
  int unsigned lom_frames = 4;
  int unsigned los_cycles = 40;
  int unsigned valid_percent = 97;
  int unsigned sweep_offsets = 256;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned KEY_BITS = OTU_BEATS * WORD_BITS - FAS_BITS;
  localparam int unsigned LINE_BITS = 4 * WORD_BITS;
  localparam int unsigned OFFSETS = WORD_BITS;
  localparam int unsigned MAX_ERRORS = 20;

  typedef enum int {
    DRIVE_RANDOM,
    DRIVE_BEAT,
    DRIVE_IDLE
  } drive_e;

  // DUT
  logic clk = 1'b0;
  logic rst_n;
  logic [WORD_BITS-1:0] gbx_lrx_data;
  logic gbx_lrx_valid;
  am_lrx_cfg_t csr_lrx_cfg;
  logic lrx_fecd_valid;
  am_beat_t lrx_fecd_beat;
  am_lrx_status_t lrx_csr_status;
  logic lrx_csr_evt_valid;
  am_lrx_evt_t lrx_csr_evt;

  always #1 clk = ~clk;

  am_lrx dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .gbx_lrx_data     (gbx_lrx_data),
      .gbx_lrx_valid    (gbx_lrx_valid),
      .csr_lrx_cfg      (csr_lrx_cfg),
      .lrx_fecd_valid   (lrx_fecd_valid),
      .lrx_fecd_beat    (lrx_fecd_beat),
      .lrx_csr_status   (lrx_csr_status),
      .lrx_csr_evt_valid(lrx_csr_evt_valid),
      .lrx_csr_evt      (lrx_csr_evt)
  );

  int unsigned errors = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= MAX_ERRORS) begin
      $display("ERROR %0t: %s", $time, message);
    end
  endfunction

  int unsigned cycles = 0;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycles);
    end
  end

  // LINE KEYSTREAM
  // Bit serial from the polynomial, independent of the per-beat matrices in the design.
  logic [WORD_BITS-1:0] line_key[OTU_BEATS];

  function automatic void build_keystream();
    bit key_bits[];
    key_bits = new[KEY_BITS];
    for (int n = 0; n < KEY_BITS; n++) begin
      key_bits[n] = (n < 16) ? 1'b1 : key_bits[n-1] ^ key_bits[n-3] ^ key_bits[n-12] ^ key_bits[n-16];
    end
    for (int beat = 0; beat < OTU_BEATS; beat++) begin
      for (int j = 0; j < WORD_BITS; j++) begin
        int position = beat * WORD_BITS + j;
        line_key[beat][WORD_BITS-1-j] = (position < FAS_BITS) ? 1'b0 : key_bits[position-FAS_BITS];
      end
    end
  endfunction

  // FRAME CONTENT
  bit fas_bad [int unsigned];
  bit mfas_bad[int unsigned];

  function automatic logic [63:0] mix64(input logic [63:0] value);
    logic [63:0] z = value;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic logic [WORD_BITS-1:0] frame_beat(input int unsigned frame,
                                                      input int unsigned beat);
    logic [WORD_BITS-1:0] data;
    for (int lane = 0; lane < LANES; lane++) begin
      data[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS] =
          mix64({frame, 16'(beat), 16'(lane)} + 64'h9E3779B97F4A7C15);
    end
    if (beat == 0) begin
      data[WORD_BITS-1-:FAS_BITS]   = fas_bad.exists(frame) ? FAS_PATTERN ^ 24'h1 : FAS_PATTERN;
      data[WORD_BITS-1-FAS_BITS-:8] = mfas_bad.exists(frame) ? ~frame[7:0] : frame[7:0];
    end
    return data;
  endfunction

  // LINE SERIALISER
  logic [LINE_BITS-1:0] line_bits;
  int unsigned line_count = 0;
  longint unsigned line_total = 0;
  int unsigned gen_frame = 0;
  int unsigned gen_beat = 0;
  int unsigned junk_pending = 0;
  int unsigned line_offset = 0;

  function automatic void push_bits(input logic [WORD_BITS-1:0] bits, input int unsigned count);
    logic [WORD_BITS-1:0] kept = bits & ~({WORD_BITS{1'b1}} >> count);
    line_bits = line_bits | ({kept, {(LINE_BITS - WORD_BITS) {1'b0}}} >> line_count);
    line_count += count;
    line_total += longint'(count);
  endfunction

  function automatic logic [WORD_BITS-1:0] random_word();
    logic [WORD_BITS-1:0] word;
    for (int k = 0; k < WORD_BITS / 32; k++) begin
      word[32*k+:32] = $urandom;
    end
    return word;
  endfunction

  function automatic logic [WORD_BITS-1:0] pop_beat();
    logic [WORD_BITS-1:0] beat;
    while (line_count < WORD_BITS) begin
      if (junk_pending != 0) begin
        push_bits(random_word(), junk_pending);
        junk_pending = 0;
      end else begin
        if (gen_beat == 0) begin
          line_offset = int'(line_total % OFFSETS);
        end
        push_bits(frame_beat(gen_frame, gen_beat) ^ line_key[gen_beat], WORD_BITS);
        gen_beat++;
        if (gen_beat == OTU_BEATS) begin
          gen_beat = 0;
          gen_frame++;
        end
      end
    end
    beat = line_bits[LINE_BITS-1-:WORD_BITS];
    line_bits = line_bits << WORD_BITS;
    line_count -= WORD_BITS;
    return beat;
  endfunction

  // ALIGNMENT MODEL
  // Frame and multiframe state predicted from the output stream, reset like the design.
  bit m_oof, m_lof, m_oom, m_lom;
  bit m_miss;  // FAS and MFAS of the frame both missed
  int unsigned m_fas_miss, m_lof_count, m_mfas_miss, m_mfas_hit, m_lom_count;
  logic [7:0] m_mfas;
  bit m_los;
  int unsigned m_los_count;

  function automatic void model_reset();
    m_oof = 1;
    m_lof = 1;
    m_oom = 1;
    m_lom = 1;
    m_miss = 0;
    m_fas_miss = 0;
    m_lof_count = 0;
    m_mfas_miss = 0;
    m_mfas_hit = 0;
    m_lom_count = 0;
    m_mfas = 8'h00;
    m_los = 0;
    m_los_count = 0;
  endfunction

  // MONITOR STATE
  bit check_enable = 0;
  int unsigned mon_frame = 0;
  int unsigned frames_in_frame = 0;
  int unsigned frames_out_of_frame = 0;
  int unsigned max_frames_to_align = 0;
  bit measure_alignment = 0;
  int unsigned if_entries = 0;
  int unsigned oof_entries = 0;
  int unsigned lof_entries = 0;
  int unsigned oom_entries = 0;
  int unsigned lom_entries = 0;
  int unsigned los_entries = 0;
  int unsigned beats_checked = 0;
  int unsigned frames_missed = 0;
  int unsigned expect_fas_errors = 0;
  int unsigned expect_mfas_errors = 0;
  int unsigned evt_oof = 0;
  int unsigned evt_fas = 0;
  int unsigned evt_mfas = 0;
  bit offset_seen[OFFSETS];
  bit last_valid = 0;
  bit last_rst_n = 0;

  // No realignment can happen within a frame of reset, so the first output beats count up.
  int unsigned beats_since_reset = 0;
  logic [BEAT_W-1:0] last_index = '0;

  function automatic int unsigned resolve_frame(input logic [7:0] mfas);
    int unsigned frame = gen_frame;
    while (frame[7:0] != mfas) begin
      frame--;
    end
    return frame;
  endfunction

  function automatic void frame_start(input am_beat_t beat);
    logic fas_ok = beat.data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN;
    logic [7:0] mfas = beat.data[WORD_BITS-1-FAS_BITS-:8];
    logic [7:0] mfas_expected = m_mfas + 8'd1;
    bit frame_change = 0;
    bit mf_change = 0;
    bit lof_before = m_lof;
    bit lom_before = m_lom;

    m_miss = !fas_ok && mfas != mfas_expected;
    if (m_miss) frames_missed++;

    // frame alignment
    mon_frame++;
    if (m_oof) begin
      frames_out_of_frame++;
      if (!beat.align.oof) begin
        if (!fas_ok) begin
          fail("in-frame declared on a beat without FAS");
        end
        m_oof = 0;
        frame_change = 1;
        if_entries++;
        if (measure_alignment && frames_out_of_frame > max_frames_to_align) begin
          max_frames_to_align = frames_out_of_frame;
        end
        if (lrx_csr_status.offset != line_offset[7:0]) begin
          fail($sformatf("offset %0d in force, line offset %0d", lrx_csr_status.offset, line_offset
               ));
        end
        offset_seen[line_offset] = 1;
        mon_frame = resolve_frame(mfas);
        check_enable = 1;
        frames_in_frame = 0;
      end
    end else begin
      frames_in_frame++;
      if (!fas_ok) begin
        expect_fas_errors++;
        if (m_fas_miss == 4) begin
          m_oof = 1;
          frame_change = 1;
          oof_entries++;
          frames_out_of_frame = 0;
          m_fas_miss = 0;
        end else begin
          m_fas_miss++;
        end
      end else begin
        m_fas_miss = 0;
      end
    end
    if (frame_change) begin
      m_lof_count = 0;
    end else begin
      m_lof_count++;
      if (m_lof_count >= lof_frames) begin
        m_lof = m_oof;
      end
    end
    if (m_lof && !lof_before) begin
      lof_entries++;
    end

    // multiframe alignment
    if (mfas != mfas_expected) begin
      expect_mfas_errors++;
    end
    if (m_oom) begin
      if (mfas == mfas_expected) begin
        if (m_mfas_hit == 1) begin
          m_oom = 0;
          mf_change = 1;
          m_mfas_hit = 0;
        end else begin
          m_mfas_hit++;
        end
      end else begin
        m_mfas_hit = 0;
      end
      m_mfas = mfas;
    end else begin
      if (mfas != mfas_expected) begin
        if (m_mfas_miss == 4) begin
          m_oom = 1;
          mf_change = 1;
          oom_entries++;
          m_mfas_miss = 0;
        end else begin
          m_mfas_miss++;
        end
      end else begin
        m_mfas_miss = 0;
      end
      m_mfas = mfas_expected;
    end
    if (mf_change) begin
      m_lom_count = 0;
    end else begin
      m_lom_count++;
      if (m_lom_count >= lom_frames) begin
        m_lom = m_oom;
      end
    end
    if (m_lom && !lom_before) begin
      lom_entries++;
    end
  endfunction

  function automatic void check_beat(input am_beat_t beat);
    am_align_t expected;
    if (beat.index == '0) begin
      frame_start(beat);
    end
    expected = '{oof: m_oof, lof: m_lof, oom: m_oom, lom: m_lom, miss: m_miss};
    if (beat.align != expected) begin
      fail($sformatf("index %0d flags %b, model %b", beat.index, beat.align, expected));
    end
    if (check_enable) begin
      beats_checked++;
      if (beat.data != frame_beat(mon_frame, int'(beat.index))) begin
        fail($sformatf(
             "frame %0d beat %0d data mismatch %h %h",
             mon_frame,
             beat.index,
             beat.data,
             frame_beat(
                 mon_frame, int'(beat.index)
             )
             ));
      end
    end
  endfunction

  // Runs at the falling edge on what the last rising edge produced.
  function automatic void monitor();
    if (!last_rst_n || !rst_n) begin
      m_los = 0;
      m_los_count = 0;
    end else if (last_valid) begin
      m_los = 0;
      m_los_count = 0;
    end else if (m_los_count == los_cycles) begin
      if (!m_los) begin
        los_entries++;
      end
      m_los = 1;
    end else begin
      m_los_count++;
    end
    if (lrx_csr_status.los != m_los) begin
      fail($sformatf("los %b, model %b", lrx_csr_status.los, m_los));
    end
    if (lrx_fecd_valid) begin
      if (beats_since_reset != 0 && beats_since_reset < OTU_BEATS / 2 &&
          lrx_fecd_beat.index != ((last_index == BEAT_W'(OTU_BEATS - 1)) ? '0 : last_index + 1'b1)) begin
        fail($sformatf("beat %0d after reset has index %0d after %0d", beats_since_reset,
                       lrx_fecd_beat.index, last_index));
      end
      beats_since_reset++;
      last_index = lrx_fecd_beat.index;
      check_beat(lrx_fecd_beat);
    end
    if (lrx_csr_evt_valid) begin
      evt_oof += int'(lrx_csr_evt.oof_entry);
      evt_fas += int'(lrx_csr_evt.fas_error);
      evt_mfas += int'(lrx_csr_evt.mfas_error);
    end
  endfunction

  // DRIVER
  task automatic step(input drive_e mode = DRIVE_RANDOM);
    @(negedge clk);
    monitor();
    last_rst_n = rst_n;
    case (mode)
      DRIVE_BEAT: gbx_lrx_valid = 1'b1;
      DRIVE_IDLE: gbx_lrx_valid = 1'b0;
      default: gbx_lrx_valid = $urandom_range(99) < valid_percent;
    endcase
    gbx_lrx_data = gbx_lrx_valid ? pop_beat() : random_word();
    last_valid   = gbx_lrx_valid;
  endtask

  task automatic steps(input int unsigned count, input drive_e mode = DRIVE_RANDOM);
    repeat (count) step(mode);
  endtask

  // Wait for a fresh in-frame entry with LOF clear and one frame of checked data behind it.
  task automatic wait_aligned(input int unsigned entries_before, input bit need_multiframe);
    while (if_entries == entries_before || m_oof || m_lof || frames_in_frame < 1 ||
           (need_multiframe && (m_oom || m_lom))) begin
      step();
    end
  endtask

  task automatic wait_frames(input int unsigned frames);
    int unsigned target = gen_frame + frames;
    while (gen_frame < target) begin
      step();
    end
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    monitor();
    rst_n = 1'b0;
    last_rst_n = 1'b0;
    model_reset();
    check_enable = 0;
    beats_since_reset = 0;
    repeat (4) begin
      step();
      if (lrx_fecd_valid || lrx_csr_evt_valid) begin
        fail("output during reset");
      end
    end
    @(negedge clk);
    monitor();
    last_rst_n = 1'b0;
    rst_n = 1'b1;
    gbx_lrx_valid = 1'b1;
    gbx_lrx_data = pop_beat();
    last_valid = 1'b1;
    @(negedge clk);
    if (lrx_csr_status.align != '{oof: 1, lof: 1, oom: 1, lom: 1, miss: 0} || lrx_csr_status.los)
    begin
      fail("status after reset is not OOF, LOF, OOM, LOM");
    end
    monitor();
    last_rst_n = 1'b1;
    gbx_lrx_valid = 1'b1;
    gbx_lrx_data = pop_beat();
    last_valid = 1'b1;
  endtask

  // SEQUENCE
  int unsigned offsets[OFFSETS];
  int unsigned count_before;
  int unsigned covered;

  initial begin
    void'($urandom(32'd2024));
    void'($value$plusargs("lof_frames=%d", lof_frames));
    void'($value$plusargs("lom_frames=%d", lom_frames));
    void'($value$plusargs("los_cycles=%d", los_cycles));
    void'($value$plusargs("valid_percent=%d", valid_percent));
    void'($value$plusargs("sweep_offsets=%d", sweep_offsets));
    build_keystream();
    model_reset();
    line_bits = '0;
    csr_lrx_cfg.lof_frames = 16'(lof_frames);
    csr_lrx_cfg.lom_frames = 16'(lom_frames);
    csr_lrx_cfg.los_cycles = 16'(los_cycles);
    for (int k = 0; k < OFFSETS; k++) begin
      offsets[k] = k;
    end
    offsets.shuffle();
    rst_n = 1'b0;
    gbx_lrx_valid = 1'b0;
    gbx_lrx_data = '0;

    // first alignment, with a beat in the first cycle after reset
    junk_pending = offsets[0];
    reset_pulse();
    wait_aligned(0, 1);

    // every bit offset, reached by slips
    measure_alignment = 1;
    for (int k = 1; k < sweep_offsets; k++) begin
      count_before = if_entries;
      junk_pending = (offsets[k] - offsets[k-1]) % OFFSETS;
      check_enable = 0;
      wait_aligned(count_before, 0);
    end
    measure_alignment = 0;
    covered = 0;
    foreach (offset_seen[k]) covered += int'(offset_seen[k]);
    $display("RESULT offsets_acquired %0d", covered);
    $display("RESULT max_frames_oof_to_if %0d", max_frames_to_align);
    if (covered != sweep_offsets) begin
      fail("not every offset in the sweep was acquired");
    end
    if (max_frames_to_align > 3) begin
      fail("alignment took more than three frames after OOF");
    end

    // four FAS errors keep the frame, five lose it and a longer run declares LOF
    wait_aligned(if_entries - 1, 1);
    count_before = oof_entries;
    for (int f = 0; f < 4; f++) fas_bad[gen_frame+2+f] = 1;
    wait_frames(8);
    if (oof_entries != count_before) begin
      fail("OOF after four FAS errors");
    end
    count_before = lof_entries;
    for (int f = 0; f < 5 + lof_frames + 1; f++) fas_bad[gen_frame+2+f] = 1;
    wait_frames(5 + lof_frames + 4);
    if (lof_entries != count_before + 1) begin
      fail("LOF not declared after a long FAS loss");
    end
    wait_aligned(if_entries, 1);
    $display("RESULT lof_entries %0d", lof_entries);

    // four MFAS errors keep the multiframe, a longer run declares LOM
    count_before = oom_entries;
    for (int f = 0; f < 4; f++) mfas_bad[gen_frame+2+f] = 1;
    wait_frames(8);
    if (oom_entries != count_before) begin
      fail("OOM after four MFAS errors");
    end
    count_before = lom_entries;
    for (int f = 0; f < 5 + lom_frames + 1; f++) mfas_bad[gen_frame+2+f] = 1;
    wait_frames(5 + lom_frames + 4);
    if (lom_entries != count_before + 1) begin
      fail("LOM not declared after a long MFAS loss");
    end
    while (m_oom || m_lom) step();
    $display("RESULT lom_entries %0d", lom_entries);

    // only a frame with both FAS and MFAS wrong is flagged as missed
    count_before = frames_missed;
    fas_bad[gen_frame+2] = 1;
    mfas_bad[gen_frame+2] = 1;
    fas_bad[gen_frame+4] = 1;
    mfas_bad[gen_frame+6] = 1;
    wait_frames(10);
    $display("RESULT frames_missed %0d", frames_missed - count_before);
    if (frames_missed != count_before + 1) begin
      fail("a frame with FAS and MFAS both wrong not seen once by the model");
    end

    // LOS only past los_cycles idle cycles, cleared by the next beat
    steps(los_cycles, DRIVE_IDLE);
    steps(1, DRIVE_BEAT);
    if (los_entries != 0) begin
      fail("LOS after exactly los_cycles idle cycles");
    end
    steps(los_cycles + 1, DRIVE_IDLE);
    steps(1, DRIVE_IDLE);
    if (!lrx_csr_status.los) begin
      fail("no LOS after los_cycles + 1 idle cycles");
    end
    steps(300, DRIVE_IDLE);
    steps(2, DRIVE_BEAT);
    wait_frames(3);
    if (m_oof || los_entries != 1) begin
      fail("alignment lost across LOS, or LOS count wrong");
    end
    $display("RESULT los_entries %0d", los_entries);

    // reset in mid-traffic, then a beat in the first cycle after it
    wait_frames(1);
    count_before = if_entries;
    reset_pulse();
    wait_aligned(count_before, 1);

    // quiet frames, then totals
    wait_frames(2);
    $display("RESULT beats_checked %0d", beats_checked);
    $display("RESULT oof_entries %0d", oof_entries);
    $display("RESULT fas_errors %0d", evt_fas);
    $display("RESULT mfas_errors %0d", evt_mfas);
    $display("RESULT cycles %0d", cycles);
    if (evt_oof != oof_entries || evt_fas != expect_fas_errors || evt_mfas != expect_mfas_errors)
    begin
      fail($sformatf(
           "events oof %0d fas %0d mfas %0d, model %0d %0d %0d",
           evt_oof,
           evt_fas,
           evt_mfas,
           oof_entries,
           expect_fas_errors,
           expect_mfas_errors
           ));
    end
    if (beats_checked < 20000) begin
      fail("too few beats checked");
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  bind am_lrx am_lrx_chk u_lrx_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .gbx_lrx_valid    (gbx_lrx_valid),
      .lrx_fecd_valid   (lrx_fecd_valid),
      .lrx_fecd_beat    (lrx_fecd_beat),
      .lrx_csr_status   (lrx_csr_status),
      .lrx_csr_evt_valid(lrx_csr_evt_valid),
      .lrx_csr_evt      (lrx_csr_evt)
  );

endmodule
