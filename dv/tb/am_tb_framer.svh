// TESTBENCH OTU4 SOURCE
// Maps the client streams by GMP into ODU4 frames and builds the OTU4 line
// with the same frame map as the design, for checking the environment alone.
class am_tb_framer;
  am_tb_tables tables;
  am_tb_lo_stream streams[CONTEXTS];
  bit bank;
  int unsigned mfas;
  int unsigned mf_index;
  int cm_force[CONTEXTS];
  int cm_next[CONTEXTS];
  int position[CONTEXTS];
  int unsigned cm_spread;
  bit [7:0] frame[];
  bit [7:0] last_bip;
  logic [WORD_BITS-1:0] beats[$];

  function new(am_tb_tables tables);
    this.tables = tables;
    bank = 0;
    mfas = $urandom_range(255);
    mf_index = 0;
    cm_spread = 2;
    last_bip = 8'd0;
    frame = new[OTU_FRAME_BYTES];
    foreach (streams[c]) begin
      streams[c]  = null;
      cm_force[c] = 0;
      cm_next[c]  = 0;
      position[c] = 0;
    end
    am_tb_rs::build();
    am_tb_line_code::build();
    am_tb_line_monitor::build_payload_index();
  endfunction

  function logic [WORD_BITS-1:0] next_beat();
    if (beats.size() == 0) build_frame();
    return beats.pop_front();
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
    if (mf_index == 0) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        cm_force[c] = cm_next[c];
        position[c] = 0;
      end
    end

    // PAYLOAD
    for (int w = 0; w < PAYLOAD_WORDS; w++) begin
      am_slot_entry_t entry;
      int c;
      entry = tables.slot[bank][(PAYLOAD_WORDS*mf_index+w)%SLOTS];
      if (!entry.valid) continue;
      c = int'(entry.ctx);
      if (!tables.direct(bank, c) || streams[c] == null) continue;
      position[c]++;
      if ((longint'(position[c]) * cm_force[c]) % tables.positions(bank, c) < cm_force[c]) begin
        put_payload_word(w, streams[c].generate_next());
      end
    end

    // JC FOR THE NEXT MULTIFRAME
    for (int c = 0; c < CONTEXTS; c++) begin
      if (tables.direct(bank, c) && int'(tables.contexts[bank][c].first_slot) == mf_index) begin
        int cm;
        cm = int'(tables.contexts[bank][c].cm_nominal[31:16]) + $urandom_range(2 * cm_spread) -
            int'(cm_spread);
        if (cm < 0) cm = 0;
        if (cm > int'(tables.positions(bank, c))) cm = tables.positions(bank, c);
        cm_next[c] = cm;
        frame[OH_OPU] = 8'(cm >> 8);
        frame[OTU_COLS+OH_OPU] = 8'(cm);
        frame[2*OTU_COLS+OH_OPU] = am_tb_line_code::jc_crc(16'(cm));
      end
    end

    // OVERHEAD
    frame[0] = FAS_PATTERN[23:16];
    frame[1] = FAS_PATTERN[15:8];
    frame[2] = FAS_PATTERN[7:0];
    frame[OH_MFAS] = 8'(mfas);
    frame[OH_SM_BIP] = last_bip;
    frame[2*OTU_COLS] = last_bip;
    frame[3*OTU_COLS] = 8'h01;
    frame[3*OTU_COLS+OH_OPU] = {bank, 7'(mf_index)};
    bip = 8'd0;
    for (int r = 0; r < ROWS; r++) begin
      for (int col = 7; col < ODU_COLS; col++) bip ^= frame[OTU_COLS*r+col];
    end
    last_bip = bip;

    // FEC AND SCRAMBLER
    for (int r = 0; r < ROWS; r++) begin
      for (int c = 0; c < FEC_CODEWORDS; c++)
      am_tb_rs::encode(frame, OTU_COLS * r + c, FEC_CODEWORDS);
    end
    for (int b = 3; b < OTU_FRAME_BYTES; b++) frame[b] ^= am_tb_line_code::keystream[b];

    // BEATS
    for (int i = 0; i < OTU_BEATS; i++) begin
      for (int k = 0; k < WORD_BYTES; k++) data[WORD_BITS-1-8*k-:8] = frame[i*WORD_BYTES+k];
      beats.push_back(data);
    end
    mfas = (mfas + 1) % 256;
    mf_index = (mf_index + 1) % MF_FRAMES;
  endfunction
endclass
