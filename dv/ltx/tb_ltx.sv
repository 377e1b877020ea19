// Testbench of one am_ltx against the reference models.
`timescale 1ns / 1ps

module tb_ltx;
  import am_pkg::*;
  import ltx_tb_pkg::*;

  localparam int LATENCY = GMX_PULL_LATENCY;
  localparam longint WATCHDOG_CYCLES = 400000;
  localparam int CONTROL_BEAT = 60;  // beat of each output frame where the script acts
  localparam int SEARCH_FRAMES = 8;
  localparam int RS_VECTORS = 64;
  localparam int TAIL_BEATS = 16;  // beats checked before a restart
  localparam int STALL_TEST_CYCLES = 100;
  localparam int LONG_STALL_CYCLES = 600;
  localparam int DISABLE_CYCLES = 300;
  localparam int STALL_RULE_CYCLES = 64;
  localparam int STARVE_CYCLES = 1100;  // long enough for a whole ODU4-AIS frame

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b1;
  longint cycle = 0;

  always #1 clk = ~clk;

  // DUT
  logic gmx_ltx_valid = 1'b0;
  am_odu_word_t gmx_ltx_word = '0;
  logic ltx_gmx_pull;
  logic ohm_ltx_back_valid = 1'b0;
  am_back_t ohm_ltx_back = '0;
  am_ltx_cfg_t csr_ltx_cfg = '0;
  logic csr_ltx_tti_valid = 1'b0;
  am_tti_wr_t csr_ltx_tti = '0;
  logic [WORD_BITS-1:0] ltx_gbx_data;
  logic ltx_gbx_valid;
  logic gbx_ltx_ready = 1'b0;
  logic ltx_csr_evt_valid;
  am_ltx_evt_t ltx_csr_evt;

  am_ltx #(
      .PORT(1'b1)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .gmx_ltx_valid     (gmx_ltx_valid),
      .gmx_ltx_word      (gmx_ltx_word),
      .ltx_gmx_pull      (ltx_gmx_pull),
      .ltx_gmx_sync      (),
      .ohm_ltx_back_valid(ohm_ltx_back_valid),
      .ohm_ltx_back      (ohm_ltx_back),
      .csr_ltx_cfg       (csr_ltx_cfg),
      .csr_ltx_tti_valid (csr_ltx_tti_valid),
      .csr_ltx_tti       (csr_ltx_tti),
      .ltx_gbx_data      (ltx_gbx_data),
      .ltx_gbx_valid     (ltx_gbx_valid),
      .gbx_ltx_ready     (gbx_ltx_ready),
      .ltx_csr_evt_valid (ltx_csr_evt_valid),
      .ltx_csr_evt       (ltx_csr_evt)
  );

  bind am_ltx am_ltx_chk u_chk (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (csr_ltx_cfg.enable),
      .ltx_gmx_pull     (ltx_gmx_pull),
      .ltx_gbx_data     (ltx_gbx_data),
      .ltx_gbx_valid    (ltx_gbx_valid),
      .gbx_ltx_ready    (gbx_ltx_ready),
      .ltx_csr_evt_valid(ltx_csr_evt_valid),
      .ltx_csr_evt      (ltx_csr_evt),
      .fifo_store       (u_fifo.store),
      .fifo_pop         (fifo_pop),
      .fifo_overrun     (fifo_overrun),
      .fifo_level       (fifo_level),
      .underrun         (underrun),
      .produce          (produce),
      .beat_index       (info_d1.index),
      .beat_count       (beat_count_q)
  );

  // MODELS
  ltx_model model;
  odu_source source;
  int errors = 0;

  task automatic fail(input string message);
    errors++;
    $display("%0d ERROR %s", cycle, message);
    if (errors >= 10) $fatal(1, "too many errors");
  endtask

  // SCRIPT CONTROLS
  bit force_ready_low = 0;
  bit force_feed = 0;
  bit starve = 0;
  bit drain_to_frame_start = 0;
  bit first_cycle_access = 0;
  bit bei_phase = 0;
  int bei_frames = 0;
  int request_maint = -1;
  int stall_cycle = 0;
  int last_pull_in_stall = -1;
  bit flushed_in_stall = 0;
  longint disable_cycle = 0;
  bit pulled_while_disabled = 0;
  bit request_reconfig = 0;
  am_back_t back_queue[$];
  am_tti_wr_t tti_queue[$];

  // GEARBOX
  int ready_percent = 97;

  initial void'($value$plusargs("ready_percent=%d", ready_percent));

  always @(posedge clk) begin
    gbx_ltx_ready <= !force_ready_low && $urandom_range(99) < ready_percent;
  end

  // BRIDGE MODEL
  // A pull buys the next word LATENCY cycles later. force_feed stands for the
  // other port pulling, and starve for a mapper that has no word.
  logic [LATENCY-1:0] pull_history = '0;
  int source_seq = 0;
  int source_word = 0;
  odu_frame_t source_bytes;

  task automatic emit_word();
    am_odu_word_t word;
    if (source_word == 0) source.frame(source_seq, source_bytes);
    word.sf = 1'b0;
    word.mfas = source.mfas(source_seq);
    word.index = WORD_W'(source_word);
    for (int k = 0; k < WORD_BYTES; k++) begin
      word.data[WORD_BITS-1-8*k-:8] = source_bytes[WORD_BYTES*source_word+k];
    end
    gmx_ltx_valid <= 1'b1;
    gmx_ltx_word  <= word;
    source_word++;
    if (source_word == ODU_WORDS) begin
      source_word = 0;
      source_seq++;
    end
  endtask

  always @(posedge clk) begin
    pull_history <= {pull_history[LATENCY-2:0], ltx_gmx_pull};
    if (first_cycle_access || force_feed || (drain_to_frame_start && source_word != 0)
        || (!starve && pull_history[LATENCY-1])) begin
      emit_word();
    end else begin
      gmx_ltx_valid <= 1'b0;
    end
  end

  // BACKWARD VALUES AND TTI WRITES
  always @(posedge clk) begin
    if (back_queue.size() > 0) begin
      ohm_ltx_back_valid <= 1'b1;
      ohm_ltx_back <= back_queue.pop_front();
    end else begin
      ohm_ltx_back_valid <= 1'b0;
    end
    if (tti_queue.size() > 0) begin
      csr_ltx_tti_valid <= 1'b1;
      csr_ltx_tti <= tti_queue.pop_front();
    end else begin
      csr_ltx_tti_valid <= 1'b0;
    end
  end

  function automatic void write_tti(bit port, bit expected, int level, int index,
                                    byte unsigned data);
    am_tti_wr_t write;
    write.port = port;
    write.expected = expected;
    write.level = 3'(level);
    write.index = 6'(index);
    write.data = data;
    tti_queue.push_back(write);
    if (port && !expected) model.tti[level][index] = data;
  endfunction

  function automatic void send_back(am_back_t value);
    back_queue.push_back(value);
    model.back(value);
  endfunction

  function automatic am_back_t random_back(bit biae);
    am_back_t value;
    value.sm_bdi  = 1'($urandom_range(1));
    value.sm_biae = biae;
    value.sm_bei  = 4'($urandom_range(15));
    for (int l = 0; l < LEVELS; l++) begin
      value.bdi[l] = 1'($urandom_range(1));
      value.bei[l] = 4'($urandom_range(15));
    end
    return value;
  endfunction

  // EVENTS AND FIFO LEVEL
  int underruns = 0;
  int overruns = 0;
  int max_level = 0;
  longint event_cycle = 0;

  always @(posedge clk) begin
    if (rst_n && ltx_csr_evt_valid) begin
      underruns += int'(ltx_csr_evt.underrun);
      overruns += int'(ltx_csr_evt.overrun);
      event_cycle = cycle;
    end
    if (rst_n && int'(u_dut.fifo_level) > max_level) max_level = int'(u_dut.fifo_level);
  end

  // OUTPUT CHECKER
  typedef enum {
    CHK_SEARCH,
    CHK_SEQ,
    CHK_RECENTER
  } check_state_e;

  check_state_e check_state = CHK_SEARCH;
  int search_seq = -1;  // frame that must come first after a reset
  int last_seq = -1;
  int pos = 0;
  int frames_started = 0;
  int frames_checked = 0;
  int frames_exact = 0;
  int ais_frames = 0;
  int mixed_frames = 0;
  int truncated_frames = 0;
  int resumed = 0;
  int mixed_allowance = 0;
  bit disrupted = 0;
  longint codewords_checked = 0;
  longint ais_bytes_checked = 0;
  longint bytes_compared = 0;
  longint resume_cycles = 0;
  otu_frame_t frame_raw;
  byte unsigned frame_mfas;
  byte unsigned previous_start_mfas;
  byte unsigned frame_sm_status;
  byte unsigned frame_tti[LEVELS+1];
  bit frame_transition = 0;
  int frame_maint = 0;  // maintenance command in force at the frame start
  longint frame_start_cycle;
  bit previous_complete = 0;
  byte unsigned previous_bip;

  function automatic bit is_ais(const ref otu_frame_t frame);
    for (int r = 0; r < ROWS; r++) begin
      for (int j = (r == 0 ? 7 : 0); j < ODU_ROW; j++) begin
        if (frame[OTU_ROW*r+j] != AIS_BYTE) return 0;
      end
    end
    return 1;
  endfunction

  // Mismatching bytes against the expected frame, where seq -1 is ODU4-AIS
  function automatic int compare(int seq, const ref otu_frame_t actual, input bit report);
    odu_frame_t odu;
    otu_frame_t expected;
    int mismatches;
    byte unsigned mfas;
    byte unsigned bip;
    int pattern;
    if (seq >= 0) begin
      source.frame(seq, odu);
      mfas = source.mfas(seq);
      pattern = frame_maint;
    end else begin
      foreach (odu[i]) odu[i] = 0;
      mfas = previous_start_mfas + 1;
      pattern = int'(MAINT_AIS);
    end
    bip = previous_complete ? previous_bip : actual[5];
    model.build(odu, mfas, pattern, bip, frame_sm_status, frame_tti, expected);
    mismatches = 0;
    for (int i = 0; i < OTU_BYTES; i++) begin
      if (expected[i] != actual[i]) begin
        if (report && mismatches < 4) begin
          $display("  byte %0d (beat %0d, row %0d, column %0d): expected %02x, got %02x", i,
                   i / 32, i / OTU_ROW + 1, i % OTU_ROW + 1, expected[i], actual[i]);
        end
        mismatches++;
      end
    end
    bytes_compared += OTU_BYTES;
    return mismatches;
  endfunction

  task automatic frame_start(input logic [WORD_BITS-1:0] beat);
    previous_start_mfas = frame_mfas;
    frame_mfas = beat[WORD_BITS-25-:8] ^ model.scrambler.keystream[3];
    frame_sm_status = model.sm_status();
    frame_maint = model.maint;
    for (int t = 0; t <= LEVELS; t++) frame_tti[t] = model.tti[t][frame_mfas%64];
    frame_transition  = 0;
    frame_start_cycle = cycle;
    frames_started++;
  endtask

  // A maintenance command takes effect at the next frame start, so the frame in progress is
  // still checked in full under the old one
  task automatic control_point();
    if (request_maint >= 0) begin
      csr_ltx_cfg.maint <= am_maint_e'(request_maint);
      model.maint   = request_maint;
      request_maint = -1;
    end
    if (request_reconfig) begin
      am_ltx_cfg_t cfg;
      cfg = csr_ltx_cfg;
      cfg.mode[0] = 2'(MODE_SINK);
      cfg.mode[2] = 2'(MODE_SOURCE);
      cfg.mode[6] = 2'(MODE_BOTH);
      for (int l = 0; l < LEVELS; l++) cfg.stat[l] = 3'($urandom_range(7));
      csr_ltx_cfg <= cfg;
      for (int l = 0; l < LEVELS; l++) begin
        model.mode[l] = cfg.mode[l];
        model.stat[l] = cfg.stat[l];
      end
      for (int i = 0; i < TTI_BYTES; i += 3) write_tti(1, 0, 3, i, byte'($urandom_range(255)));
      write_tti(1, 0, 0, (frame_mfas + 1) % 64, 8'hA5);
      request_reconfig = 0;
    end
    if (bei_phase) begin
      bei_frames++;
      if (bei_frames == 2) begin
        am_back_t value;
        value = random_back(0);
        value.sm_bei = 4'd8;
        send_back(value);
        send_back(value);
      end else if (bei_frames == 3) begin
        send_back(random_back(1));
      end else begin
        send_back(random_back(0));
        if ($urandom_range(1) == 1) send_back(random_back(0));
      end
    end
  endtask

  task automatic frame_end();
    otu_frame_t actual;
    int parity_errors;
    int mismatches;
    bit checked;
    int seq;
    foreach (actual[i]) actual[i] = frame_raw[i] ^ model.scrambler.keystream[i];
    parity_errors = model.parity_errors(actual);
    codewords_checked += ROWS * FEC_CODEWORDS;
    if (parity_errors != 0) fail($sformatf("%0d codewords with wrong parity", parity_errors));
    checked = 0;

    case (check_state)
      CHK_SEQ: begin
        seq = last_seq + 1;
        if (frame_transition) begin
          if (actual[3] != source.mfas(seq)) fail("MFAS of a transition frame");
        end else begin
          mismatches = compare(seq, actual, 1);
          if (mismatches != 0) begin
            fail($sformatf("frame %0d: %0d bytes differ", seq, mismatches));
          end else begin
            frames_exact++;
          end
          checked = 1;
        end
        last_seq = seq;
      end
      default: begin
        seq = -1;
        for (int s = last_seq + 1; s <= last_seq + SEARCH_FRAMES; s++) begin
          if (source.mfas(s) == actual[3] && (search_seq < 0 || s == search_seq)) seq = s;
        end
        if (check_state == CHK_RECENTER && is_ais(actual)) begin
          mismatches = compare(-1, actual, 1);
          if (mismatches != 0) fail($sformatf("ODU4-AIS frame: %0d bytes differ", mismatches));
          ais_frames++;
          disrupted = 1;
          checked   = 1;
        end else if (seq >= 0 && (check_state != CHK_RECENTER || disrupted
                                   || seq == last_seq + 1)
                     && compare(
                seq, actual, 0
            ) == 0) begin
          frames_exact++;
          checked = 1;
          if (check_state == CHK_RECENTER && disrupted) begin
            resumed++;
            resume_cycles = frame_start_cycle - event_cycle;
          end
          if (check_state == CHK_SEARCH || disrupted) check_state = CHK_SEQ;
          last_seq = seq;
        end else if (check_state == CHK_RECENTER && mixed_allowance > 0) begin
          mixed_allowance--;
          mixed_frames++;
          disrupted = 1;
          if (seq >= 0) last_seq = seq;
        end else begin
          fail($sformatf("frame with MFAS %02x matches no expected frame", actual[3]));
          if (seq >= 0) mismatches = compare(seq, actual, 1);
        end
        search_seq = -1;
      end
    endcase

    if (checked) frames_checked++;
    previous_bip = ltx_model::bip(actual);
    previous_complete = 1;
  endtask

  // The tail of a frame cut short by a restart must be ODU4-AIS
  task automatic check_truncated_tail();
    int first_beat;
    first_beat = pos > TAIL_BEATS ? pos - TAIL_BEATS : 0;
    for (int i = WORD_BYTES * first_beat; i < WORD_BYTES * pos; i++) begin
      int row;
      int column;
      row = i / OTU_ROW;
      column = i % OTU_ROW;
      if (column < ODU_ROW && !(row == 0 && column < 7)) begin
        if ((frame_raw[i] ^ model.scrambler.keystream[i]) != AIS_BYTE) begin
          fail($sformatf("byte %0d before a restart is not ODU4-AIS", i));
          return;
        end
        ais_bytes_checked++;
      end
    end
  endtask

  task automatic take_beat(input logic [WORD_BITS-1:0] beat);
    bit fas;
    fas = beat[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN;
    if (pos != 0 && check_state == CHK_RECENTER && fas) begin
      check_truncated_tail();
      truncated_frames++;
      disrupted = 1;
      previous_complete = 0;
      pos = 0;
    end
    if (pos == 0) begin
      if (!fas) fail("frame does not start with the FAS");
      frame_start(beat);
    end
    for (int k = 0; k < WORD_BYTES; k++) frame_raw[WORD_BYTES*pos+k] = beat[WORD_BITS-1-8*k-:8];
    pos++;
    if (pos == CONTROL_BEAT) control_point();
    if (pos == OTU_BEATS) begin
      frame_end();
      pos = 0;
    end
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    if (!rst_n) begin
      pos <= 0;
    end else if (ltx_gbx_valid && gbx_ltx_ready) begin
      take_beat(ltx_gbx_data);
    end
  end

  // SCRIPT HELPERS
  task automatic wait_frames(int count);
    int target;
    target = frames_started + count;
    wait (frames_started >= target);
  endtask

  task automatic wait_beat(int beat);
    @(posedge clk);
    wait (pos == beat);
  endtask

  task automatic expect_events(int expected_underruns, int expected_overruns, string phase);
    if (underruns != expected_underruns || overruns != expected_overruns) begin
      fail($sformatf(
           "%s: %0d underruns and %0d overruns, expected %0d and %0d",
           phase,
           underruns,
           overruns,
           expected_underruns,
           expected_overruns
           ));
    end
  endtask

  task automatic start_recenter_window();
    check_state = CHK_RECENTER;
    mixed_allowance = 1;
    disrupted = 0;
  endtask

  task automatic wait_resumed(int frames_after);
    wait (check_state == CHK_SEQ);
    wait_frames(frames_after);
  endtask

  task automatic wait_source_levels_drained();
    bit clear;
    do begin
      clear = 1;
      for (int l = 0; l < LEVELS; l++) if (model.source(l) && model.pending[l] != 0) clear = 0;
      if (model.pending[LEVELS] != 0) clear = 0;
      if (!clear) wait_frames(1);
    end while (!clear);
  endtask

  // REEDSOLO VECTORS
  task automatic check_rs_vectors();
    string path;
    logic [7:0] vectors[RS_VECTORS*255];
    byte unsigned message[DATA_SYMBOLS];
    byte unsigned parity[PARITY_SYMBOLS];
    int bad;
    if (!$value$plusargs("rs_vectors=%s", path)) $fatal(1, "+rs_vectors=<file> is required");
    foreach (vectors[i]) vectors[i] = 'x;
    $readmemh(path, vectors);
    bad = 0;
    for (int v = 0; v < RS_VECTORS; v++) begin
      for (int k = 0; k < DATA_SYMBOLS; k++) message[k] = vectors[255*v+k];
      model.rs.encode(message, parity);
      for (int k = 0; k < PARITY_SYMBOLS; k++) begin
        if ($isunknown(
                vectors[255*v+DATA_SYMBOLS+k]
            ) || parity[k] != vectors[255*v+DATA_SYMBOLS+k]) begin
          bad++;
        end
      end
    end
    if (bad != 0) $fatal(1, "RS model differs from reedsolo in %0d symbols", bad);
    $display("RESULT reedsolo_codewords_matched %0d", RS_VECTORS);
  endtask

  // SCRIPT
  initial begin
    am_ltx_cfg_t cfg;
    int expected_underruns;
    int expected_overruns;
    // A falling edge before the first clock applies the asynchronous reset at once
    #0.5 rst_n = 1'b0;
    model  = new();
    source = new(200);
    check_rs_vectors();

    cfg = '0;
    cfg.mode[0] = 2'(MODE_BOTH);
    cfg.mode[1] = 2'(MODE_SOURCE);
    cfg.mode[2] = 2'(MODE_TRANSPARENT);
    cfg.mode[3] = 2'(MODE_SINK);
    cfg.mode[4] = 2'(MODE_BOTH);
    cfg.mode[5] = 2'(MODE_SOURCE);
    cfg.mode[6] = 2'(MODE_TRANSPARENT);
    for (int l = 0; l <= LEVELS; l++) cfg.stat[l] = 3'(l + 1);
    csr_ltx_cfg = cfg;
    for (int l = 0; l < LEVELS; l++) begin
      model.mode[l] = cfg.mode[l];
      model.stat[l] = cfg.stat[l];
    end

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    // TTI, with writes for the other port and for the expected value that must be ignored
    for (int t = 0; t <= LEVELS; t++) begin
      for (int i = 0; i < TTI_BYTES; i++) write_tti(1, 0, t, i, byte'($urandom_range(255)));
      write_tti(0, 0, t, t, 8'h3C);
      write_tti(1, 1, t, t + 8, 8'hC3);
    end
    wait (tti_queue.size() == 0);
    repeat (2) @(posedge clk);
    csr_ltx_cfg.enable <= 1'b1;

    // CLEAN RUN AND GEARBOX STALL
    wait_frames(4);
    wait_beat(200);
    force_ready_low = 1;
    repeat (STALL_TEST_CYCLES) @(posedge clk);
    force_ready_low = 0;
    wait_frames(3);
    expect_events(0, 0, "clean run");
    if (check_state != CHK_SEQ) fail("never locked to the source frames");

    // BEI ACCUMULATION
    bei_phase = 1;
    wait_frames(8);
    bei_phase = 0;
    wait_beat(CONTROL_BEAT + 5);
    send_back('0);
    wait_source_levels_drained();
    wait_frames(2);

    // MAINTENANCE SIGNALS
    request_maint = int'(MAINT_AIS);
    wait_frames(3);
    request_maint = int'(MAINT_OCI);
    wait_frames(3);
    request_maint = int'(MAINT_LCK);
    wait_frames(3);
    request_maint = int'(MAINT_NONE);
    wait_frames(3);

    // LEVEL MODES, STAT AND TTI CHANGED IN SERVICE
    request_reconfig = 1;
    wait_frames(4);
    wait_source_levels_drained();
    expect_events(0, 0, "before recentering");

    // OVERRUN: WORDS THAT WERE NOT PULLED
    start_recenter_window();
    force_feed = 1;
    wait (overruns != 0);
    force_feed = 0;
    wait_resumed(3);
    expect_events(0, 1, "overrun");

    // LONG STALL WHILE THE OTHER PORT KEEPS THE MAPPER RUNNING
    // The FIFO overruns and is flushed, and only the stall rule then keeps the
    // port from pulling.
    wait_beat(150);
    start_recenter_window();
    force_ready_low = 1;
    force_feed = 1;
    stall_cycle = 0;
    repeat (LONG_STALL_CYCLES) begin
      @(posedge clk);
      stall_cycle++;
      if (ltx_gmx_pull) last_pull_in_stall = stall_cycle;
      if (overruns == 2) force_feed = 0;
      if (overruns == 2 && int'(u_dut.fifo_level) == 0) flushed_in_stall = 1;
    end
    force_feed = 0;
    force_ready_low = 0;
    if (!flushed_in_stall) fail("the FIFO was not flushed during the long stall");
    // Ready reaches the DUT one cycle after the script lowers it, and the pull is registered.
    if (last_pull_in_stall > STALL_RULE_CYCLES + 3) begin
      fail($sformatf("still pulling %0d cycles into a stall", last_pull_in_stall));
    end
    wait_resumed(3);
    expect_events(0, 2, "long stall");

    // UNDERRUN: A MAPPER WITH NO WORDS
    wait_beat(100);
    start_recenter_window();
    starve = 1;
    wait (underruns != 0);
    repeat (STARVE_CYCLES * 100 / ready_percent) @(posedge clk);
    starve = 0;
    wait_resumed(3);
    expect_events(1, 2, "underrun");

    // PORT DISABLED AND ENABLED AGAIN
    // The other port keeps the mapper running, and the disable counts exactly
    // one overrun however many words go past
    wait_beat(250);
    csr_ltx_cfg.enable <= 1'b0;
    disable_cycle = cycle;
    force_feed = 1;
    repeat (DISABLE_CYCLES) begin
      @(posedge clk);
      if (ltx_gmx_pull && cycle > disable_cycle + 2) pulled_while_disabled = 1;
    end
    force_feed = 0;
    if (pulled_while_disabled) fail("pulling while disabled");
    if (ltx_gbx_valid) fail("valid still high after the port was disabled");
    expect_events(1, 3, "while disabled");
    pos = 0;
    check_state = CHK_SEARCH;
    previous_complete = 0;
    csr_ltx_cfg.enable <= 1'b1;
    wait_resumed(3);
    expect_events(1, 3, "disable");

    // RESET IN MID TRAFFIC
    wait_beat(300);
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    model.reset_state();
    back_queue.delete();
    tti_queue.delete();
    check_state = CHK_SEARCH;
    previous_complete = 0;
    drain_to_frame_start = 1;
    wait (source_word == 0);
    drain_to_frame_start = 0;
    @(posedge clk);
    search_seq = source_seq;
    rst_n <= 1'b1;
    first_cycle_access = 1;
    write_tti(1, 0, 0, int'(source.mfas(source_seq)) % 64, 8'h5A);
    begin
      am_back_t first_back;
      first_back = '0;
      first_back.sm_bei = 4'd5;
      first_back.bei[0] = 4'd3;
      send_back(first_back);
    end
    @(posedge clk);
    first_cycle_access = 0;
    wait_resumed(4);

    // SUMMARY
    expected_underruns = 1;
    expected_overruns  = 3;
    expect_events(expected_underruns, expected_overruns, "end of test");
    if (frames_exact < 30) fail($sformatf("only %0d frames matched byte for byte", frames_exact));
    if (ais_frames == 0) fail("no whole ODU4-AIS frame seen while recentering");
    if (truncated_frames == 0 || ais_bytes_checked == 0)
      fail("no frame was cut short by a restart");
    $display("RESULT frames_checked %0d", frames_checked);
    $display("RESULT frames_exact %0d", frames_exact);
    $display("RESULT bytes_compared %0d", bytes_compared);
    $display("RESULT codewords_checked %0d", codewords_checked);
    $display("RESULT recenter_ais_frames %0d", ais_frames);
    $display("RESULT recenter_mixed_frames %0d", mixed_frames);
    $display("RESULT recenter_truncated_frames %0d", truncated_frames);
    $display("RESULT recenter_ais_bytes_checked %0d", ais_bytes_checked);
    $display("RESULT recenter_resumptions %0d", resumed);
    $display("RESULT underrun_to_resume_cycles %0d", resume_cycles);
    $display("RESULT underruns %0d", underruns);
    $display("RESULT overruns %0d", overruns);
    $display("RESULT bei_received %0d", model.bei_received);
    $display("RESULT bei_sent %0d", model.bei_sent);
    begin
      int held;
      held = 0;
      foreach (model.pending[l]) held += model.pending[l];
      $display("RESULT bei_held_by_levels_not_sourced %0d", held);
      $display("RESULT bei_cleared_by_reset %0d", model.bei_cleared);
      if (model.bei_received != model.bei_sent + held + model.bei_cleared) begin
        fail("BEI counts lost or duplicated");
      end
    end
    $display("RESULT max_fifo_level %0d", max_level);
    $display("RESULT last_pull_in_stall_cycle %0d", last_pull_in_stall);
    $display("RESULT ready_percent %0d", ready_percent);
    $display("RESULT cycles %0d", cycle);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
