// FAR-END TRANSMITTER
// The line side of a second chip as this chip's receivers see it. It sends
// one ODU4 on both lines, maps every direct context of its own table bank by
// GMP, and announces and takes table switches as the transmitter does. The Cm
// of each context comes from a phase accumulator of its client's true rate
// against the line beat clock, so the words on the line follow the client's
// rate to within one word and no loop of either chip shapes them.
class am_tb_far_end;
  localparam int unsigned MF_BEATS = MF_FRAMES * OTU_BEATS;
  localparam int unsigned LAG_FRAMES = 4;  // frames one line may fall behind the other

  am_tb_tables tables;
  am_tb_client clients[CONTEXTS];
  real beats_per_cycle;

  // BANKS
  bit bank;  // in force for this multiframe
  bit next_bank;  // announced in this multiframe
  bit switch_requested;

  // GMP
  real phase[CONTEXTS];  // words owed to a context, below one after each Cm
  real words_due[CONTEXTS];
  longint unsigned words_committed[CONTEXTS];
  int cm_force[CONTEXTS];
  int cm_next[CONTEXTS];
  int position[CONTEXTS];

  // FRAME
  int unsigned mfas;
  int unsigned mf_index;
  bit [7:0] frame[];
  bit [7:0] last_bip;

  // BEATS OF BOTH LINES
  logic [WORD_BITS-1:0] beats[$];
  longint unsigned first_beat;  // line beat number of beats[0]
  longint unsigned next_beat_of[PORTS];
  longint unsigned built_beats;
  longint unsigned flip_beat;  // first beat of the latest multiframe that flipped the bank
  longint unsigned flip_cycle[PORTS];  // cycle at which each line sent it

  // FIGURES
  longint unsigned frames;
  longint unsigned multiframes;
  int unsigned switches;
  int unsigned refused_writes;
  int unsigned skipped_frames[PORTS];
  int unsigned cm_clamps[CONTEXTS];
  int cm_min[CONTEXTS];
  int cm_max[CONTEXTS];
  real cm_error_max[CONTEXTS];  // largest |words committed - words due|
  longint unsigned words_sent[CONTEXTS];

  function new(real beats_per_cycle);
    this.beats_per_cycle = beats_per_cycle;
    tables = new();
    bank = 0;
    next_bank = 0;
    switch_requested = 0;
    mfas = $urandom_range(255);
    mf_index = 0;
    last_bip = 8'd0;
    frame = new[OTU_FRAME_BYTES];
    first_beat = 0;
    built_beats = 0;
    flip_beat = 0;
    frames = 0;
    multiframes = 0;
    switches = 0;
    refused_writes = 0;
    foreach (next_beat_of[p]) begin
      next_beat_of[p] = 0;
      flip_cycle[p] = 0;
      skipped_frames[p] = 0;
    end
    foreach (clients[c]) begin
      clients[c] = null;
      phase[c] = 0.0;
      words_due[c] = 0.0;
      words_committed[c] = 0;
      cm_force[c] = 0;
      cm_next[c] = 0;
      position[c] = 0;
      cm_clamps[c] = 0;
      cm_min[c] = 1 << 30;
      cm_max[c] = -1;
      cm_error_max[c] = 0.0;
      words_sent[c] = 0;
    end
    am_tb_rs::build();
    am_tb_line_code::build();
    am_tb_line_monitor::build_payload_index();
  endfunction

  // MANAGEMENT
  // The bank in force and a bank with a switch pending are refused, as the
  // register block refuses them.
  function bit writable(bit target);
    return target != bank && !switch_pending();
  endfunction

  function void write_direct(bit target, int c, am_odu_kind_e kind, int slots[$],
                             bit [31:0] nominal);
    if (!writable(target)) begin
      refused_writes++;
      $display("ERROR %0t: far end refuses a write of ctx %0d to bank %0d (bank %0d in force%s)",
               $time, c, target, bank, switch_pending() ? ", switch pending" : "");
      return;
    end
    tables.add_direct(target, c, kind, slots, nominal);
  endfunction

  // The idle bank takes the live table, once both ends run the new one
  function void copy_live();
    if (!writable(!bank)) begin
      refused_writes++;
      $display("ERROR %0t: far end refuses the copy into bank %0d", $time, !bank);
      return;
    end
    for (int s = 0; s < SLOTS; s++) tables.slot[!bank][s] = tables.slot[bank][s];
    for (int c = 0; c < CONTEXTS; c++) tables.contexts[!bank][c] = tables.contexts[bank][c];
  endfunction

  // The announcement starts at the next multiframe and runs through it
  function void request_switch();
    switch_requested = 1;
  endfunction

  function bit switch_pending();
    return switch_requested || next_bank != bank;
  endfunction

  function real words_per_multiframe(int c);
    return clients[c].words_per_cycle * real'(MF_BEATS) / beats_per_cycle;
  endfunction

  // Cm for the next multiframe, from the context's accumulator. Only the
  // whole words owed are sent, and the fraction waits for the next multiframe.
  function int take_cm(int c, bit target);
    int limit;
    int cm;
    real error;
    if (clients[c] == null) return 0;
    limit = int'(tables.positions(target, c));
    phase[c] += words_per_multiframe(c);
    words_due[c] += words_per_multiframe(c);
    cm = int'($floor(phase[c]));
    if (cm > limit) begin
      cm = limit;
      cm_clamps[c]++;
    end
    phase[c] -= real'(cm);
    words_committed[c] += longint'(cm);
    error = real'(words_committed[c]) - words_due[c];
    if (error < 0.0) error = -error;
    if (error > cm_error_max[c]) cm_error_max[c] = error;
    if (cm < cm_min[c]) cm_min[c] = cm;
    if (cm > cm_max[c]) cm_max[c] = cm;
    return cm;
  endfunction

  function void put_payload_word(int unsigned w, logic [WORD_BITS-1:0] data);
    for (int k = 0; k < WORD_BYTES; k++) begin
      frame[am_tb_line_monitor::payload_index[w*WORD_BYTES+k]] = data[WORD_BITS-1-8*k-:8];
    end
  endfunction

  function void build_frame();
    bit [7:0] bip;
    logic [WORD_BITS-1:0] data;
    foreach (frame[b]) frame[b] = 8'd0;

    // MULTIFRAME BOUNDARY
    // The bank announced in the last multiframe takes force, and the Cm sent
    // there governs this one
    if (mf_index == 0) begin
      if (next_bank != bank) begin
        bank = next_bank;
        switches++;
        flip_beat = built_beats;
        foreach (flip_cycle[p]) flip_cycle[p] = 0;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        cm_force[c] = tables.direct(bank, c) ? cm_next[c] : 0;
        position[c] = 0;
      end
      if (switch_requested) begin
        next_bank = !bank;
        switch_requested = 0;
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        cm_next[c] = tables.direct(next_bank, c) ? take_cm(c, next_bank) : 0;
      end
      multiframes++;
    end

    // PAYLOAD
    for (int w = 0; w < PAYLOAD_WORDS; w++) begin
      am_slot_entry_t entry;
      int c;
      entry = tables.slot[bank][(PAYLOAD_WORDS*mf_index+w)%SLOTS];
      if (!entry.valid || int'(entry.ctx) >= CONTEXTS) continue;
      c = int'(entry.ctx);
      if (!tables.direct(bank, c) || clients[c] == null) continue;
      position[c]++;
      if ((longint'(position[c]) * cm_force[c]) % tables.positions(bank, c) < cm_force[c]) begin
        put_payload_word(w, clients[c].stream.generate_next());
        words_sent[c]++;
      end
    end

    // JC OF THE NEXT MULTIFRAME, PLACED BY THE ANNOUNCED BANK
    for (int c = 0; c < CONTEXTS; c++) begin
      if (tables.direct(next_bank, c) && int'(tables.contexts[next_bank][c].first_slot) == mf_index)
      begin
        frame[OH_OPU] = 8'(cm_next[c] >> 8);
        frame[OTU_COLS+OH_OPU] = 8'(cm_next[c]);
        frame[2*OTU_COLS+OH_OPU] = am_tb_line_code::jc_crc(16'(cm_next[c]));
      end
    end

    // OVERHEAD
    // SM and the TCM levels are clean and empty, and PM is in use
    frame[0] = FAS_PATTERN[23:16];
    frame[1] = FAS_PATTERN[15:8];
    frame[2] = FAS_PATTERN[7:0];
    frame[OH_MFAS] = 8'(mfas);
    frame[OH_SM_BIP] = last_bip;
    frame[2*OTU_COLS] = last_bip;
    frame[3*OTU_COLS] = 8'h01;
    frame[3*OTU_COLS+OH_OPU] = {next_bank, 7'(mf_index)};
    bip = 8'd0;
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 7; col < ODU_COLS; col++) bip ^= frame[OTU_COLS*r+col];
    end
    last_bip = bip;

    // FEC AND SCRAMBLER
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < FEC_CODEWORDS; c++) am_tb_rs::encode(frame, OTU_COLS * r + c, FEC_CODEWORDS);
    end
    for (int b = 3; b < OTU_FRAME_BYTES; b++) frame[b] ^= am_tb_line_code::keystream[b];

    // BEATS
    for (int i = 0; i < OTU_BEATS; i++) begin
      for (int k = 0; k < WORD_BYTES; k++) data[WORD_BITS-1-8*k-:8] = frame[i*WORD_BYTES+k];
      beats.push_back(data);
    end
    built_beats += OTU_BEATS;
    frames++;
    mfas = (mfas + 1) % 256;
    mf_index = (mf_index + 1) % MF_FRAMES;
  endfunction

  // Next beat of one line. Frames are built once for both lines and kept
  // until both have sent them. A line that falls more than LAG_FRAMES behind
  // skips to the oldest frame kept, as a transmitter that recenters.
  function logic [WORD_BITS-1:0] next_beat(int port, longint unsigned now);
    logic [WORD_BITS-1:0] data;
    longint unsigned lowest;
    while (next_beat_of[port] >= first_beat + beats.size()) build_frame();
    while (beats.size() > (LAG_FRAMES + 1) * OTU_BEATS) begin
      repeat (OTU_BEATS) void'(beats.pop_front());
      first_beat += OTU_BEATS;
    end
    if (next_beat_of[port] < first_beat) begin
      next_beat_of[port] = first_beat;
      skipped_frames[port]++;
    end
    data = beats[next_beat_of[port]-first_beat];
    if (switches != 0 && next_beat_of[port] == flip_beat) flip_cycle[port] = now;
    next_beat_of[port]++;

    // Frames that both lines have sent
    lowest = next_beat_of[0];
    foreach (next_beat_of[p]) if (next_beat_of[p] < lowest) lowest = next_beat_of[p];
    while (first_beat + OTU_BEATS <= lowest) begin
      repeat (OTU_BEATS) void'(beats.pop_front());
      first_beat += OTU_BEATS;
    end
    return data;
  endfunction

  function void report(string name);
    $display("RESULT %s_frames %0d multiframes %0d switches %0d refused_writes %0d", name, frames,
             multiframes, switches, refused_writes);
    foreach (skipped_frames[p]) begin
      if (skipped_frames[p] != 0) $display("RESULT %s_line%0d_skipped_frames %0d", name, p,
                                           skipped_frames[p]);
    end
    foreach (clients[c]) begin
      if (clients[c] == null || cm_max[c] < 0) continue;
      $display(
          "RESULT %s_ctx%0d words_sent %0d cm_min %0d cm_max %0d cm_clamps %0d cm_error_max %0.3f",
          name, c, words_sent[c], cm_min[c], cm_max[c], cm_clamps[c], cm_error_max[c]);
    end
  endfunction
endclass

// LINE FROM THE FAR END
// The design's own transmitted beat is dropped and only its timing kept, so
// the far end runs at the transmit beat clock of the port. A line monitor
// sees the far end's beats before the channel.
class am_tb_far_end_channel extends am_tb_channel;
  am_tb_far_end far_end;
  int port;
  am_tb_line_monitor line_view;

  function new(int unsigned delay, am_tb_far_end far_end, int port, am_tb_line_monitor line_view);
    super.new(delay);
    this.far_end = far_end;
    this.port = port;
    this.line_view = line_view;
  endfunction

  virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
    logic [WORD_BITS-1:0] beat;
    beat = far_end.next_beat(port, now);
    if (line_view != null) line_view.push(beat);
    super.push(beat, now);
  endfunction
endclass
