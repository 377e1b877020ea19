// LINE ERRORS AIMED AT ONE CONTEXT ON ONE PORT
// The channel delay is set above two OTU4 frames, so a frame that the line
// monitor has just demapped is still in the channel queue. The injector uses
// the monitor's GMP positions to find the words of a context in that frame
// and flips bits of them in the queue, before the receive gearbox takes them.
// A flipped bit of the scrambled stream is the same bit after descrambling.
// An AMP sub-tributary is reached through the words of its carrier.
class am_tb_looh_injector;
  localparam int unsigned CHANNEL_DELAY = 1200;
  am_tb_env env;
  am_tb_looh_scoreboard scoreboard;
  int port;
  longint unsigned frames_seen;

  // BIP-8 ERRORS
  int bip_ctx;
  int bip_carrier;  // carrier of a sub-tributary target, -1 for a direct one
  bit [7:0] bip_mask;  // bit columns to flip in one LO frame
  int unsigned bip_frames_left;
  int bip_lo_frame;
  bit [7:0] bip_done;
  bit bip_closed;
  int unsigned bip_frames_hit;
  int unsigned bip_bits;
  int bip_first_lo_frame;
  int bip_last_lo_frame;

  // OVERHEAD BYTE REWRITE (FAS corruption is row 0 byte 0)
  int rewrite_ctx;
  int rewrite_row;
  int unsigned rewrite_byte;
  bit [7:0] rewrite_value;
  bit rewrite_xor;  // flip the bits of the value instead of writing it
  int unsigned rewrite_bytes;  // consecutive bytes from rewrite_byte
  int rewrite_left;  // LO frames still to rewrite, -1 for no limit
  int unsigned rewrite_words;
  longint unsigned rewrite_last_cycle;
  int rewrite_last_frame;  // LO frame of the last word rewritten

  // GIVING UP
  // A target that the injector cannot reach must fail the test instead of
  // holding it up, so a burst ends with an error once no word of the target
  // has been touched for a few of its LO frames.
  int unsigned missed_frames;
  int unsigned idle_frames;
  int unsigned patience_frames;
  int unsigned words_found;
  int unsigned identity_misses;
  bit gave_up;

  function new(am_tb_env env, am_tb_looh_scoreboard scoreboard, int port);
    this.env = env;
    this.scoreboard = scoreboard;
    this.port = port;
    frames_seen = 0;
    bip_ctx = -1;
    bip_carrier = -1;
    rewrite_ctx = -1;
    bip_frames_hit = 0;
    bip_bits = 0;
    rewrite_words = 0;
    rewrite_bytes = 1;
    bip_first_lo_frame = -1;
    bip_last_lo_frame = -1;
    clear_watch();
  endfunction

  function void clear_watch();
    missed_frames = 0;
    idle_frames = 0;
    patience_frames = 0;
    words_found = 0;
    identity_misses = 0;
    gave_up = 0;
  endfunction

  // ODU4 frames in which context c carries one LO frame at 80% of its
  // positions, or 0 where c is not a context of either bank. A sub-tributary
  // counts its nominal rate as its positions.
  function int unsigned lo_frame_span(int c);
    int unsigned positions;
    positions = 0;
    for (int bank = 0; bank < 2; bank++) begin
      if (env.tables.direct(bank, c) && env.tables.positions(bank, c) > positions) begin
        positions = env.tables.positions(bank, c);
      end
      if (env.tables.contexts[bank][c].enable && env.tables.contexts[bank][c].sub &&
          env.tables.contexts[bank][c].cm_nominal[31:16] > positions) begin
        positions = env.tables.contexts[bank][c].cm_nominal[31:16];
      end
    end
    if (positions == 0) return 0;
    return (ODU_WORDS * MF_FRAMES * 5 + 4 * positions - 1) / (4 * positions);
  endfunction

  function void watch(int c);
    int unsigned span;
    clear_watch();
    span = lo_frame_span(c);
    patience_frames = 3 * span + 16;
    if (span == 0) give_up(c, "it is not a direct context of either bank");
  endfunction

  function void give_up(int c, string reason);
    gave_up = 1;
    bip_frames_left = 0;
    rewrite_left = 0;
    scoreboard.error($sformatf(
                     "line %0d injector: ctx %0d not reached, %s (%0d data words located, %0d without its identity, %0d frames with none)",
                     port,
                     c,
                     reason,
                     words_found,
                     identity_misses,
                     missed_frames
                     ));
  endfunction

  // The burst in hand has ended, by its own count or by giving up
  function bit burst_done();
    return (bip_ctx < 0 || bip_frames_left == 0) && (rewrite_ctx < 0 || rewrite_left == 0);
  endfunction

  function void start_bip(int c, bit [7:0] mask, int unsigned lo_frames, int carrier = -1);
    bip_ctx = c;
    bip_carrier = carrier;
    bip_mask = mask;
    bip_frames_left = lo_frames;
    bip_lo_frame = -1;
    bip_done = 8'd0;
    bip_closed = 0;
    bip_frames_hit = 0;
    bip_bits = 0;
    bip_first_lo_frame = -1;
    bip_last_lo_frame = -1;
    watch(c);
  endfunction

  function void start_rewrite(int c, int row, int unsigned byte_index, bit [7:0] value,
                              int frames = -1, bit flip_bits = 0, int unsigned bytes = 1);
    rewrite_ctx = c;
    rewrite_row = row;
    rewrite_byte = byte_index;
    rewrite_bytes = bytes;
    rewrite_value = value;
    rewrite_xor = flip_bits;
    rewrite_left = frames;
    rewrite_words = 0;
    rewrite_last_frame = -1;
    watch(c);
  endfunction

  function bit rewrite_done();
    return rewrite_ctx < 0 || rewrite_left == 0;
  endfunction

  function void stop_rewrite();
    rewrite_ctx = -1;
  endfunction

  task run();
    forever begin
      @(posedge env.ctl_vif.clk);
      if (env.monitor[port].frames != frames_seen) begin
        frames_seen = env.monitor[port].frames;
        frame_done();
      end
    end
  endtask

  // Queue index of the word that holds window bit position of aligned beat
  // (beat, bit from the MSB) of the frame just processed
  function int locate(int unsigned beat, int unsigned bit_index, output int unsigned word_bit);
    am_tb_line_monitor m;
    int unsigned position;
    int back;
    int latest;
    m = env.monitor[port];
    latest = env.channel[port].words.size() - 1;
    back = int'(m.beat) - 1 + int'(OTU_BEATS) - int'(beat);
    position = m.offset + bit_index;
    if (position < WORD_BITS) begin
      word_bit = WORD_BITS - 1 - position;
      return latest - back - 1;
    end
    word_bit = WORD_BITS - 1 - (position - WORD_BITS);
    return latest - back;
  endfunction

  // Byte g of the frame just processed, descrambled
  function bit [7:0] read_byte(int unsigned g);
    bit [7:0] value;
    for (int i = 0; i < 8; i++) begin
      int index;
      int unsigned word_bit;
      index = locate(g / WORD_BYTES, 8 * (g % WORD_BYTES) + i, word_bit);
      if (index < 0) return 8'h00;
      value[7-i] = env.channel[port].words[index][word_bit];
    end
    return value ^ am_tb_line_code::keystream[g];
  endfunction

  function bit flip(int unsigned g, int unsigned bit_in_byte);
    int index;
    int unsigned word_bit;
    index = locate(g / WORD_BYTES, 8 * (g % WORD_BYTES) + 7 - bit_in_byte, word_bit);
    if (index < 0) return 0;
    env.channel[port].words[index][word_bit] ^= 1'b1;
    return 1;
  endfunction

  function void note_error(int c, int unsigned seq, int unsigned byte_in_word,
                           int unsigned bit_in_byte);
    logic [WORD_BITS-1:0] mask;
    mask = '0;
    if (scoreboard.line_errors.exists(c) && scoreboard.line_errors[c].exists(seq)) begin
      mask = scoreboard.line_errors[c][seq];
    end
    mask[WORD_BITS-1-8*byte_in_word-(7-bit_in_byte)] ^= 1'b1;
    scoreboard.line_errors[c][seq] = mask;
    scoreboard.line_error_frames[c][seq/ODU_WORDS] = 1;
  endfunction

  // Payload words of context c that carried data in the frame just processed
  function void data_words(int c, ref int unsigned words[$]);
    am_tb_line_monitor m;
    am_tb_tables tables;
    int unsigned count;
    int unsigned total;
    longint position;
    int unsigned slots_of_c[$];
    m = env.monitor[port];
    tables = env.tables;
    words.delete();
    if (!m.locked || !m.mf_started || !m.bank_valid || !m.cm_force_valid[c]) return;
    if (!tables.direct(m.bank, c)) return;
    for (int unsigned w = 0; w < PAYLOAD_WORDS; w++) begin
      am_slot_entry_t entry;
      entry = tables.slot[m.bank][(PAYLOAD_WORDS*m.last_mf_index+w)%SLOTS];
      if (entry.valid && int'(entry.ctx) == c) slots_of_c.push_back(w);
    end
    count = slots_of_c.size();
    total = tables.positions(m.bank, c);
    position = longint'(m.position[c]) - longint'(count);
    foreach (slots_of_c[i]) begin
      position++;
      if ((position * m.cm_force[c]) % total < m.cm_force[c]) words.push_back(slots_of_c[i]);
    end
  endfunction

  // Identity of payload word w: returns the LO sequence number, or -1
  function longint word_seq(int c, int unsigned w);
    bit [7:0] id[8];
    for (int k = 0; k < 8; k++) begin
      id[k] = read_byte(am_tb_line_monitor::payload_index[w*WORD_BYTES+LANE_BITS/8+k]);
    end
    if (id[0] != 8'(8'h80 | c)) return -1;
    return longint'({id[1], id[2], id[3], id[4]});
  endfunction

  function void frame_done();
    int unsigned words[$];
    int unsigned bits_before;
    int unsigned rewrites_before;
    int c;
    c = -1;
    bits_before = bip_bits;
    rewrites_before = rewrite_words;
    if (bip_ctx >= 0 && bip_frames_left > 0) begin
      c = bip_ctx;
      data_words((bip_carrier >= 0) ? bip_carrier : bip_ctx, words);
      if (words.size() == 0) missed_frames++;
      words_found += words.size();
      foreach (words[i]) begin
        if (bip_carrier >= 0) inject_sub_bip(words[i]);
        else inject_bip(words[i]);
      end
    end
    if (rewrite_ctx >= 0 && rewrite_left != 0) begin
      c = rewrite_ctx;
      data_words(rewrite_ctx, words);
      if (words.size() == 0) missed_frames++;
      words_found += words.size();
      foreach (words[i]) rewrite(words[i]);
    end

    // PROGRESS
    if (c < 0 || bip_bits != bits_before || rewrite_words != rewrites_before) begin
      idle_frames = 0;
      return;
    end
    idle_frames++;
    if (idle_frames >= patience_frames) begin
      give_up(c, $sformatf("nothing injected in %0d frames", idle_frames));
    end
  endfunction

  function void inject_bip(int unsigned w);
    longint seq;
    seq = word_seq(bip_ctx, w);
    if (seq < 0) identity_misses++;
    if (seq >= 0) inject_lane(seq, w, 3, 3);
  endfunction

  // A sub-tributary word lies in its carrier's payload at any lane offset,
  // so each lane of a carrier word is matched against the four lanes that the
  // target could have put there. Only its lane 3 is hit, as for a direct
  // context, because the scoreboard names a word by its lane 1.
  function void inject_sub_bip(int unsigned w);
    for (int lane = 0; lane < LANES; lane++) begin
      longint seq;
      if (lane_seq(bip_ctx, w, lane, seq) == 3) inject_lane(seq, w, lane, 3);
    end
  endfunction

  // Lane of context c's word that the given lane of payload word w holds, or
  // -1. The identity byte is read first, since most lanes are not c's.
  function int lane_seq(int c, int unsigned w, int unsigned lane, output longint seq);
    bit [7:0] id[8];
    bit [23:0] tag;
    int unsigned first;
    seq = -1;
    first = w * WORD_BYTES + lane * LANE_BITS / 8;
    id[0] = read_byte(am_tb_line_monitor::payload_index[first]);
    if (id[0] != 8'(8'h80 | c)) return -1;
    for (int k = 1; k < 8; k++) id[k] = read_byte(am_tb_line_monitor::payload_index[first+k]);
    seq = longint'({id[1], id[2], id[3], id[4]});
    tag = {id[5], id[6], id[7]};
    for (int k = 0; k < LANES; k++) begin
      if (scoreboard.streams[c].hash(int'(seq), k) == tag) return k;
    end
    seq = -1;
    return -1;
  endfunction

  // Lane odu_lane of payload word w holds lane ctx_lane of the target's word
  // seq. One bit column of the mask per word, all in one LO frame, so the
  // BIP-8 errors of a frame are the bits injected into it. A frame is begun
  // only in its first rows, to leave room for every bit of the mask.
  function void inject_lane(longint seq, int unsigned w, int unsigned odu_lane,
                            int unsigned ctx_lane);
    int lo_frame;
    int unsigned lo_word;
    if (bip_frames_left == 0) return;
    lo_frame = int'(seq / ODU_WORDS);
    lo_word  = seq % ODU_WORDS;
    if (am_tb_lo_stream::overhead_row(lo_word) >= 0) return;
    if (lo_frame != bip_lo_frame) begin
      if (bip_lo_frame >= 0 && !bip_closed && bip_done != 0) begin
        bip_closed = 1;
        bip_frames_left--;
      end
      if (lo_word >= ODU_ROW_WORD[1]) return;
      bip_lo_frame = lo_frame;
      bip_done = 8'd0;
      bip_closed = 0;
    end
    for (int b = 0; b < 8; b++) begin
      int unsigned byte_in_word;
      if (!bip_mask[b] || bip_done[b]) continue;
      byte_in_word = odu_lane * LANE_BITS / 8 + b;
      if (!flip(am_tb_line_monitor::payload_index[w*WORD_BYTES+byte_in_word], b)) return;
      note_error(bip_ctx, int'(seq), ctx_lane * LANE_BITS / 8 + b, b);
      bip_done[b] = 1;
      bip_bits++;
      break;
    end
    if (bip_done == bip_mask && !bip_closed) begin
      bip_closed = 1;
      bip_frames_hit++;
      bip_frames_left--;
      if (bip_first_lo_frame < 0) bip_first_lo_frame = lo_frame;
      bip_last_lo_frame = lo_frame;
    end
  endfunction

  function void rewrite(int unsigned w);
    longint seq;
    int unsigned lo_word;
    int unsigned byte_in_word;
    bit [7:0] value;
    seq = word_seq(rewrite_ctx, w);
    if (seq < 0) identity_misses++;
    if (seq < 0) return;
    lo_word = seq % ODU_WORDS;
    if (lo_word != ODU_ROW_WORD[rewrite_row]) return;
    byte_in_word = ROW_LANE[rewrite_row] * LANE_BITS / 8 + rewrite_byte;
    if (rewrite_left == 0) return;
    for (int k = 0; k < rewrite_bytes; k++) begin
      value = read_byte(am_tb_line_monitor::payload_index[w*WORD_BYTES+byte_in_word+k]);
      for (int b = 0; b < 8; b++) begin
        if (rewrite_xor ? !rewrite_value[b] : value[b] == rewrite_value[b]) continue;
        void'(flip(am_tb_line_monitor::payload_index[w*WORD_BYTES+byte_in_word+k], b));
        note_error(rewrite_ctx, int'(seq), byte_in_word + k, b);
      end
    end
    rewrite_words++;
    rewrite_last_cycle = env.cycle_count;
    rewrite_last_frame = int'(seq / ODU_WORDS);
    if (rewrite_left > 0) rewrite_left--;
  endfunction
endclass
