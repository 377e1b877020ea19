`timescale 1ps / 1ps

module tb_selftest;
  import am_pkg::*;
  import am_tb_pkg::*;

  localparam int unsigned RS_VECTORS = 8;

  logic clk = 1'b0;
  always #1111 clk = ~clk;

  am_tb_tables tables;
  am_tb_scoreboard scoreboard;
  am_tb_framer framer;
  am_tb_tx_gearbox tx_gearbox;
  am_tb_channel channel;
  am_tb_rx_gearbox rx_gearbox;
  am_tb_line_monitor monitor[PORTS];
  longint unsigned cycle_count = 0;
  bit running = 0;
  int unsigned failures = 0;

  function automatic void fail(string message);
    failures++;
    $display("ERROR %0t: %s", $time, message);
  endfunction

  // LINE LOOP
  always @(posedge clk) begin
    logic [WORD_BITS-1:0] data;
    cycle_count++;
    if (cycle_count > 1_500_000) $fatal(1, "watchdog: no end after %0d cycles", cycle_count);
    if (running) begin
      if (tx_gearbox.next_ready()) begin
        data = framer.next_beat();
        monitor[0].push(data);
        channel.push(data, cycle_count);
      end
      if (rx_gearbox.step(channel, cycle_count, LINE_RATE, data)) monitor[1].push(data);
    end
  end

  // RS ENCODER AGAINST REEDSOLO
  task automatic check_rs_vectors();
    bit [7:0] file_bytes[RS_VECTORS*RS_N];
    bit [7:0] codeword[];
    int unsigned mismatches;
    codeword = new[RS_N];
    $readmemh("rs_vectors.hex", file_bytes);
    mismatches = 0;
    for (int v = 0; v < RS_VECTORS; v++) begin
      for (int k = 0; k < RS_N; k++) codeword[k] = file_bytes[v*RS_N+k];
      if (!am_tb_rs::syndromes_zero(codeword, 0, 1))
        fail($sformatf("reedsolo vector %0d: syndromes", v));
      for (int k = RS_K; k < RS_N; k++) codeword[k] = 8'd0;
      am_tb_rs::encode(codeword, 0, 1);
      for (int k = RS_K; k < RS_N; k++) if (codeword[k] != file_bytes[v*RS_N+k]) mismatches++;
    end
    if (mismatches != 0) fail($sformatf("%0d parity bytes differ from reedsolo", mismatches));
    $display("RESULT rs_vectors_checked %0d", RS_VECTORS);
  endtask

  task automatic wait_frames(int unsigned count);
    repeat (int'(count * OTU_BEATS / LINE_RATE)) @(posedge clk);
  endtask

  function automatic void pick_slots(ref bit used[SLOTS], input int count, ref int slots[$]);
    int s;
    slots.delete();
    while (slots.size() < count) begin
      s = $urandom_range(SLOTS - 1, 2);
      if (!used[s]) begin
        used[s] = 1;
        slots.push_back(s);
      end
    end
  endfunction

  initial begin
    bit used[SLOTS];
    int slots[$];
    int unsigned contexts[3];
    am_odu_kind_e kinds[3];
    longint unsigned bad_before;
    longint unsigned bip_before;
    int unsigned injected;

    am_tb_rs::build();
    am_tb_line_code::build();
    check_rs_vectors();

    // TABLES AND STREAMS
    tables = new();
    scoreboard = new();
    framer = new(tables);
    foreach (used[s]) used[s] = 0;
    for (int s = 0; s < 2; s++) used[s] = 1;
    contexts = '{3, 41, 77};
    kinds = '{ODU0, ODU1, ODU2};
    for (int i = 0; i < 3; i++) begin
      am_tb_lo_stream stream;
      pick_slots(used, (i == 0) ? 1 : (i == 1) ? 2 : 8, slots);
      tables.add_direct(0, contexts[i], kinds[i], slots, am_tb_line_code::cm_nominal(kinds[i]));
      stream = new(contexts[i]);
      framer.streams[contexts[i]] = stream;
      scoreboard.add_stream(stream, 1);
    end

    // LINE
    tx_gearbox = new(LINE_RATE);
    channel = new($urandom_range(60, 20));
    rx_gearbox = new($urandom_range(WORD_BITS - 1));
    $display("RESULT rx_start_offset %0d", rx_gearbox.offset);
    for (int p = 0; p < PORTS; p++) monitor[p] = new(p, tables, scoreboard);
    running = 1;

    // CLEAN LINE
    wait_frames(200);
    for (int p = 0; p < PORTS; p++) begin
      if (monitor[p].resyncs != 0 || monitor[p].fec_bad_codewords != 0 ||
          monitor[p].sm_bip_errors != 0 || monitor[p].pm_bip_errors != 0 ||
          monitor[p].jc_crc_errors != 0 || monitor[p].mfas_errors != 0) begin
        fail($sformatf("monitor %0d reports errors on a clean line", p));
      end
      foreach (contexts[i]) begin
        if (scoreboard.words[p][contexts[i]] == 0)
          fail($sformatf("no words of ctx %0d on %0d", contexts[i], p));
      end
    end

    // BIT SLIP
    rx_gearbox.slip(3);
    wait_frames(4);
    scoreboard.resync_sink(1);
    wait_frames(90);
    if (monitor[1].resyncs != 1) fail($sformatf("slip gave %0d resyncs", monitor[1].resyncs));

    // SINGLE BIT ERRORS, ONE PER TWO ROWS
    monitor[1].demap_enable = 0;
    bad_before = monitor[1].fec_bad_codewords;
    bip_before = monitor[1].sm_bip_errors;
    injected = 0;
    for (int i = 0; i < 24; i++) begin
      channel.bit_errors_pending = 1;
      injected++;
      repeat (300) @(posedge clk);
    end
    wait_frames(3);
    if (monitor[1].fec_bad_codewords - bad_before != injected) begin
      fail($sformatf(
           "%0d bad codewords for %0d single-bit errors",
           monitor[1].fec_bad_codewords - bad_before,
           injected
           ));
    end
    if (monitor[1].sm_bip_errors - bip_before > injected ||
        monitor[1].sm_bip_errors == bip_before) begin
      fail(
          $sformatf(
          "%0d BIP-8 mismatches for %0d bit errors", monitor[1].sm_bip_errors - bip_before, injected
          ));
    end
    $display("RESULT injected_bit_errors %0d", injected);
    $display("RESULT codewords_flagged %0d", monitor[1].fec_bad_codewords - bad_before);
    $display("RESULT bip_mismatches %0d", monitor[1].sm_bip_errors - bip_before);
    scoreboard.resync_sink(1);
    monitor[1].demap_enable = 1;

    // CLEAN AGAIN
    bad_before = monitor[1].fec_bad_codewords;
    wait_frames(170);
    if (monitor[1].fec_bad_codewords != bad_before) fail("codeword errors after the error window");
    if (monitor[0].fec_bad_codewords != 0 || monitor[0].sm_bip_errors != 0)
      fail("transmit side errors");

    // RESULTS
    monitor[0].report("tx");
    monitor[1].report("rx");
    foreach (contexts[i]) begin
      for (int p = 0; p < PORTS; p++) begin
        $display("RESULT ctx%0d_sink%0d_words %0d cm_min %0d cm_max %0d", contexts[i], p,
                 scoreboard.words[p][contexts[i]], scoreboard.cm_min[p][contexts[i]],
                 scoreboard.cm_max[p][contexts[i]]);
      end
    end
    $display("RESULT scoreboard_errors %0d", scoreboard.errors);
    if (failures == 0 && scoreboard.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
