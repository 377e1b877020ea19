// AMP CARRIER GEOMETRY
class am_tb_amp_geometry;
  localparam int unsigned LO_LOSS_MISSES = 5;

  static function int unsigned slots_of(am_odu_kind_e carrier);
    return (carrier == ODU3) ? 16 : 4;
  endfunction

  static function int unsigned fixed_stuff(am_odu_kind_e client, am_odu_kind_e carrier);
    if (carrier == ODU2) return 0;
    return (client == ODU2) ? 3 : 2;
  endfunction

  // Fill that justification steers to, half the page share
  static function int unsigned target(am_odu_kind_e client, am_odu_kind_e carrier);
    if (carrier == ODU2) return 20;
    return (client == ODU2) ? 76 : 18;
  endfunction

  static function int unsigned positions(am_odu_kind_e client);
    return (client == ODU2) ? 4 * PAYLOAD_WORDS : PAYLOAD_WORDS;
  endfunction

  // Data words of one carrier multiframe under JC 00
  static function int unsigned nominal_words(am_odu_kind_e client, am_odu_kind_e carrier);
    return positions(client) - fixed_stuff(client, carrier) - 1;
  endfunction

  // Client words that fall due in one carrier multiframe
  static function real needed_words(am_odu_kind_e client, am_odu_kind_e carrier, real ppm);
    real carrier_words;
    carrier_words = real'(slots_of(carrier) * ODU_WORDS);
    return carrier_words * real'(am_tb_line_code::cm_nominal(client)) /
        real'(am_tb_line_code::cm_nominal(carrier)) * (1.0 + ppm * 1.0e-6);
  endfunction

  // Most words that a sub-tributary of n carrier slots takes from a run of
  // consecutive payload words, because slot (477f + w) mod S repeats every S words
  static function int unsigned run_share(int unsigned slot_count, am_odu_kind_e carrier,
                                         int unsigned run_words);
    int unsigned total;
    int unsigned extra;
    total = slots_of(carrier);
    extra = run_words % total;
    return slot_count * (run_words / total) + ((slot_count < extra) ? slot_count : extra);
  endfunction

  // Words of a fault up to the failure that the demux declares. AIS, OCI or
  // LCK covers whole carrier frames and shows at row 4, after payload words 0
  // to 357 of its first frame. A line fault that breaks the frame can start at
  // any word and is declared at the fifth missing carrier FAS, within 5 x 477.
  static function int unsigned fault_limit(int unsigned slot_count, am_odu_kind_e carrier,
                                           bit frame_lost);
    if (frame_lost) return run_share(slot_count, carrier, LO_LOSS_MISSES * PAYLOAD_WORDS);
    return run_share(slot_count, carrier, ODU_ROW_WORD[3]);
  endfunction

  // Sub-tributary entry; it has no ODU4 slot
  static function void add_sub(am_tb_tables tables, bit bank, int c, am_odu_kind_e kind,
                               int parent, int carrier_slots[$]);
    am_ctx_cfg_t entry;
    int lowest;
    lowest = CARRIER_SLOTS_MAX;
    entry = '0;
    foreach (carrier_slots[i]) begin
      if (carrier_slots[i] < lowest) lowest = carrier_slots[i];
      entry.carrier_slots[carrier_slots[i]] = 1'b1;
    end
    entry.enable = 1'b1;
    entry.kind = kind;
    entry.sub = 1'b1;
    entry.parent = CTX_W'(parent);
    entry.slot_count = SLOT_W'(carrier_slots.size());
    entry.first_slot = SLOT_W'(lowest);
    entry.cm_nominal = am_tb_line_code::cm_nominal(kind);
    tables.contexts[bank][c] = entry;
  endfunction
endclass

// TRANSMIT JUSTIFICATION MODEL
// The mapper decides the JC from the fill, which the bench knows as the words
// the client had written minus the words already taken, the next sequence
// number due on the line. Words read and sent as AIS while a new
// sub-tributary waits for a frame start count as taken. The line shows
// the frame some time after the decision, so the fill is known as a range over
// the last DECISION_LEAD cycles, and the JC must be one the rule allows for
// some fill in that range.
class am_tb_amp_jc_model;
  localparam int unsigned SAMPLE_CYCLES = 16;
  localparam int unsigned HISTORY = 8192;
  localparam int unsigned DECISION_LEAD = 800;
  localparam int unsigned READ_AHEAD = 3;
  am_tb_env env;
  int unsigned history[CONTEXTS][HISTORY];
  longint unsigned samples;
  longint unsigned first_sample_cycle;
  bit checking[CONTEXTS];
  int unsigned target[CONTEXTS];
  longint unsigned checked[CONTEXTS];
  longint unsigned mismatches[CONTEXTS];
  longint unsigned njo[CONTEXTS];
  longint unsigned pjo[CONTEXTS];
  longint unsigned nominal[CONTEXTS];
  int fill_low[CONTEXTS];
  int fill_high[CONTEXTS];

  function new(am_tb_env env);
    this.env = env;
    samples = 0;
    first_sample_cycle = 0;
    foreach (checking[c]) begin
      checking[c] = 0;
      target[c] = 0;
      clear(c);
    end
  endfunction

  function void clear(int c);
    checked[c] = 0;
    mismatches[c] = 0;
    njo[c] = 0;
    pjo[c] = 0;
    nominal[c] = 0;
    fill_low[c] = 1 << 30;
    fill_high[c] = -(1 << 30);
  endfunction

  task run();
    first_sample_cycle = env.cycle_count;
    forever begin
      repeat (SAMPLE_CYCLES) @(posedge env.ctl_vif.clk);
      for (int c = 0; c < CONTEXTS; c++) history[c][samples%HISTORY] = env.ingress.accepted[c];
      samples++;
    end
  endtask

  // Words accepted by the given cycle, read from the newest sample before it
  function int accepted_at(int c, longint signed cycle);
    longint signed index;
    index = (cycle - longint'(first_sample_cycle)) / SAMPLE_CYCLES - 1;
    if (index < 0) return 0;
    if (index >= longint'(samples)) index = samples - 1;
    if (samples > HISTORY && index < longint'(samples - HISTORY)) index = samples - HISTORY;
    return int'(history[c][index%HISTORY]);
  endfunction

  function void observe(int c, bit [1:0] jc, longint signed tx_cycle, int unsigned taken);
    int low;
    int high;
    int unsigned t;
    bit allowed;
    if (!checking[c]) return;
    t = target[c];
    high = accepted_at(c, tx_cycle) - int'(taken) + READ_AHEAD;
    low = accepted_at(c, tx_cycle - DECISION_LEAD) - int'(taken) - READ_AHEAD;
    if (low < fill_low[c]) fill_low[c] = low;
    if (high > fill_high[c]) fill_high[c] = high;
    case (jc)
      2'b01: begin
        njo[c]++;
        allowed = high >= int'(t) + 2;
      end
      2'b11: begin
        pjo[c]++;
        allowed = low <= int'(t) - 2;
      end
      default: begin
        nominal[c]++;
        allowed = low <= int'(t) + 1 && high >= int'(t) - 1;
      end
    endcase
    checked[c]++;
    if (!allowed) begin
      mismatches[c]++;
      env.scoreboard.error($sformatf(
                           "ctx %0d: JC %02b sent with the fill between %0d and %0d (target %0d)",
                           c,
                           jc,
                           low,
                           high,
                           t
                           ));
    end
  endfunction
endclass

// AMP DEMUX OF ONE CARRIER ON ONE LINE
// Takes the carrier's words as the line monitor demaps them, delineates the
// carrier frame by its FAS, follows the carrier multiframe, bank and JC sent in
// band, and hands every sub-tributary data word to the scoreboard. A frame is
// taken only once the FAS of the next frame is seen, so a slip never feeds
// shifted words downstream. Each word keeps the ODU4 bank of the line
// multiframe that carried it, because a sub-tributary of the carrier's bank
// that is not carried unchanged into that ODU4 bank is leaving, and its
// positions then carry no data. One that is not carried unchanged restarts
// when the carrier takes the new bank.
class am_tb_amp_demux;
  int port;
  int unsigned carrier;
  am_odu_kind_e kind;
  int unsigned slot_total;
  am_tb_tables tables;
  am_tb_scoreboard scoreboard;
  am_tb_amp_jc_model jc_model;
  bit bip_check;  // the carrier's PM is sourced
  bit maintenance;  // the carrier's maintenance signal may start or end mid-frame
  am_tb_looh_setting looh;  // the chip's levels of the carrier, null while not checked
  longint unsigned looh_from;  // first carrier frame whose levels are checked

  // FRAME
  logic [WORD_BITS-1:0] words[ODU_WORDS];
  bit word_bank[ODU_WORDS];  // ODU4 bank of each word on the line
  int unsigned count;
  bit locked;
  bit confirmed;
  longint signed start_cycle;
  longint signed next_start_cycle;

  // MULTIFRAME AND BANK
  bit have_last;
  bit [7:0] last_mfas;
  bit mf_started;
  bit announced_valid;
  bit announced_bank;
  bit bank_valid;
  bit bank;
  bit [1:0] jc_force[CONTEXTS];
  bit jc_force_valid[CONTEXTS];
  bit [1:0] jc_next[CONTEXTS];
  bit jc_next_valid[CONTEXTS];
  int unsigned position[CONTEXTS];
  int unsigned data_count[CONTEXTS];
  bit leaving_seen[CONTEXTS];  // in this carrier multiframe
  bit partial_mf;  // the first multiframe of a new kind began at a frame other than 0
  bit taken_valid;
  bit taken_bank;  // bank last put in force, kept through a loss of lock
  bit [7:0] last_bip;
  bit last_bip_valid;

  // FIGURES
  longint unsigned frames;
  longint unsigned failed_frames;
  longint unsigned resyncs;
  longint unsigned mf_errors;
  longint unsigned bank_errors;
  longint unsigned jc_errors;
  longint unsigned maintenance_jc;  // JC copies cut by a maintenance signal
  longint unsigned stuff_errors;
  longint unsigned count_errors;
  longint unsigned bip_checks;
  longint unsigned bip_errors;
  longint unsigned multiframes;
  int words_min[CONTEXTS];
  int words_max[CONTEXTS];

  // LEAVING SUB-TRIBUTARIES
  longint unsigned leaving_zero;
  longint unsigned leaving_ones;
  longint unsigned leaving_other;
  longint unsigned leaving_jc;  // JC frames not taken
  longint unsigned leaving_jc_nonzero;

  // SWITCHES SEEN ON THE LINE
  // The flags are taken when the first word of a new ODU4 bank arrives,
  // because software copies the live table into the old bank once the
  // chip's own receivers show the new carrier bank, which can be before this
  // model has taken the last frames of the old one.
  bit flip_seen;
  bit flip_bank;
  bit moved[CONTEXTS];  // not carried unchanged across the last ODU4 flip
  longint unsigned flips;
  longint unsigned takes;
  longint unsigned restarts;
  longint unsigned kind_frames;  // first frames of a new kind off its multiframe start
  longint unsigned deferred_frames;  // multiframe starts that left the new kind for later

  // LEVELS OF THE CARRIER
  longint unsigned level_frames;
  longint unsigned level_bip_frames;
  longint unsigned level_errors;
  longint unsigned level_bip_bits[LEVELS];  // carried against recomputed
  longint unsigned level_bei[LEVELS];
  longint unsigned level_bdi_frames[LEVELS];

  function new(int port, int unsigned carrier, am_odu_kind_e kind, am_tb_tables tables,
               am_tb_scoreboard scoreboard, am_tb_amp_jc_model jc_model);
    this.port = port;
    this.carrier = carrier;
    this.kind = kind;
    this.tables = tables;
    this.scoreboard = scoreboard;
    this.jc_model = jc_model;
    slot_total = am_tb_amp_geometry::slots_of(kind);
    bip_check = 0;
    maintenance = 0;
    looh = null;
    looh_from = 0;
    clear_levels();
    frames = 0;
    failed_frames = 0;
    resyncs = 0;
    mf_errors = 0;
    bank_errors = 0;
    jc_errors = 0;
    maintenance_jc = 0;
    stuff_errors = 0;
    count_errors = 0;
    bip_checks = 0;
    bip_errors = 0;
    multiframes = 0;
    leaving_zero = 0;
    leaving_ones = 0;
    leaving_other = 0;
    leaving_jc = 0;
    leaving_jc_nonzero = 0;
    flip_seen = 0;
    flip_bank = 0;
    flips = 0;
    takes = 0;
    restarts = 0;
    kind_frames = 0;
    deferred_frames = 0;
    taken_valid = 0;
    taken_bank = 0;
    foreach (moved[c]) moved[c] = 0;
    foreach (words_min[c]) begin
      words_min[c] = 1 << 30;
      words_max[c] = -1;
    end
    locked = 0;
    restart();
  endfunction

  function void clear_levels();
    level_frames = 0;
    level_bip_frames = 0;
    level_errors = 0;
    for (int l = 0; l < LEVELS; l++) begin
      level_bip_bits[l] = 0;
      level_bei[l] = 0;
      level_bdi_frames[l] = 0;
    end
  endfunction

  // The first carrier frames after ENABLE may carry no TTI and a stale BIP-8
  function void watch_levels(am_tb_looh_setting setting);
    looh = setting;
    looh_from = frames + 3;
  endfunction

  function void restart();
    have_last = 0;
    mf_started = 0;
    announced_valid = 0;
    bank_valid = 0;
    last_bip_valid = 0;
    partial_mf = 0;
    for (int c = 0; c < CONTEXTS; c++) begin
      jc_force_valid[c] = 0;
      jc_next_valid[c] = 0;
      position[c] = 0;
      data_count[c] = 0;
      leaving_seen[c] = 0;
    end
  endfunction

  static function bit [7:0] lane_byte(logic [WORD_BITS-1:0] data, int unsigned lane,
                                      int unsigned index);
    return data[WORD_BITS-1-LANE_BITS*lane-8*index-:8];
  endfunction

  static function bit is_fas(logic [WORD_BITS-1:0] data);
    return data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN;
  endfunction

  function bit is_sub(bit b, int c);
    am_ctx_cfg_t entry;
    entry = tables.contexts[b][c];
    return entry.enable && entry.sub && int'(entry.parent) == int'(carrier);
  endfunction

  // A sound sub-tributary of this carrier: enabled, not faulty, and fitting
  // the carrier's kind
  function bit sound_sub(bit b, int c);
    am_ctx_cfg_t entry;
    am_ctx_cfg_t parent;
    entry = tables.contexts[b][c];
    if (!is_sub(b, c)) return 0;
    parent = tables.contexts[b][carrier];
    if (!parent.enable || parent.sub) return 0;
    if (parent.kind == ODU2) return entry.kind == ODU1 && entry.first_slot < 4;
    if (parent.kind != ODU3) return 0;
    if (entry.kind == ODU1) return entry.first_slot < 16;
    return entry.kind == ODU2 && entry.first_slot % 4 == 0 && entry.first_slot < 16;
  endfunction

  // Carried unchanged across a switch: sound in both banks with the same own
  // entry, under a carrier whose own entry and ODU4 slots are the same in
  // both banks. CM_NOMINAL takes no part.
  function bit carried_unchanged(int c);
    am_ctx_cfg_t mine[2];
    am_ctx_cfg_t parent[2];
    if (!sound_sub(0, c) || !sound_sub(1, c)) return 0;
    for (int b = 0; b < 2; b++) begin
      mine[b] = tables.contexts[b][c];
      mine[b].cm_nominal = '0;
      parent[b] = tables.contexts[b][carrier];
    end
    if (mine[0] != mine[1]) return 0;
    if (parent[0].enable != parent[1].enable || parent[0].kind != parent[1].kind ||
        parent[0].sub != parent[1].sub || parent[0].slot_count != parent[1].slot_count ||
        parent[0].first_slot != parent[1].first_slot) begin
      return 0;
    end
    for (int s = 0; s < int'(SLOTS); s++) begin
      bit here[2];
      for (int b = 0; b < 2; b++) begin
        here[b] = tables.slot[b][s].valid && int'(tables.slot[b][s].ctx) == int'(carrier);
      end
      if (here[0] != here[1]) return 0;
    end
    return 1;
  endfunction

  function void note_flip(bit odu4_bank);
    if (flip_seen && odu4_bank == flip_bank) return;
    if (flip_seen) flips++;
    flip_seen = 1;
    flip_bank = odu4_bank;
    for (int c = 0; c < CONTEXTS; c++) moved[c] = !carried_unchanged(c);
  endfunction

  // A sub-tributary of bank b that the carrier does not carry into the ODU4
  // bank of a word
  function bit away(bit b, bit odu4_bank, int c);
    if (b == odu4_bank) return 0;
    return !is_sub(odu4_bank, c) || moved[c];
  endfunction

  // The carrier put bank b in force. Every sub-tributary of that bank that
  // was not carried unchanged starts afresh, as a new one does.
  function void take_bank(bit b);
    if (taken_valid && taken_bank == b) return;
    if (taken_valid) takes++;
    taken_valid = 1;
    taken_bank = b;
    for (int c = 0; c < CONTEXTS; c++) begin
      if (!is_sub(b, c) || !moved[c]) continue;
      restarts++;
      scoreboard.sub_restart(port, c);
    end
    scoreboard.carrier_took_bank(port, carrier, b);
  endfunction

  // An ODU2 that becomes an ODU3 reaches one of its own multiframe starts
  // that is not one of the ODU3. The specification does not say whether it
  // takes the bank there, so the frame decides: it defers when its
  // multiframe byte keeps the ODU2 index.
  function bit defers(bit b, bit [7:0] mfas, bit [7:0] mf_byte);
    am_odu_kind_e entry_kind;
    int unsigned total;
    entry_kind = am_odu_kind_e'(tables.contexts[b][carrier].kind);
    if (entry_kind == kind || (entry_kind != ODU2 && entry_kind != ODU3)) return 0;
    total = am_tb_amp_geometry::slots_of(entry_kind);
    if (mfas % total == 0) return 0;
    return mf_byte[6:0] != 7'(mfas % total);
  endfunction

  // A carrier whose own entry changes between ODU2 and ODU3 keeps the old
  // frame format until the multiframe start at which it takes the new bank
  function void adopt_kind(bit b);
    am_odu_kind_e entry_kind;
    entry_kind = am_odu_kind_e'(tables.contexts[b][carrier].kind);
    if (entry_kind == kind || (entry_kind != ODU2 && entry_kind != ODU3)) return;
    kind = entry_kind;
    slot_total = am_tb_amp_geometry::slots_of(kind);
  endfunction

  // Every sub-tributary of this carrier in either bank lost its place
  function void blind_subs();
    for (int c = 0; c < CONTEXTS; c++) begin
      if (is_sub(0, c) || is_sub(1, c)) scoreboard.blind_multiframe(port, c);
    end
  endfunction

  function void blind();
    if (locked && confirmed) resyncs++;
    locked = 0;
    restart();
    blind_subs();
  endfunction

  function void push(logic [WORD_BITS-1:0] data, longint signed tx_cycle, bit odu4_bank);
    note_flip(odu4_bank);
    if (!locked) begin
      if (!is_fas(data)) return;
      locked = 1;
      confirmed = 0;
      words[0] = data;
      word_bank[0] = odu4_bank;
      count = 1;
      start_cycle = tx_cycle;
      return;
    end
    if (count < ODU_WORDS) begin
      words[count] = data;
      word_bank[count] = odu4_bank;
      count++;
      return;
    end
    if (!is_fas(data)) begin
      blind();
      return;
    end
    confirmed = 1;
    next_start_cycle = tx_cycle;
    process_frame();
    words[0] = data;
    word_bank[0] = odu4_bank;
    count = 1;
    start_cycle = next_start_cycle;
  endfunction

  // Payload byte i of the carrier frame is column 9 + (i mod 3816) of row i / 3816
  static function int unsigned frame_byte_of(int unsigned i);
    return ODU_COLS * (i / (ODU_COLS - 8)) + 8 + (i % (ODU_COLS - 8));
  endfunction

  function logic [WORD_BITS-1:0] payload_word(int unsigned w);
    logic [WORD_BITS-1:0] data;
    int unsigned frame_byte;
    for (int k = 0; k < WORD_BYTES; k++) begin
      frame_byte = frame_byte_of(w * WORD_BYTES + k);
      data[WORD_BITS-1-8*k-:8] = words[frame_byte/WORD_BYTES][WORD_BITS-1-8*(frame_byte%WORD_BYTES)-:8];
    end
    return data;
  endfunction

  // A payload word mostly spans two line words. One that the ODU4 flip
  // splits holds either the sub-tributary's data or a word of the leaving
  // rule, so it is taken as leaving only when it is all zeros or all ones.
  function bit leaving_word(int c, int unsigned w, logic [WORD_BITS-1:0] data);
    bit first_bank;
    bit last_bank;
    bit first_away;
    bit last_away;
    first_bank = word_bank[frame_byte_of(w*WORD_BYTES)/WORD_BYTES];
    last_bank  = word_bank[frame_byte_of(w*WORD_BYTES+WORD_BYTES-1)/WORD_BYTES];
    if (first_bank == bank && last_bank == bank) return 0;
    first_away = away(bank, first_bank, c);
    last_away  = away(bank, last_bank, c);
    if (first_away && last_away) return 1;
    return (first_away || last_away) && (data == '0 || data == '1);
  endfunction

  function void count_leaving(int c, logic [WORD_BITS-1:0] data);
    leaving_seen[c] = 1;
    if (data == '0) begin
      leaving_zero++;
      return;
    end
    if (data == '1) begin
      leaving_ones++;
      return;
    end
    leaving_other++;
    scoreboard.ctx_errors[c]++;
    if (leaving_other <= 5) begin
      scoreboard.error(
          $sformatf(
          "line%0d carrier %0d ctx %0d: leaving position carries %h", port, carrier, c, data));
    end
  endfunction

  function bit [7:0] frame_bip();
    logic [WORD_BITS-1:0] sum;
    sum = '0;
    for (int w = 0; w < ODU_WORDS; w++) begin
      logic [WORD_BITS-1:0] data;
      int row;
      data = words[w];
      row  = am_tb_lo_stream::overhead_row(w);
      if (row >= 0) data[WORD_BITS-1-LANE_BITS*int'(ROW_LANE[row])-:56] = '0;
      sum ^= data;
    end
    return am_tb_line_code::fold_bip(sum);
  endfunction

  // Every source level of the carrier carries the chip's TTI byte, the BIP-8
  // of the previous carrier frame as sent and the chip's STAT. BEI and BDI
  // come from the far end and are counted.
  function void check_levels(bit [7:0] mfas, bit have_bip);
    level_frames++;
    if (have_bip) level_bip_frames++;
    for (int l = 0; l < LEVELS; l++) begin
      bit [7:0] tti;
      bit [7:0] bip;
      bit [7:0] status;
      if (!looh.sources(l)) continue;
      tti = lane_byte(words[ODU_ROW_WORD[1]], ROW_LANE[1], l);
      bip = lane_byte(words[ODU_ROW_WORD[2]], ROW_LANE[2], l);
      status = lane_byte(words[ODU_ROW_WORD[3]], ROW_LANE[3], l);
      level_bei[l] += am_tb_looh_map::bei_count(status[7:4]);
      if (status[3]) level_bdi_frames[l]++;
      if (have_bip) level_bip_bits[l] += $countones(bip ^ last_bip);
      if (tti != looh.tx_tti[l][mfas%TTI_BYTES] || status[2:0] != looh.tx_stat[l] ||
          (have_bip && bip != last_bip)) begin
        level_errors++;
        if (level_errors <= 5) begin
          scoreboard.error($sformatf(
                           "line%0d carrier %0d MFAS %02h level %0d: TTI %02h BIP-8 %02h status %02h, model %02h %02h STAT %0d",
                           port,
                           carrier,
                           mfas,
                           l,
                           tti,
                           bip,
                           status,
                           looh.tx_tti[l][mfas%TTI_BYTES],
                           last_bip,
                           looh.tx_stat[l]
                           ));
        end
      end
    end
  endfunction

  function int owner(bit b, int unsigned slot);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (is_sub(b, c) && tables.contexts[b][c].carrier_slots[slot]) return c;
    end
    return -1;
  endfunction

  function void close_multiframe();
    multiframes++;
    for (int c = 0; c < CONTEXTS; c++) begin
      int unsigned expected;
      am_ctx_cfg_t entry;
      if (!bank_valid || !is_sub(bank, c) || !jc_force_valid[c] || leaving_seen[c] || partial_mf) begin
        continue;
      end
      entry = tables.contexts[bank][c];
      expected = am_tb_amp_geometry::nominal_words(entry.kind, kind);
      if (jc_force[c] == 2'b01) expected++;
      if (jc_force[c] == 2'b11) expected--;
      if (data_count[c] != expected) begin
        count_errors++;
        scoreboard.error($sformatf(
                         "line%0d carrier %0d ctx %0d: %0d data words in a multiframe under JC %02b",
                         port,
                         carrier,
                         c,
                         data_count[c],
                         jc_force[c]
                         ));
      end
      if (int'(data_count[c]) < words_min[c]) words_min[c] = data_count[c];
      if (int'(data_count[c]) > words_max[c]) words_max[c] = data_count[c];
    end
  endfunction

  function void process_frame();
    bit [7:0] mfas;
    bit [7:0] jc_byte[3];
    bit [7:0] mf_byte;
    bit [7:0] carried_bip;
    bit [2:0] pm_stat;
    bit [1:0] jc;
    int unsigned f;
    int slot_owner[CARRIER_SLOTS_MAX];
    frames++;
    mfas = lane_byte(words[0], 0, OH_MFAS);
    jc_byte[0] = lane_byte(words[ODU_ROW_WORD[0]], ROW_LANE[0], 7);
    jc_byte[1] = lane_byte(words[ODU_ROW_WORD[1]], ROW_LANE[1], 7);
    jc_byte[2] = lane_byte(words[ODU_ROW_WORD[2]], ROW_LANE[2], 7);
    mf_byte = lane_byte(words[ODU_ROW_WORD[3]], ROW_LANE[3], 7);
    carried_bip = lane_byte(words[ODU_ROW_WORD[2]], ROW_LANE[2], 0);
    pm_stat = lane_byte(words[ODU_ROW_WORD[3]], ROW_LANE[3], 0);
    f = mfas % slot_total;

    // PM BIP-8 OF THE CARRIER
    if (bip_check && last_bip_valid && have_last && mfas == 8'(last_mfas + 1)) begin
      bip_checks++;
      if (carried_bip != last_bip) begin
        bip_errors++;
        scoreboard.error($sformatf(
                         "line%0d carrier %0d: PM BIP-8 %02h carried, %02h recomputed",
                         port,
                         carrier,
                         carried_bip,
                         last_bip
                         ));
      end
    end
    if (looh != null && frames > looh_from && !maintenance) begin
      check_levels(mfas, last_bip_valid && have_last && mfas == 8'(last_mfas + 1));
    end
    last_bip = frame_bip();
    last_bip_valid = 1;

    // MAINTENANCE SIGNAL
    if (pm_stat == 3'b111 || pm_stat == 3'b110 || pm_stat == 3'b101) begin
      failed_frames++;
      restart();
      blind_subs();
      return;
    end

    // MULTIFRAME
    if (have_last && mfas != 8'(last_mfas + 1)) begin
      mf_errors++;
      restart();
      blind_subs();
    end
    have_last = 1;
    last_mfas = mfas;
    if (f == 0) begin
      int unsigned old_total;
      if (mf_started) close_multiframe();
      partial_mf = 0;
      old_total = slot_total;
      if (announced_valid && defers(announced_bank, mfas, mf_byte)) begin
        deferred_frames++;
      end else begin
        bank_valid = announced_valid;
        bank = announced_bank;
      end
      if (bank_valid) begin
        adopt_kind(bank);
        take_bank(bank);
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        jc_force_valid[c] = jc_next_valid[c];
        jc_force[c] = jc_next[c];
        jc_next_valid[c] = 0;
        position[c] = 0;
        data_count[c] = 0;
        leaving_seen[c] = 0;
      end
      announced_valid = 0;
      mf_started = 1;

      // A take of the ODU3 kind off its multiframe start leaves a short first
      // multiframe, whose word count is not checked
      if (slot_total != old_total && mfas % slot_total != 0) begin
        kind_frames++;
        partial_mf = 1;
        if (mf_byte[6:0] == 7'(mfas % slot_total)) f = mfas % slot_total;
      end
    end
    if (mf_byte[6:0] != 7'(f)) begin
      mf_errors++;
      scoreboard.error($sformatf(
                       "line%0d carrier %0d: multiframe byte %02h in the frame with MFAS %02h",
                       port,
                       carrier,
                       mf_byte,
                       mfas
                       ));
    end
    if (announced_valid && announced_bank != mf_byte[7]) begin
      bank_errors++;
      scoreboard.error($sformatf(
                       "line%0d carrier %0d: announced bank changes inside a multiframe", port, carrier
                       ));
    end
    announced_bank  = mf_byte[7];
    announced_valid = 1;

    // JC, PLACED BY THE ANNOUNCED BANK
    // A leaving sub-tributary takes no JC from a frame whose row 4 went out
    // under an ODU4 bank that does not carry it unchanged in this carrier.
    jc = (jc_byte[0][1:0] & jc_byte[1][1:0]) | (jc_byte[0][1:0] & jc_byte[2][1:0]) |
        (jc_byte[1][1:0] & jc_byte[2][1:0]);
    if (jc == 2'b10) jc = 2'b00;
    if (maintenance && (jc_byte[0] inside {AIS_BYTE, OCI_BYTE, LCK_BYTE} ||
                        jc_byte[1] inside {AIS_BYTE, OCI_BYTE, LCK_BYTE} ||
                        jc_byte[2] inside {AIS_BYTE, OCI_BYTE, LCK_BYTE})) begin
      maintenance_jc++;
    end else if (jc_byte[0] != jc_byte[1] || jc_byte[0] != jc_byte[2] || jc_byte[0][7:2] != 0 ||
                 jc_byte[0][1:0] == 2'b10) begin
      jc_errors++;
      scoreboard.error($sformatf(
                       "line%0d carrier %0d frame %0d: JC bytes %02h %02h %02h",
                       port,
                       carrier,
                       f,
                       jc_byte[0],
                       jc_byte[1],
                       jc_byte[2]
                       ));
    end
    begin
      int starting;
      starting = -1;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (is_sub(announced_bank, c) && int'(tables.contexts[announced_bank][c].first_slot) == int'(f)) begin
          starting = c;
        end
      end
      if (starting >= 0 && away(announced_bank, word_bank[ODU_ROW_WORD[3]], starting)) begin
        leaving_jc++;
        if (jc_byte[0] != 0 || jc_byte[1] != 0 || jc_byte[2] != 0) leaving_jc_nonzero++;
      end else if (starting >= 0) begin
        jc_next[starting] = jc;
        jc_next_valid[starting] = 1;
        if (jc_model != null) begin
          jc_model.observe(starting, jc, start_cycle, scoreboard.next_seq[port][starting]);
        end
      end else if (jc_byte[0] != 0) begin
        jc_errors++;
        scoreboard.error($sformatf(
                         "line%0d carrier %0d frame %0d: JC %02h where no sub-tributary starts",
                         port,
                         carrier,
                         f,
                         jc_byte[0]
                         ));
      end
    end

    // SUB-TRIBUTARY DEMUX
    if (!mf_started || !bank_valid) begin
      blind_subs();
      return;
    end
    for (int s = 0; s < int'(slot_total); s++) slot_owner[s] = owner(bank, s);
    for (int w = 0; w < PAYLOAD_WORDS; w++) begin
      logic [WORD_BITS-1:0] data;
      am_odu_kind_e client;
      int c;
      int unsigned p;
      int unsigned fixed;
      bit is_data;
      c = slot_owner[(PAYLOAD_WORDS*f+w)%slot_total];
      if (c < 0) continue;
      data = payload_word(w);
      if (leaving_word(c, w, data)) begin
        count_leaving(c, data);
        continue;
      end
      if (!jc_force_valid[c]) begin
        scoreboard.blind_multiframe(port, c);
        continue;
      end
      client = am_odu_kind_e'(tables.contexts[bank][c].kind);
      fixed = am_tb_amp_geometry::fixed_stuff(client, kind);
      p = position[c];
      position[c]++;
      if (p < fixed) is_data = 0;
      else if (p == fixed) is_data = jc_force[c] == 2'b01;
      else if (p == fixed + 1) is_data = jc_force[c] != 2'b11;
      else is_data = 1;
      if (is_data) begin
        data_count[c]++;
        scoreboard.check_word(port, c, data, 0, 0, 0);
      end else if (data != '0) begin
        stuff_errors++;
        if (stuff_errors <= 5) begin
          scoreboard.error($sformatf(
                           "line%0d carrier %0d ctx %0d: stuff position %0d carries %h",
                           port,
                           carrier,
                           c,
                           p,
                           data
                           ));
        end
      end
    end
  endfunction

  function void report(string name);
    $display("RESULT %s_frames %0d failed_frames %0d resyncs %0d multiframes %0d", name, frames,
             failed_frames, resyncs, multiframes);
    $display("RESULT %s_mf_errors %0d bank_errors %0d jc_errors %0d stuff_errors %0d", name,
             mf_errors, bank_errors, jc_errors, stuff_errors);
    $display("RESULT %s_count_errors %0d bip_checks %0d bip_errors %0d maintenance_jc %0d", name,
             count_errors, bip_checks, bip_errors, maintenance_jc);
    $display(
        "RESULT %s_leaving zero_words %0d all_ones_words %0d other_words %0d jc_frames %0d jc_nonzero %0d",
        name, leaving_zero, leaving_ones, leaving_other, leaving_jc, leaving_jc_nonzero);
    $display(
        "RESULT %s_switches odu4_flips %0d bank_takes %0d restarts %0d kind_frames %0d deferred_frames %0d",
        name, flips, takes, restarts, kind_frames, deferred_frames);
    if (looh != null) begin
      $display("RESULT %s_level_frames %0d bip_frames %0d level_errors %0d", name, level_frames,
               level_bip_frames, level_errors);
    end
  endfunction
endclass

// SCOREBOARD WITH CARRIERS
// Words of a carrier go to its demux on that line instead of being checked as
// a stream of their own. Sub-tributaries and direct contexts under the LO
// overhead engine get the overhead checks of the base class.
class am_tb_amp_scoreboard extends am_tb_looh_scoreboard;
  typedef enum int {
    FAULT_NONE,
    FAULT_PATTERN,  // AIS, OCI or LCK sent on the carrier
    FAULT_FLIP  // every carrier byte XORed on one line
  } fault_e;
  typedef enum int {
    ONSET_BEFORE,
    ONSET_RUN,
    ONSET_OVER
  } onset_e;

  am_tb_env env;
  am_tb_amp_demux demux[PORTS][CONTEXTS];

  // FAULT ONSET INSIDE A CARRIER FRAME
  fault_e fault_kind[CONTEXTS];
  bit fault_armed[CONTEXTS];  // armed at least once, for the report
  bit [7:0] fault_byte[CONTEXTS];  // the pattern byte, or the byte the line XORs
  bit fault_mixed_allowed[CONTEXTS];  // the fault can start inside a sub-tributary word
  int unsigned fault_limit[CONTEXTS];
  onset_e onset[SINKS][CONTEXTS];
  longint unsigned fault_words[SINKS][CONTEXTS];
  longint unsigned mixed_words[SINKS][CONTEXTS];
  longint unsigned late_words[SINKS][CONTEXTS];  // fault words sent after ODU-AIS
  bit after_ais[SINKS][CONTEXTS];
  longint unsigned fault_errors[CONTEXTS];

  function new(am_tb_env env);
    super.new();
    this.env = env;
    foreach (fault_kind[c]) begin
      fault_kind[c] = FAULT_NONE;
      fault_armed[c] = 0;
      fault_errors[c] = 0;
      for (int s = 0; s < SINKS; s++) begin
        onset[s][c] = ONSET_BEFORE;
        fault_words[s][c] = 0;
        mixed_words[s][c] = 0;
        late_words[s][c] = 0;
        after_ais[s][c] = 0;
      end
    end
    for (int p = 0; p < PORTS; p++) begin
      for (int c = 0; c < CONTEXTS; c++) demux[p][c] = null;
    end
  endfunction

  // Cycle in which the payload word now being demapped left the design
  function longint signed tx_cycle(int port);
    int unsigned i;
    int unsigned beat;
    i = env.monitor[port].payload_at * WORD_BYTES;
    beat = (OTU_COLS * (i / (ODU_COLS - 8)) + 8 + (i % (ODU_COLS - 8))) / WORD_BYTES;
    return longint'(env.cycle_count) - longint'(real'(OTU_BEATS - beat) / LINE_RATE);
  endfunction

  // A fault on the carrier of ctx is about to start. On every sink the
  // context may then carry at most one word whose first lanes are its data and
  // whose other lanes carry the fault (none for a maintenance signal, which
  // starts at a carrier frame start), then whole fault
  // words, no more than limit of them in all, and none once a data word has
  // followed them. Whole AIS words stay with the base rules, because the
  // pacer sends ODU-AIS of its own once the failure is declared. The pacer
  // can start that AIS before the last fault words reach the egress buffer,
  // and it sends them when the port recovers, so ODU-AIS does not end the run.
  function void arm_fault(int unsigned ctx, fault_e kind, bit [7:0] value, int unsigned limit,
                          bit mixed_allowed);
    fault_kind[ctx] = kind;
    fault_mixed_allowed[ctx] = mixed_allowed;
    fault_armed[ctx] = 1;
    fault_byte[ctx] = value;
    fault_limit[ctx] = limit;
    for (int s = 0; s < SINKS; s++) begin
      onset[s][ctx] = ONSET_BEFORE;
      fault_words[s][ctx] = 0;
      mixed_words[s][ctx] = 0;
      late_words[s][ctx] = 0;
      after_ais[s][ctx] = 0;
    end
  endfunction

  function void disarm_fault(int unsigned ctx);
    fault_kind[ctx] = FAULT_NONE;
  endfunction

  function bit fault_lane(int unsigned ctx, logic [LANE_BITS-1:0] lane,
                          logic [LANE_BITS-1:0] clean);
    if (fault_kind[ctx] == FAULT_PATTERN) return lane == {8{fault_byte[ctx]}};
    return lane == (clean ^ {8{fault_byte[ctx]}});
  endfunction

  // A word that carries the fault in every lane: the pattern, or a word that
  // the client wrote with every byte XORed. Lane 1 names the word, because
  // lane 0 of LO frame words 0 and 239 is overhead.
  function bit whole_fault(int unsigned ctx, logic [WORD_BITS-1:0] data);
    logic [WORD_BITS-1:0] clean;
    logic [LANE_BITS-1:0] id_lane;
    int unsigned seq;
    if (fault_kind[ctx] == FAULT_PATTERN) begin
      return fault_byte[ctx] != AIS_BYTE && data == {WORD_BYTES{fault_byte[ctx]}};
    end
    clean = data ^ {WORD_BYTES{fault_byte[ctx]}};
    id_lane = clean[WORD_BITS-1-LANE_BITS-:LANE_BITS];
    seq = id_lane[55:24];
    if (id_lane[63:56] != 8'(8'h80 | ctx) || seq >= streams[ctx].next_seq) return 0;
    return clean === streams[ctx].word(seq);
  endfunction

  // Lanes 0 to m-1 of data equal those of clean and lanes m to 3 carry the fault
  function bit mixed_with(int unsigned ctx, logic [WORD_BITS-1:0] data,
                          logic [WORD_BITS-1:0] clean);
    int unsigned m;
    if (data === clean) return 0;
    m = 0;
    while (m < LANES &&
           data[WORD_BITS-1-LANE_BITS*m-:LANE_BITS] === clean[WORD_BITS-1-LANE_BITS*m-:LANE_BITS]) begin
      m++;
    end
    if (m == 0 || m == LANES) return 0;
    for (int lane = m; lane < LANES; lane++) begin
      if (!fault_lane(ctx, data[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS],
                      clean[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS])) begin
        return 0;
      end
    end
    return 1;
  endfunction

  // A word whose first lanes are the context's own data and whose other
  // lanes carry the fault; clean returns the word the client wrote. The word
  // is named by the sequence number due or by lane 0 or 1, clean or XORed.
  function bit mixed_fault(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                           output logic [WORD_BITS-1:0] clean);
    int unsigned candidates[$];
    candidates.push_back(next_seq[sink][ctx]);
    for (int lane = 0; lane < 2; lane++) begin
      logic [LANE_BITS-1:0] id_lane;
      id_lane = data[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS];
      if (id_lane[63:56] == 8'(8'h80 | ctx)) candidates.push_back(id_lane[55:24]);
      if (fault_kind[ctx] == FAULT_FLIP) begin
        id_lane ^= {8{fault_byte[ctx]}};
        if (id_lane[63:56] == 8'(8'h80 | ctx)) candidates.push_back(id_lane[55:24]);
      end
    end
    foreach (candidates[i]) begin
      if (candidates[i] >= streams[ctx].next_seq) continue;
      clean = streams[ctx].word(candidates[i]);
      if (mixed_with(ctx, data, clean)) return 1;
    end
    clean = data;
    return 0;
  endfunction

  function void count_fault(int sink, int unsigned ctx, bit mixed);
    string where;
    where = $sformatf("%s ctx %0d", sink_name(sink), ctx);
    if (mixed && !fault_mixed_allowed[ctx]) begin
      fault_errors[ctx]++;
      ctx_errors[ctx]++;
      error($sformatf("%s: a word mixing data and a fault that starts at a frame start", where));
    end
    if (mixed && onset[sink][ctx] != ONSET_BEFORE) begin
      fault_errors[ctx]++;
      ctx_errors[ctx]++;
      error($sformatf("%s: a word mixing data and fault after the fault had started", where));
    end
    if (onset[sink][ctx] == ONSET_OVER) begin
      fault_errors[ctx]++;
      ctx_errors[ctx]++;
      error($sformatf("%s: a fault word after data had followed the fault", where));
    end
    if (onset[sink][ctx] == ONSET_RUN && after_ais[sink][ctx]) late_words[sink][ctx]++;
    onset[sink][ctx] = ONSET_RUN;
    fault_words[sink][ctx]++;
    if (mixed) mixed_words[sink][ctx]++;
    if (fault_words[sink][ctx] == fault_limit[ctx] + 1) begin
      fault_errors[ctx]++;
      ctx_errors[ctx]++;
      error($sformatf("%s: more than %0d words carry the fault", where, fault_limit[ctx]));
    end
  endfunction

  virtual function void check_word(int sink, int unsigned ctx, logic [WORD_BITS-1:0] data,
                                   bit sof_known, bit sof, longint unsigned now);
    logic [WORD_BITS-1:0] clean;
    if (sink != EGRESS && ctx < CONTEXTS && demux[sink][ctx] != null) begin
      demux[sink][ctx].push(data, tx_cycle(sink), env.monitor[sink].bank);
      return;
    end
    if (ctx < CONTEXTS && streams[ctx] != null && fault_kind[ctx] != FAULT_NONE) begin
      if (whole_fault(ctx, data)) begin
        count_fault(sink, ctx, 0);
        resync_context(sink, ctx);
        return;
      end
      if (mixed_fault(sink, ctx, data, clean)) begin
        count_fault(sink, ctx, 1);
        $display("NOTE %0t: %s ctx %0d: seq %0d mixes data and fault", $time, sink_name(sink), ctx,
                 clean[WORD_BITS-1-LANE_BITS-8-:32]);
        super.check_word(sink, ctx, clean, sof_known, sof, now);
        return;
      end
      if (onset[sink][ctx] == ONSET_RUN && is_ais(data)) after_ais[sink][ctx] = 1;
      else if (onset[sink][ctx] == ONSET_RUN) onset[sink][ctx] = ONSET_OVER;
    end
    super.check_word(sink, ctx, data, sof_known, sof, now);
  endfunction

  virtual function void blind_multiframe(int sink, int unsigned ctx);
    if (sink != EGRESS && ctx < CONTEXTS && demux[sink][ctx] != null) begin
      demux[sink][ctx].blind();
      return;
    end
    super.blind_multiframe(sink, ctx);
  endfunction
endclass

// LINE CHANNEL THAT BREAKS ONE CARRIER
// While armed, every payload byte in the ODU4 slots of the carrier is flipped,
// so the carrier loses its frame on this line alone. It relies on the line
// monitor having locked at bit offset 0, which the test checks. Arming and
// disarming take effect at an OTU4 frame start, so no carrier word is flipped
// in part only.
class am_tb_amp_channel extends am_tb_channel;
  localparam bit [7:0] FLIP_BYTE = 8'h5A;
  am_tb_line_monitor monitor;
  bit armed;
  bit flipping;
  bit slot_hit[SLOTS];
  longint unsigned bytes_flipped;

  function new(int unsigned delay, am_tb_line_monitor monitor);
    super.new(delay);
    this.monitor = monitor;
    armed = 0;
    flipping = 0;
    bytes_flipped = 0;
    foreach (slot_hit[s]) slot_hit[s] = 0;
  endfunction

  virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
    int unsigned beat;
    int unsigned f;
    // At offset 0 the monitor has taken the word before this one, so this
    // word is beat monitor.beat. At beat 0 the previous frame is not yet
    // processed, so its multiframe index is two ahead of the last one seen.
    if (monitor.beat == 0) flipping = armed;
    if (flipping && monitor.locked && monitor.offset == 0 && monitor.have_last) begin
      beat = monitor.beat;
      f = (monitor.last_mf_index + ((beat == 0) ? 2 : 1)) % MF_FRAMES;
      for (int k = 0; k < WORD_BYTES; k++) begin
        int unsigned position;
        int unsigned column;
        int unsigned w;
        position = beat * WORD_BYTES + k;
        column = position % OTU_COLS;
        if (column < 8 || column >= ODU_COLS) continue;
        w = ((position / OTU_COLS) * (ODU_COLS - 8) + column - 8) / WORD_BYTES;
        if (!slot_hit[(PAYLOAD_WORDS*f+w)%SLOTS]) continue;
        data[WORD_BITS-1-8*k-:8] ^= FLIP_BYTE;
        bytes_flipped++;
      end
    end
    super.push(data, now);
  endfunction
endclass
