// Frame generator and reference model for the line overhead monitor testbench.
package ohm_tb_pkg;
  import am_pkg::*;

  localparam int MONITORS = LEVELS + 1;  // SM, PM, TCM1-6 as in TTI writes
  localparam int MON_SM = 0;
  localparam int MON_PM = 1;
  localparam int OTU_BYTES = OTU_COLS * ROWS;
  localparam int ODU_BYTES = ODU_COLS * ROWS;
  localparam int LAST_WORD = ODU_WORDS - 1;
  localparam int LAST_BEAT = OTU_BEATS - 1;

  typedef logic [7:0] byte_t;

  // Byte of an ODU frame at a 1-based column
  function automatic int odu_pos(int row, int col);
    return ODU_COLS * row + col - 1;
  endfunction

  function automatic int popcount8(byte_t value);
    int count = 0;
    for (int b = 0; b < 8; b++) count += int'(value[b]);
    return count;
  endfunction

  // FRAME GENERATOR
  class ohm_frame_gen;
    byte_t mfas;
    byte_t tti[MONITORS][TTI_BYTES];
    byte_t status[MONITORS];  // SM byte for MON_SM, status byte for the levels
    byte_t bip_error[MONITORS];  // XOR on the carried BIP-8
    int line_errors;  // payload bit flips after BIP-8
    bit ais;  // send ODU4-AIS inside a good OTU4
    byte_t bip_sent;
    byte_t odu[ODU_BYTES];
    byte_t otu[OTU_BYTES];

    function new();
      mfas = byte_t'($urandom);
      for (int m = 0; m < MONITORS; m++) begin
        for (int k = 0; k < TTI_BYTES; k++) tti[m][k] = byte_t'($urandom);
      end
      bip_sent = 8'h00;
      set_normal();
    endfunction

    function void set_normal();
      status[MON_SM] = 8'h00;
      for (int m = 1; m < MONITORS; m++) status[m] = {5'b0, STAT_NORMAL};
      for (int m = 0; m < MONITORS; m++) bip_error[m] = 8'h00;
      line_errors = 0;
      ais = 1'b0;
    endfunction

    function void build();
      byte_t bip;
      int tti_index;

      // Payload and overhead
      for (int i = 0; i < ODU_BYTES; i++) odu[i] = byte_t'($urandom);
      tti_index = int'(mfas) % TTI_BYTES;
      odu[odu_pos(0, 1)] = 8'hF6;
      odu[odu_pos(0, 2)] = 8'hF6;
      odu[odu_pos(0, 3)] = 8'h28;
      odu[odu_pos(0, 4)] = mfas;
      odu[odu_pos(0, 5)] = tti[MON_SM][tti_index];
      odu[odu_pos(0, 6)] = bip_sent ^ bip_error[MON_SM];
      odu[odu_pos(0, 7)] = status[MON_SM];
      for (int m = 1; m < MONITORS; m++) begin
        odu[odu_pos(1, m)] = tti[m][tti_index];
        odu[odu_pos(2, m)] = bip_sent ^ bip_error[m];
        odu[odu_pos(3, m)] = status[m];
      end
      if (ais) begin
        for (int i = 0; i < ODU_BYTES; i++) begin
          if (i >= 7) odu[i] = AIS_BYTE;
        end
      end

      // BIP-8 for the next frame, over what is sent
      bip = 8'h00;
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 8; col <= ODU_COLS; col++) bip ^= odu[odu_pos(row, col)];
      end
      bip_sent = bip;

      // Line errors after the source
      for (int e = 0; e < line_errors; e++) begin
        int row = $urandom_range(ROWS - 1);
        int col = $urandom_range(ODU_COLS, 9);
        odu[odu_pos(row, col)] ^= byte_t'(1 << $urandom_range(7));
      end

      // OTU4 rows with random FEC columns
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 1; col <= OTU_COLS; col++) begin
          if (col <= ODU_COLS) otu[OTU_COLS*row+col-1] = odu[odu_pos(row, col)];
          else otu[OTU_COLS*row+col-1] = byte_t'($urandom);
        end
      end
      mfas++;
    endfunction

    function logic [WORD_BITS-1:0] beat(int index);
      logic [WORD_BITS-1:0] data;
      for (int k = 0; k < WORD_BYTES; k++) data[WORD_BITS-1-8*k-:8] = otu[WORD_BYTES*index+k];
      return data;
    endfunction
  endclass

  // EXPECTED RESULTS
  typedef struct {
    int index;
    bit sf;
    bit fec_fail;
    byte_t mfas;
    logic [WORD_BITS-1:0] data;
  } exp_word_t;

  typedef struct {
    am_ohm_evt_t evt;
    am_back_t back;
    am_ohm_status_t status;
    bit monitored;
  } exp_frame_t;

  // REFERENCE MODEL
  class ohm_model;
    // configuration
    bit sink[LEVELS];
    bit tim_enable[MONITORS];
    int persist;
    byte_t expected_tti[MONITORS][TTI_SAPI_DAPI_BYTES];
    bit port;

    // strip and flags
    int last_beat;
    byte_t hold[16];
    bit hold_fec_fail;
    bit beat_fec_fail;
    bit pending_lost;
    bit pending_unsafe;
    bit beat_lost;
    bit los;

    // frame
    byte_t odu[ODU_BYTES];
    int last_word;
    bit frame_ok;
    bit last_frame_ok;
    bit bip_ok;
    byte_t bip_last;
    byte_t mfas;

    // TTI sequence
    bit in_sequence;
    byte_t last_mfas;
    bit differs[MONITORS];

    // defects in am_defects_t order, TIM first
    bit declared[MONITORS][8];
    int count[MONITORS][8];
    bit tim_raw[MONITORS];
    int bip_errors[MONITORS];
    int bei[MONITORS];

    exp_word_t words[$];
    exp_frame_t frames[$];
    int frames_seen;
    int frames_monitored;

    function new(bit port_id);
      port = port_id;
      persist = 3;
      for (int l = 0; l < LEVELS; l++) sink[l] = 1'b0;
      for (int m = 0; m < MONITORS; m++) tim_enable[m] = 1'b0;
      reset();
    endfunction

    function void reset();
      last_beat = LAST_BEAT;
      pending_lost = 0;
      pending_unsafe = 0;
      beat_lost = 0;
      hold_fec_fail = 0;
      los = 0;
      last_word = LAST_WORD;
      frame_ok = 0;
      last_frame_ok = 0;
      bip_ok = 0;
      bip_last = 0;
      mfas = 0;
      in_sequence = 0;
      last_mfas = 0;
      for (int m = 0; m < MONITORS; m++) begin
        for (int k = 0; k < TTI_SAPI_DAPI_BYTES; k++) expected_tti[m][k] = 8'h00;
        for (int d = 0; d < 8; d++) begin
          declared[m][d] = 0;
          count[m][d] = 0;
        end
        tim_raw[m] = 0;
        differs[m] = 0;
        bip_errors[m] = 0;
        bei[m] = 0;
      end
      words.delete();
      frames.delete();
    endfunction

    function void write_tti(am_tti_wr_t wr);
      if (wr.port == port && wr.expected && wr.index < TTI_SAPI_DAPI_BYTES) begin
        expected_tti[wr.level][wr.index] = wr.data;
      end
    endfunction

    // Sink of a monitor (SM is always terminated)
    function bit is_sink(int m);
      return (m == MON_SM) ? 1'b1 : sink[m-1];
    endfunction

    function bit line_fail();
      return los | beat_lost;
    endfunction

    function bit maint(int m);
      return declared[m][2] | declared[m][3] | declared[m][4];
    endfunction

    function bit tsf(int m);
      return is_sink(m) & (maint(m) | declared[m][5] | declared[m][0]);
    endfunction

    function bit odu_fail();
      bit fail = maint(MON_PM);
      for (int m = 0; m < MONITORS; m++) fail |= tsf(m);
      return fail;
    endfunction

    // One clock cycle seen by the unit, with or without a beat
    function void cycle(bit valid, am_beat_t beat, bit los_now);
      los = los_now;
      pending_lost |= los_now;
      if (!valid) return;
      beat_lost = beat.align.lof | beat.align.lom;
      pending_lost |= beat_lost;
      pending_unsafe |= beat.align.oof | beat.align.oom;
      if (int'(beat.index) != (last_beat + 1) % OTU_BEATS) pending_unsafe = 1;
      last_beat = int'(beat.index);
      beat_fec_fail = beat.fec_fail;
      strip(int'(beat.index), beat.data);
    endfunction

    // FEC strip by byte position, each word leaving with its last byte
    function void strip(int index, logic [WORD_BITS-1:0] data);
      byte_t bytes[WORD_BYTES];
      int first_pos = WORD_BYTES * index;
      int row = first_pos / OTU_COLS;
      int col = first_pos % OTU_COLS;  // 0-based
      for (int k = 0; k < WORD_BYTES; k++) bytes[k] = data[WORD_BITS-1-8*k-:8];

      if (col + WORD_BYTES <= ODU_COLS) begin
        emit((ODU_COLS * row + col) / WORD_BYTES, bytes, beat_fec_fail);
      end else if (col < ODU_COLS) begin
        // first half ends a row
        for (int k = 0; k < 16; k++) hold[k] = bytes[k];
        hold_fec_fail = beat_fec_fail;
      end else if (col + WORD_BYTES > OTU_COLS) begin
        // last half starts the next row, first half is FEC
        byte_t merged[WORD_BYTES];
        for (int k = 0; k < 16; k++) merged[k] = hold[k];
        for (int k = 16; k < WORD_BYTES; k++) merged[k] = bytes[k];
        emit((ODU_COLS * (row + 1)) / WORD_BYTES, merged, hold_fec_fail | beat_fec_fail);
      end
    endfunction

    // A word is flagged when a beat that gave it bytes carried the FEC flag
    function void emit(int w, byte_t bytes[WORD_BYTES], bit fec_fail);
      exp_word_t word;
      bit lost = pending_lost;
      bit unsafe = pending_unsafe;
      pending_lost   = 0;
      pending_unsafe = 0;

      if (w == 0) begin
        frame_ok = !lost && !unsafe;
        bip_ok = last_frame_ok && last_word == LAST_WORD;
        mfas = bytes[OH_MFAS];
      end else begin
        frame_ok = frame_ok && w == last_word + 1 && !lost && !unsafe;
      end
      last_word = w;
      for (int k = 0; k < WORD_BYTES; k++) odu[WORD_BYTES*w+k] = bytes[k];

      word.index = w;
      word.sf = lost | odu_fail();
      word.fec_fail = fec_fail;
      word.mfas = mfas;
      for (int k = 0; k < WORD_BYTES; k++) begin
        int pos = WORD_BYTES * w + k;
        int row = pos / ODU_COLS;
        int col = pos % ODU_COLS + 1;
        byte_t value = bytes[k];
        if (word.sf) value = (row == 0 && col <= 7) ? 8'h00 : 8'hFF;
        else if (row == 0 && col <= 7) value = 8'h00;
        else if (row > 0 && col <= LEVELS && sink[col-1]) value = 8'h00;
        word.data[WORD_BITS-1-8*k-:8] = value;
      end
      words.push_back(word);

      if (w == LAST_WORD) frame_end();
    endfunction

    function void frame_end();
      byte_t bip;
      byte_t tti_rx[MONITORS];
      byte_t bip_rx[MONITORS];
      byte_t stat_rx[MONITORS];
      bit done;
      int position;
      exp_frame_t result;

      frames_seen++;
      if (frame_ok) frames_monitored++;

      bip = 8'h00;
      for (int row = 0; row < ROWS; row++) begin
        for (int col = 8; col <= ODU_COLS; col++) bip ^= odu[odu_pos(row, col)];
      end
      tti_rx[MON_SM]  = odu[odu_pos(0, 5)];
      bip_rx[MON_SM]  = odu[odu_pos(0, 6)];
      stat_rx[MON_SM] = odu[odu_pos(0, 7)];
      for (int m = 1; m < MONITORS; m++) begin
        tti_rx[m]  = odu[odu_pos(1, m)];
        bip_rx[m]  = odu[odu_pos(2, m)];
        stat_rx[m] = odu[odu_pos(3, m)];
      end

      // TTI over 64 monitored frames in MFAS order
      position = int'(mfas) % TTI_BYTES;
      done = 0;
      if (frame_ok && position == 0) begin
        in_sequence = 1;
        for (int m = 0; m < MONITORS; m++) differs[m] = tti_mismatch(m, position, tti_rx[m]);
      end else if (frame_ok && in_sequence && mfas == byte_t'(last_mfas + 1)) begin
        for (int m = 0; m < MONITORS; m++) differs[m] |= tti_mismatch(m, position, tti_rx[m]);
        done = position == TTI_BYTES - 1;
      end else begin
        in_sequence = 0;
      end
      last_mfas = mfas;

      // Levels
      for (int m = 0; m < MONITORS; m++) begin
        bit raw[8];
        byte_t s = stat_rx[m];
        int bei_field = int'(s[7:4]);
        if (done) tim_raw[m] = differs[m];
        raw = '{default: 0};
        raw[0] = tim_enable[m] & tim_raw[m];
        raw[1] = s[3];
        if (m == MON_SM) begin
          raw[6] = s[2];
          raw[7] = bei_field == 11;
        end else begin
          raw[2] = s[2:0] == 3'b111;
          raw[3] = s[2:0] == 3'b110;
          raw[4] = s[2:0] == 3'b101;
          if (m != MON_PM) begin
            raw[5] = s[2:0] == 3'b000;
            raw[6] = s[2:0] == 3'b010;
            raw[7] = bei_field == 11;
          end
        end
        if (frame_ok) begin
          for (int d = 0; d < 8; d++) begin
            if (raw[d] == declared[m][d]) count[m][d] = 0;
            else begin
              count[m][d]++;
              if (count[m][d] >= ((persist == 0) ? 1 : persist)) begin
                declared[m][d] = raw[d];
                count[m][d] = 0;
              end
            end
          end
        end
        bip_errors[m] = (frame_ok && bip_ok && !declared[m][6]) ? popcount8(bip_rx[m] ^ bip_last) : 0;
        bei[m] = (frame_ok && bei_field <= 8 && !declared[m][7]) ? bei_field : 0;
      end
      bip_last = bip;
      last_frame_ok = frame_ok;

      // Expected outputs
      result.monitored = frame_ok;
      result.evt.sm_bip = 4'(bip_errors[MON_SM]);
      result.evt.sm_bei = 4'(bei[MON_SM]);
      result.back.sm_bdi = line_fail() | declared[MON_SM][0];
      result.back.sm_biae = declared[MON_SM][6];
      result.back.sm_bei = 4'(bip_errors[MON_SM]);
      result.status.server_fail = line_fail() | odu_fail();
      result.status.sm = defects(MON_SM);
      for (int l = 0; l < LEVELS; l++) begin
        int m = l + 1;
        result.evt.bip[l] = sink[l] ? 4'(bip_errors[m]) : 4'd0;
        result.evt.bei[l] = sink[l] ? 4'(bei[m]) : 4'd0;
        result.back.bei[l] = result.evt.bip[l];
        result.back.bdi[l] = sink[l] & (line_fail() | maint(m) | declared[m][5] | declared[m][0]);
        result.status.level_active[l] = sink[l];
        result.status.level[l] = sink[l] ? defects(m) : '0;
      end
      frames.push_back(result);
    endfunction

    function bit tti_mismatch(int m, int position, byte_t rx);
      return position < TTI_SAPI_DAPI_BYTES && rx != expected_tti[m][position];
    endfunction

    function am_defects_t defects(int m);
      am_defects_t d;
      d.tim  = declared[m][0];
      d.bdi  = declared[m][1];
      d.ais  = declared[m][2];
      d.oci  = declared[m][3];
      d.lck  = declared[m][4];
      d.ltc  = declared[m][5];
      d.iae  = declared[m][6];
      d.biae = declared[m][7];
      return d;
    endfunction
  endclass

endpackage
