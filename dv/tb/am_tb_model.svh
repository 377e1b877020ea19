// CONTEXT AND SLOT TABLES
class am_tb_tables;
  am_slot_entry_t slot[2][SLOTS];
  am_ctx_cfg_t contexts[2][CONTEXTS];

  function new();
    clear();
  endfunction

  function void clear();
    for (int bank = 0; bank < 2; bank++) begin
      for (int s = 0; s < SLOTS; s++) slot[bank][s] = '0;
      for (int c = 0; c < CONTEXTS; c++) contexts[bank][c] = '0;
    end
  endfunction

  function bit direct(bit bank, int c);
    return contexts[bank][c].enable && !contexts[bank][c].sub;
  endfunction

  function int unsigned positions(bit bank, int c);
    return PAYLOAD_WORDS * int'(contexts[bank][c].slot_count);
  endfunction

  function bit [31:0] cfg0_word(bit bank, int c);
    am_ctx_cfg_t entry;
    entry = contexts[bank][c];
    return {
      1'b0,
      7'(entry.first_slot),
      1'b0,
      7'(entry.slot_count),
      1'b0,
      7'(entry.parent),
      3'b000,
      entry.sub,
      3'(entry.kind),
      entry.enable
    };
  endfunction

  // Direct context on a list of slots, the lowest first
  function void add_direct(bit bank, int c, am_odu_kind_e kind, int slots[$],
                           bit [31:0] cm_nominal);
    am_ctx_cfg_t entry;
    int lowest;
    lowest = SLOTS;
    foreach (slots[i]) if (slots[i] < lowest) lowest = slots[i];
    entry = '0;
    entry.enable = 1'b1;
    entry.kind = kind;
    entry.slot_count = SLOT_W'(slots.size());
    entry.first_slot = SLOT_W'(lowest);
    entry.cm_nominal = cm_nominal;
    contexts[bank][c] = entry;
    foreach (slots[i]) begin
      slot[bank][slots[i]].valid = 1'b1;
      slot[bank][slots[i]].ctx   = CTX_W'(c);
    end
  endfunction
endclass

// LO ODU WORD STREAM OF ONE CONTEXT
// Every payload lane carries {0x80 | context, sequence, hash}, so any word seen
// downstream names its context and position. The LO PM BIP-8 is valid, so a
// monitoring level downstream sees a clean path.
class am_tb_lo_stream;
  int unsigned ctx;
  int unsigned next_seq;
  bit [7:0] frame_bip[int unsigned];
  logic [WORD_BITS-1:0] bip_word;
  bit send_ais;

  function new(int unsigned ctx);
    this.ctx = ctx;
    next_seq = 0;
    bip_word = '0;
    send_ais = 0;
  endfunction

  static function int overhead_lane(int unsigned w);
    for (int r = 0; r < ROWS; r++) begin
      if (w == ODU_ROW_WORD[r]) return int'(ROW_LANE[r]);
    end
    return -1;
  endfunction

  static function int overhead_row(int unsigned w);
    for (int r = 0; r < ROWS; r++) begin
      if (w == ODU_ROW_WORD[r]) return r;
    end
    return -1;
  endfunction

  function bit [23:0] hash(int unsigned seq, int unsigned lane);
    bit [31:0] x;
    x = seq * 32'h9E37_79B1 ^ (ctx << 24) ^ (lane << 29) ^ 32'h5BD1_E995;
    x = x ^ (x >> 15);
    x = x * 32'h2C1B_3C6D;
    x = x ^ (x >> 12);
    return x[23:0];
  endfunction

  virtual function logic [LANE_BITS-1:0] overhead(int unsigned row, int unsigned frame);
    bit [7:0] opu;
    opu = 8'(frame * 7 + ctx + row);
    case (row)
      0: return {FAS_PATTERN, 8'(frame), 24'h000000, opu};
      1: return {56'h0, opu};
      2: return {(frame == 0) ? 8'h00 : frame_bip[frame-1], 48'h0, opu};
      default: return {8'h01, 48'h0, opu};
    endcase
  endfunction

  function logic [WORD_BITS-1:0] word(int unsigned seq);
    logic [WORD_BITS-1:0] data;
    int unsigned frame;
    int unsigned w;
    int row;
    frame = seq / ODU_WORDS;
    w = seq % ODU_WORDS;
    for (int lane = 0; lane < LANES; lane++) begin
      data[WORD_BITS-1-LANE_BITS*lane-:LANE_BITS] = {8'(8'h80 | ctx), seq, hash(seq, lane)};
    end
    row = overhead_row(w);
    if (row >= 0) begin
      data[WORD_BITS-1-LANE_BITS*int'(ROW_LANE[row])-:LANE_BITS] = overhead(row, frame);
    end
    return data;
  endfunction

  // Columns 1 to 7 of an overhead lane are outside BIP-8
  function logic [WORD_BITS-1:0] bip_part(logic [WORD_BITS-1:0] data, int unsigned w);
    int row;
    row = overhead_row(w);
    if (row >= 0) data[WORD_BITS-1-LANE_BITS*int'(ROW_LANE[row])-:56] = '0;
    return data;
  endfunction

  // ODU-AIS keeps the LO FAS and MFAS, so the frame stays delineated
  function logic [WORD_BITS-1:0] ais_word(int unsigned seq);
    logic [WORD_BITS-1:0] data;
    data = '1;
    if (seq % ODU_WORDS == 0) data[WORD_BITS-1-:56] = {FAS_PATTERN, 8'(seq / ODU_WORDS), 24'h0};
    return data;
  endfunction

  virtual function logic [WORD_BITS-1:0] generate_next();
    logic [WORD_BITS-1:0] data;
    int unsigned w;
    if (send_ais) begin
      data = ais_word(next_seq);
      bip_word = '0;
      next_seq++;
      return data;
    end
    data = word(next_seq);
    w = next_seq % ODU_WORDS;
    bip_word = bip_word ^ bip_part(data, w);
    if (w == ODU_WORDS - 1) begin
      frame_bip[next_seq/ODU_WORDS] = am_tb_line_code::fold_bip(bip_word);
      bip_word = '0;
    end
    next_seq++;
    return data;
  endfunction
endclass

// DEFECT STATE OF ONE PORT AS THE TESTBENCH MADE IT
typedef enum int {
  LINK_CLEAN,
  LINK_LOS,
  LINK_GARBAGE
} am_tb_link_e;
