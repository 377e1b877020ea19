// ODU4 OVERHEAD MONITOR
// Reads SM and the seven ODU4 levels of every frame on one side of a channel.
// On the transmit side it checks what a source level must carry, and on the
// far side of the channel it predicts what the receiving sink must count.
class am_tb_ohm_monitor extends am_tb_line_monitor;
  localparam int unsigned INDICES = LEVELS + 1;  // 0 is SM, 1 + l is level l

  // Expected transmit settings
  bit [1:0] mode[LEVELS];
  bit [2:0] stat[LEVELS];
  bit [7:0] tti[INDICES][TTI_BYTES];
  bit check_source;

  // Frame state
  bit [7:0] bytes[];
  bit [7:0] bip_previous;
  bit bip_previous_valid;
  bit [7:0] status_now[INDICES];
  bit [7:0] mfas_now;

  // Figures since the last clear
  longint unsigned frames_seen;
  longint unsigned bip_frames;
  longint unsigned bip_mismatch[INDICES];
  longint unsigned bip_histogram[9];
  longint unsigned bei_sum[INDICES];
  int unsigned bei_max[INDICES];
  longint unsigned bdi_frames[INDICES];
  longint unsigned iae_frames[INDICES];
  longint unsigned source_bip_errors;
  longint unsigned source_status_errors;
  longint unsigned tti_errors;
  longint unsigned pattern_frames[4];
  longint unsigned first_pattern_frame;
  longint unsigned first_clean_frame;
  bit [7:0] pattern_expected;
  int unsigned watch_index;  // first frame whose status byte matches
  bit [7:0] watch_mask;
  bit [7:0] watch_value;
  longint unsigned watch_frame;

  function new(int port, am_tb_tables tables, am_tb_scoreboard scoreboard);
    super.new(port, tables, scoreboard);
    bytes = new[OTU_FRAME_BYTES];
    foreach (mode[l]) begin
      mode[l] = (l == LEVEL_PM) ? MODE_BOTH : MODE_TRANSPARENT;
      stat[l] = (l == LEVEL_PM) ? STAT_NORMAL : STAT_NO_SOURCE;
    end
    foreach (tti[v, i]) tti[v][i] = 8'd0;
    check_source = 0;
    bip_previous_valid = 0;
    pattern_expected = 8'd0;
    frames_seen = 0;
    watch_mask = 8'd0;
    clear_overhead();
  endfunction

  function void clear_overhead();
    bip_frames = 0;
    foreach (bip_histogram[i]) bip_histogram[i] = 0;
    for (int v = 0; v < INDICES; v++) begin
      bip_mismatch[v] = 0;
      bei_sum[v] = 0;
      bei_max[v] = 0;
      bdi_frames[v] = 0;
      iae_frames[v] = 0;
    end
    source_bip_errors = 0;
    source_status_errors = 0;
    tti_errors = 0;
    foreach (pattern_frames[i]) pattern_frames[i] = 0;
    first_pattern_frame = 0;
    first_clean_frame   = 0;
  endfunction

  function void watch(int unsigned index, bit [7:0] mask, bit [7:0] value);
    watch_index = index;
    watch_mask  = mask;
    watch_value = value;
    watch_frame = 0;
  endfunction

  static function int unsigned at(int unsigned row, int unsigned column);
    return OTU_COLS * row + column - 1;
  endfunction

  // Byte of index v (SM or a level) in a row of the overhead
  static function int unsigned level_byte(int unsigned row, int unsigned v);
    return (v == 0) ? at(0, 7) : at(row, v);
  endfunction

  static function bit is_source(bit [1:0] level_mode);
    return level_mode == MODE_SOURCE || level_mode == MODE_BOTH;
  endfunction

  static function int unsigned bei_value(bit [7:0] status);
    return (status[7:4] > 4'd8) ? 0 : int'(status[7:4]);
  endfunction

  // Every byte of the ODU frame outside row 1 columns 1 to 7
  function bit pattern_frame(bit [7:0] value);
    for (int r = 0; r < ROWS; r++) begin
      for (int c = (r == 0) ? 8 : 1; c <= ODU_COLS; c++) begin
        if (bytes[at(r, c)] != value) return 0;
      end
    end
    return 1;
  endfunction

  virtual function void process_frame(bit aligned_both_ends);
    bit [7:0] bip;
    bit [7:0] carried;
    int unsigned mismatch;
    bit pattern;
    bit maintenance;
    bit follows;
    follows = have_last && bip_previous_valid;
    foreach (bytes[b]) bytes[b] = frame[b] ^ am_tb_line_code::keystream[b];
    frames_seen++;
    mfas_now = bytes[OH_MFAS];

    // BIP-8 OF EVERY INDEX
    bip = 8'd0;
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 8; c <= ODU_COLS; c++) bip ^= bytes[at(r, c)];
    end
    // Only SM and the levels that the transmitter sources carry a BIP-8 that
    // it recomputed. A transparent or sink-only level passes its bytes on
    // unchanged, which is the intermediate-node rule, so they are not judged.
    if (follows) begin
      bip_frames++;
      for (int v = 0; v < INDICES; v++) begin
        if (v > 0 && !is_source(mode[v-1])) continue;
        carried  = (v == 0) ? bytes[at(0, 6)] : bytes[at(2, v)];
        mismatch = $countones(carried ^ bip_previous);
        bip_mismatch[v] += mismatch;
        if (v == 0) bip_histogram[mismatch]++;
      end
    end

    // STATUS BYTES
    for (int v = 0; v < INDICES; v++) begin
      status_now[v] = bytes[level_byte(3, v)];
      bei_sum[v] += bei_value(status_now[v]);
      if (bei_value(status_now[v]) > bei_max[v]) bei_max[v] = bei_value(status_now[v]);
      if (status_now[v][3]) bdi_frames[v]++;
      if (v == 0 ? status_now[v][2] : status_now[v][2:0] == STAT_IAE) iae_frames[v]++;
    end
    if (watch_mask != 0 && watch_frame == 0 &&
        (status_now[watch_index] & watch_mask) == watch_value) begin
      watch_frame = frames_seen;
    end

    // MAINTENANCE PATTERNS
    pattern = 0;
    maintenance = 1;
    if (pattern_frame(AIS_BYTE)) begin
      pattern_frames[MAINT_AIS]++;
      pattern = pattern_expected == AIS_BYTE;
    end else if (pattern_frame(OCI_BYTE)) begin
      pattern_frames[MAINT_OCI]++;
      pattern = pattern_expected == OCI_BYTE;
    end else if (pattern_frame(LCK_BYTE)) begin
      pattern_frames[MAINT_LCK]++;
      pattern = pattern_expected == LCK_BYTE;
    end else begin
      pattern_frames[MAINT_NONE]++;
      maintenance = 0;
    end
    if (pattern && first_pattern_frame == 0) first_pattern_frame = frames_seen;
    if (pattern_expected == 0 && !maintenance && first_clean_frame == 0) begin
      first_clean_frame = frames_seen;
    end

    // SOURCE LEVELS ON THE TRANSMIT SIDE
    if (check_source && pattern_expected == 0) begin
      if (bytes[at(0, 5)] != tti[0][mfas_now%TTI_BYTES]) tti_errors++;
      for (int l = 0; l < LEVELS; l++) begin
        if (!is_source(mode[l])) continue;
        if (follows && bytes[at(2, l+1)] != bip_previous) source_bip_errors++;
        if (status_now[l+1][2:0] != stat[l]) source_status_errors++;
        if (bytes[at(1, l+1)] != tti[l+1][mfas_now%TTI_BYTES]) tti_errors++;
      end
    end
    bip_previous = bip;
    bip_previous_valid = 1;
    super.process_frame(aligned_both_ends);

    // A multiframe with maintenance frames in it has no Cm to judge
    if (maintenance) mf_started = 0;
  endfunction

  function void report_overhead(string name);
    $display("RESULT %s_overhead_frames %0d bip_frames %0d", name, frames_seen, bip_frames);
    for (int v = 0; v < INDICES; v++) begin
      $display("RESULT %s_%s bip_mismatch %0d bei_sum %0d bei_max %0d bdi_frames %0d", name,
               index_name(v), bip_mismatch[v], bei_sum[v], bei_max[v], bdi_frames[v]);
    end
    $display("RESULT %s_source_errors bip %0d status %0d tti %0d", name, source_bip_errors,
             source_status_errors, tti_errors);
  endfunction

  static function string index_name(int unsigned v);
    if (v == 0) return "sm";
    if (v == 1) return "pm";
    return $sformatf("tcm%0d", v - 1);
  endfunction
endclass

// CHANNEL WITH AIMED BIT ERRORS
// Errors land only where they cannot disturb alignment or the backward
// fields: columns 9 to 4080 and the BIP-8 bytes. The words as corrupted are
// also handed to a monitor, which then sees what the receiver sees.
class am_tb_ohm_channel extends am_tb_channel;
  am_tb_ohm_monitor tx_view;
  am_tb_ohm_monitor rx_view;
  int unsigned error_permille;
  longint unsigned aimed_errors;

  function new(int unsigned delay, am_tb_ohm_monitor tx_view, am_tb_ohm_monitor rx_view);
    super.new(delay);
    this.tx_view   = tx_view;
    this.rx_view   = rx_view;
    error_permille = 0;
    aimed_errors   = 0;
  endfunction

  // Row and column of bit j (0 is bit 255) of the word that the transmit-side monitor
  // has just taken, from its offset and beat count
  function bit allowed(int unsigned j);
    int unsigned beat_index;
    int unsigned bit_index;
    int unsigned byte_index;
    int unsigned row;
    int unsigned column;
    beat_index = (tx_view.beat + OTU_BEATS - 1) % OTU_BEATS;
    if (j < tx_view.offset) begin
      bit_index = WORD_BITS - tx_view.offset + j;
    end else begin
      beat_index = (beat_index + 1) % OTU_BEATS;
      bit_index  = j - tx_view.offset;
    end
    byte_index = beat_index * WORD_BYTES + bit_index / 8;
    row = byte_index / OTU_COLS;
    column = byte_index % OTU_COLS + 1;
    if (column >= 9) return 1;
    if (row == 0 && column == 6) return 1;
    return row == 2 && column <= 7;
  endfunction

  virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
    if (error_permille > 0 && tx_view.locked && tx_view.confirmed && $urandom_range(
            999
        ) < error_permille) begin
      int unsigned j;
      do j = $urandom_range(WORD_BITS - 1); while (!allowed(j));
      data[WORD_BITS-1-j] ^= 1'b1;
      aimed_errors++;
    end
    super.push(data, now);
    if (rx_view != null) rx_view.push(data);
  endfunction
endclass

// CROSSED CHANNEL
// Two chips face each other: what one transmits is queued on the partner,
// whose receive gearbox reads it.
class am_tb_cross_channel extends am_tb_channel;
  am_tb_cross_channel partner;

  function new(int unsigned delay);
    super.new(delay);
    partner = null;
  endfunction

  function void accept(logic [WORD_BITS-1:0] data, longint unsigned now);
    super.push(data, now);
  endfunction

  virtual function void push(logic [WORD_BITS-1:0] data, longint unsigned now);
    partner.accept(data, now);
  endfunction
endclass
