// Testbench of the receive overhead monitor.
module tb_ohm #(
    parameter bit PORT = 1'b1
);
  import am_pkg::*;
  import ohm_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam longint WATCHDOG_CYCLES = 600_000;
  localparam int RESET_CYCLES = 5;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fecd_ohm_valid = 1'b0;
  am_beat_t fecd_ohm_beat = '0;
  am_lrx_status_t lrx_ohm_status = '0;
  am_ohm_cfg_t csr_ohm_cfg = '0;
  logic csr_ohm_tti_valid = 1'b0;
  am_tti_wr_t csr_ohm_tti = '0;
  logic ohm_gdm_valid;
  am_odu_word_t ohm_gdm_word;
  logic ohm_port_sf;
  logic ohm_ltx_back_valid;
  am_back_t ohm_ltx_back;
  am_ohm_status_t ohm_csr_status;
  logic ohm_csr_evt_valid;
  am_ohm_evt_t ohm_csr_evt;

  always #1.111 clk = ~clk;

  am_ohm #(
      .PORT(PORT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fecd_ohm_valid    (fecd_ohm_valid),
      .fecd_ohm_beat     (fecd_ohm_beat),
      .lrx_ohm_status    (lrx_ohm_status),
      .csr_ohm_cfg       (csr_ohm_cfg),
      .csr_ohm_tti_valid (csr_ohm_tti_valid),
      .csr_ohm_tti       (csr_ohm_tti),
      .ohm_gdm_valid     (ohm_gdm_valid),
      .ohm_gdm_word      (ohm_gdm_word),
      .ohm_port_sf       (ohm_port_sf),
      .ohm_ltx_back_valid(ohm_ltx_back_valid),
      .ohm_ltx_back      (ohm_ltx_back),
      .ohm_csr_status    (ohm_csr_status),
      .ohm_csr_evt_valid (ohm_csr_evt_valid),
      .ohm_csr_evt       (ohm_csr_evt)
  );

  bind am_ohm am_ohm_chk u_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .fecd_ohm_valid    (fecd_ohm_valid),
      .fecd_ohm_beat     (fecd_ohm_beat),
      .ohm_gdm_valid     (ohm_gdm_valid),
      .ohm_gdm_word      (ohm_gdm_word),
      .ohm_port_sf       (ohm_port_sf),
      .ohm_ltx_back_valid(ohm_ltx_back_valid),
      .ohm_ltx_back      (ohm_ltx_back),
      .ohm_csr_evt_valid (ohm_csr_evt_valid),
      .ohm_csr_evt       (ohm_csr_evt)
  );

  // TESTBENCH STATE
  ohm_frame_gen gen;
  ohm_model model;
  am_tti_wr_t tti_queue[$];
  am_align_t align_now;
  bit los_now;
  bit rst_next;
  int los_cycles;
  int valid_percent;
  longint cycles;
  int errors;
  int words_checked;
  int frames_checked;
  int extra_back;
  int sf_words;
  int fec_fail_words;
  int bip_total;
  int bei_total;
  int los_checks;
  am_defects_t seen_sm;
  am_defects_t seen_level[LEVELS];

  // CONFIGURATION
  function automatic void set_mode(int level, am_level_mode_e mode);
    csr_ohm_cfg.mode[level] = mode;
    model.sink[level] = mode == MODE_SINK || mode == MODE_BOTH;
  endfunction

  function automatic void set_tim_enable(int monitor, bit enable);
    if (monitor == MON_SM) csr_ohm_cfg.tim_enable[LEVELS] = enable;
    else csr_ohm_cfg.tim_enable[monitor-1] = enable;
    model.tim_enable[monitor] = enable;
  endfunction

  function automatic void set_persist(int frames);
    csr_ohm_cfg.persist_frames = 8'(frames);
    model.persist = frames;
  endfunction

  function automatic void queue_tti(bit port, bit expected, int level, int index, byte_t data);
    am_tti_wr_t wr;
    wr.port = port;
    wr.expected = expected;
    wr.level = 3'(level);
    wr.index = 6'(index);
    wr.data = data;
    tti_queue.push_back(wr);
  endfunction

  // Expected SAPI/DAPI from the generator, with writes that must be ignored in between
  function automatic void queue_expected_tti();
    for (int m = 0; m < MONITORS; m++) begin
      for (int k = 0; k < TTI_SAPI_DAPI_BYTES; k++) begin
        queue_tti(PORT, 1'b1, m, k, gen.tti[m][k]);
        if (k % 8 == 3) queue_tti(!PORT, 1'b1, m, k, ~gen.tti[m][k]);
        if (k % 8 == 5) queue_tti(PORT, 1'b0, m, k, ~gen.tti[m][k]);
      end
      queue_tti(PORT, 1'b1, m, TTI_SAPI_DAPI_BYTES + m, 8'hA5);
    end
  endfunction

  // DRIVER
  task automatic tick(bit valid, int index, logic [WORD_BITS-1:0] data);
    am_beat_t beat;
    @(negedge clk);
    rst_n = rst_next;
    if (!rst_n) begin
      model.reset();
    end
    beat.align = align_now;
    beat.align.miss = 1'($urandom_range(1));
    beat.fec_fail = $urandom_range(3) == 0;
    beat.index = BEAT_W'(index);
    beat.data = data;
    fecd_ohm_valid = valid;
    fecd_ohm_beat = valid ? beat : fecd_ohm_beat;
    lrx_ohm_status.los = los_now;
    csr_ohm_tti_valid = 1'b0;
    if (rst_n && tti_queue.size() > 0) begin
      csr_ohm_tti_valid = 1'b1;
      csr_ohm_tti = tti_queue.pop_front();
      model.write_tti(csr_ohm_tti);
    end
    if (rst_n) begin
      model.cycle(valid, beat, los_now);
    end
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycles);
  endtask

  task automatic send_beat(int index);
    while ($urandom_range(99) >= valid_percent) tick(1'b0, 0, '0);
    tick(1'b1, index, gen.beat(index));
  endtask

  task automatic idle(int count);
    for (int i = 0; i < count; i++) tick(1'b0, 0, '0);
  endtask

  task automatic send_frame(int first = 0, int last = LAST_BEAT);
    gen.build();
    for (int b = first; b <= last; b++) send_beat(b);
  endtask

  task automatic send_frames(int count);
    for (int f = 0; f < count; f++) send_frame();
  endtask

  // Reset while beats keep coming, then rewrite the expected TTI at once
  task automatic reset_during_frame(int at_beat);
    gen.build();
    for (int b = 0; b < OTU_BEATS; b++) begin
      if (b == at_beat) begin
        rst_next = 1'b0;
        tti_queue.delete();
      end
      if (b == at_beat + RESET_CYCLES) begin
        rst_next = 1'b1;
        queue_expected_tti();
      end
      send_beat(b);
    end
  endtask

  // MONITOR
  always @(posedge clk) begin
    if (rst_n) check_outputs();
  end

  function automatic void fail(string what);
    errors++;
    $display("%%Error: cycle %0d: %s", cycles, what);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic void check_outputs();
    if (ohm_gdm_valid) begin
      exp_word_t expected;
      if (model.words.size() == 0) begin
        fail($sformatf("unexpected word %0d", ohm_gdm_word.index));
      end else begin
        expected = model.words.pop_front();
        if (ohm_gdm_word.index != WORD_W'(expected.index) || ohm_gdm_word.sf != expected.sf ||
            ohm_gdm_word.fec_fail != expected.fec_fail ||
            ohm_gdm_word.mfas != expected.mfas || ohm_gdm_word.data != expected.data) begin
          fail($sformatf(
               "word %0d sf %0d FEC flag %0d mfas %02x, expected word %0d sf %0d FEC flag %0d mfas %02x%s",
               ohm_gdm_word.index,
               ohm_gdm_word.sf,
               ohm_gdm_word.fec_fail,
               ohm_gdm_word.mfas,
               expected.index,
               expected.sf,
               expected.fec_fail,
               expected.mfas,
               (ohm_gdm_word.data != expected.data) ? ", data differs" : ""
               ));
        end
        words_checked++;
        if (ohm_gdm_word.sf) sf_words++;
        if (ohm_gdm_word.fec_fail) fec_fail_words++;
      end
    end

    if (ohm_csr_evt_valid) begin
      exp_frame_t expected;
      if (model.frames.size() == 0) begin
        fail("unexpected frame event");
      end else begin
        expected = model.frames.pop_front();
        if (ohm_csr_evt != expected.evt) begin
          fail($sformatf(
               "frame %0d events %h, expected %h", frames_checked, ohm_csr_evt, expected.evt));
        end
        if (!ohm_ltx_back_valid || ohm_ltx_back != expected.back) begin
          fail($sformatf(
               "frame %0d backward %h, expected %h", frames_checked, ohm_ltx_back, expected.back));
        end
        if (ohm_csr_status != expected.status) begin
          fail($sformatf(
               "frame %0d status %h, expected %h", frames_checked, ohm_csr_status, expected.status
               ));
        end
        if (ohm_port_sf != expected.status.server_fail) fail("ohm_port_sf differs from status");
        bip_total += int'(ohm_csr_evt.sm_bip);
        bei_total += int'(ohm_csr_evt.sm_bei);
        for (int l = 0; l < LEVELS; l++) begin
          bip_total += int'(ohm_csr_evt.bip[l]);
          bei_total += int'(ohm_csr_evt.bei[l]);
          seen_level[l] |= ohm_csr_status.level[l];
        end
        seen_sm |= ohm_csr_status.sm;
        frames_checked++;
      end
    end else if (ohm_ltx_back_valid) begin
      extra_back++;
      if (ohm_ltx_back.sm_bei != '0 || ohm_ltx_back.bei != '0) fail("BEI on a line-state update");
    end

    // LOS reaches ohm_port_sf one cycle after the input
    if (lrx_ohm_status.los) los_cycles++;
    else los_cycles = 0;
    if (los_cycles > 1) begin
      los_checks++;
      if (!ohm_port_sf) fail("no server failure during LOS");
    end
  endfunction

  // SCENARIOS
  task automatic set_status_frames(int monitor, byte_t value, int count);
    gen.status[monitor] = value;
    send_frames(count);
    gen.set_normal();
  endtask

  task automatic run_errors(int count);
    for (int f = 0; f < count; f++) begin
      gen.line_errors = $urandom_range(3);
      for (int m = 0; m < MONITORS; m++) begin
        gen.bip_error[m] = ($urandom_range(3) == 0) ? byte_t'($urandom) : 8'h00;
        gen.status[m] = {4'($urandom_range(15)), 1'b0, (m == MON_SM) ? 3'b000 : 3'b001};
      end
      send_frame();
    end
    gen.set_normal();
  endtask

  task automatic wait_tti_start();
    while (gen.mfas % TTI_BYTES != 0) send_frame();
  endtask

  task automatic run_tim();
    byte_t saved[3];
    int changed[3] = '{MON_SM, 2, 6};  // SM, TCM1 and TCM5 (TIM disabled)
    wait_tti_start();
    foreach (changed[i]) begin
      saved[i] = gen.tti[changed[i]][3];
      gen.tti[changed[i]][3] = ~saved[i];
    end
    send_frames(TTI_BYTES + 6);
    if (!ohm_csr_status.sm.tim || !ohm_csr_status.level[1].tim) fail("TIM not declared");
    if (ohm_csr_status.level[5].tim) fail("TIM declared while disabled");

    // A multiframe with an MFAS jump is never judged, so TIM holds
    wait_tti_start();
    send_frames(2);
    gen.mfas += 2;
    send_frames(TTI_BYTES);
    if (!ohm_csr_status.sm.tim) fail("TIM cleared by a broken multiframe");
    wait_tti_start();
    foreach (changed[i]) gen.tti[changed[i]][3] = saved[i];
    send_frames(TTI_BYTES + 6);
    if (ohm_csr_status.sm.tim || ohm_csr_status.level[1].tim) fail("TIM not cleared");
  endtask

  // IAE with BIP-8 errors on SM and TCM1, and BIAE with BEI on SM and TCM4. The last frames
  // carry plain values while the defects are still declared, and PM keeps counting throughout.
  task automatic run_iae();
    for (int f = 0; f < 8; f++) begin
      gen.status[MON_SM] = (f < 5) ? 8'h04 : 8'h00;
      gen.status[2] = {5'b0, (f < 5) ? STAT_IAE : STAT_NORMAL};
      gen.bip_error[MON_SM] = 8'h81;
      gen.bip_error[MON_PM] = 8'h01;
      gen.bip_error[2] = 8'h3C;
      send_frame();
    end
    gen.set_normal();
    send_frames(2);
    for (int f = 0; f < 8; f++) begin
      gen.status[MON_SM] = {(f < 5) ? 4'b1011 : 4'd5, 4'h0};
      gen.status[5] = {(f < 5) ? 4'b1011 : 4'd6, 1'b0, STAT_NORMAL};
      send_frame();
    end
    gen.set_normal();
    send_frames(4);
  endtask

  task automatic run_los();
    gen.build();
    for (int b = 0; b < 200; b++) send_beat(b);
    los_now = 1'b1;
    idle(300);
    los_now = 1'b0;
    idle(3);
    align_now.lof = 1'b1;
    for (int b = 260; b < OTU_BEATS; b++) send_beat(b);
    send_frames(2);
    align_now = '0;
  endtask

  task automatic run_slips();
    gen.build();
    for (int b = 0; b <= 60; b++) send_beat(b);
    for (int b = 20; b < OTU_BEATS; b++) send_beat(b);
    send_frames(2);
    gen.build();
    for (int b = 0; b <= 300; b++) send_beat(b);
    send_frames(3);
  endtask

  initial begin
    gen = new();
    model = new(PORT);
    align_now = '0;
    los_now = 1'b0;
    seen_sm = '0;
    seen_level = '{default: '0};
    void'($urandom(32'd1234));
    if (!$value$plusargs("valid_percent=%d", valid_percent)) valid_percent = 97;

    set_persist(3);
    set_mode(0, MODE_BOTH);
    set_mode(1, MODE_SINK);
    set_mode(2, MODE_TRANSPARENT);
    set_mode(3, MODE_SOURCE);
    set_mode(4, MODE_SINK);
    set_mode(5, MODE_BOTH);
    set_mode(6, MODE_TRANSPARENT);
    for (int m = 0; m < MONITORS; m++) set_tim_enable(m, m != 6);

    // Reset, then TTI writes from the first cycle after it
    rst_next = 1'b0;
    idle(RESET_CYCLES);
    rst_next = 1'b1;
    queue_expected_tti();

    // Start mid-frame, then clean traffic
    send_frame(300);
    send_frames(70);

    // BIP-8 and BEI
    run_errors(40);

    // BDI below and above persistence
    for (int m = 0; m < 4; m++) begin
      gen.status[m][3] = 1'b1;
    end
    send_frames(2);
    gen.set_normal();
    send_frames(4);
    for (int m = 0; m < 4; m++) begin
      gen.status[m][3] = 1'b1;
    end
    send_frames(6);
    gen.set_normal();
    send_frames(5);

    // STAT codes and SM flags
    set_status_frames(5, {5'b0, STAT_AIS}, 6);
    send_frames(4);
    set_status_frames(6, {5'b0, STAT_LCK}, 6);
    send_frames(4);
    set_status_frames(2, {5'b0, STAT_OCI}, 6);
    send_frames(4);
    set_status_frames(6, {5'b0, STAT_NO_SOURCE}, 6);
    send_frames(4);
    set_status_frames(2, {5'b0, STAT_IAE}, 6);
    send_frames(4);
    set_status_frames(5, {4'b1011, 1'b0, STAT_NORMAL}, 6);
    send_frames(4);
    set_status_frames(4, {5'b0, STAT_AIS}, 6);
    send_frames(4);
    set_status_frames(MON_SM, 8'h04, 6);
    set_status_frames(MON_SM, 8'hB0, 6);
    send_frames(4);

    // ODU4-AIS with PM as a sink, then with PM transparent
    gen.ais = 1'b1;
    send_frames(6);
    gen.set_normal();
    send_frames(4);
    set_mode(0, MODE_TRANSPARENT);
    gen.ais = 1'b1;
    send_frames(6);
    gen.set_normal();
    send_frames(4);
    set_status_frames(MON_PM, {5'b0, STAT_LCK}, 6);
    send_frames(4);
    set_mode(0, MODE_BOTH);

    // IAE and BIAE suppress counting
    run_iae();

    // Trail trace mismatch
    run_tim();

    // Zero persistence acts as one frame
    set_persist(0);
    set_status_frames(1, 8'h09, 1);
    send_frames(2);
    set_persist(3);

    // Defects hold through frames that are not monitored
    gen.status[2][3] = 1'b1;
    send_frames(5);
    gen.set_normal();
    align_now.oof = 1'b1;
    send_frames(4);
    align_now = '0;
    gen.status[2][3] = 1'b1;
    send_frames(3);
    gen.set_normal();
    send_frames(4);

    // Alignment flags
    align_now.oof = 1'b1;
    send_frames(2);
    align_now = '0;
    send_frames(2);
    align_now.lof = 1'b1;
    send_frames(4);
    align_now = '0;
    send_frames(3);
    align_now.lom = 1'b1;
    send_frames(3);
    align_now = '0;
    send_frames(3);

    // LOS and index slips
    run_los();
    send_frames(3);
    run_slips();
    run_errors(10);

    // Reset in mid-traffic
    reset_during_frame(250);
    send_frames(70);
    run_errors(10);
    idle(20);

    // SUMMARY
    if (model.words.size() != 0 || model.frames.size() != 0) begin
      fail($sformatf(
           "%0d words and %0d frames never came out", model.words.size(), model.frames.size()));
    end
    if (!seen_sm.tim || !seen_sm.bdi || !seen_sm.iae || !seen_sm.biae) fail("SM defect not seen");
    if (!seen_level[0].ais || !seen_level[0].bdi) fail("PM defect not seen");
    if (!seen_level[1].oci || !seen_level[1].iae || !seen_level[1].tim)
      fail("TCM1 defect not seen");
    if (!seen_level[4].ais || !seen_level[4].biae) fail("TCM4 defect not seen");
    if (!seen_level[5].lck || !seen_level[5].ltc) fail("TCM5 defect not seen");
    if (seen_level[1].bdi == 1'b0 || seen_level[2] != '0 || seen_level[5].tim)
      fail($sformatf(
           "defect reported on a non-sink or disabled level: %h %h %h",
           seen_level[1],
           seen_level[2],
           seen_level[5]
           ));
    if (los_checks == 0 || extra_back == 0) fail("LOS not exercised");

    $display("RESULT port %0d valid_percent %0d", PORT, valid_percent);
    $display("RESULT frames_checked %0d", frames_checked);
    $display("RESULT frames_monitored %0d", model.frames_monitored);
    $display("RESULT words_checked %0d", words_checked);
    $display("RESULT sf_words %0d", sf_words);
    $display("RESULT fec_fail_words %0d", fec_fail_words);
    $display("RESULT bip_errors_counted %0d", bip_total);
    $display("RESULT bei_counted %0d", bei_total);
    $display("RESULT line_state_back_updates %0d", extra_back);
    $display("RESULT cycles %0d", cycles);
    $display("RESULT errors %0d", errors);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
