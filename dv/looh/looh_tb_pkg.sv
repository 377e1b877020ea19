// Reference model of the LO overhead engine for its unit testbench.
package looh_tb_pkg;
  import am_pkg::*;

  localparam int WORDS = 478;
  localparam int ROW2 = 119;
  localparam int ROW3 = 239;
  localparam int ROW4 = 358;
  localparam int MAX_CTX = 80;

  // Defect byte bits, from bit 7 down
  localparam int D_TIM = 7;
  localparam int D_BDI = 6;
  localparam int D_AIS = 5;
  localparam int D_OCI = 4;
  localparam int D_LCK = 3;
  localparam int D_LTC = 2;
  localparam int D_IAE = 1;
  localparam int D_BIAE = 0;

  typedef logic [255:0] frame_t[WORDS];

  function automatic int popcount(logic [7:0] v);
    int n = 0;
    for (int b = 0; b < 8; b++) n += int'(v[b]);
    return n;
  endfunction

  function automatic logic [7:0] byte_of(logic [255:0] w, int k);
    return w[255-8*k-:8];
  endfunction

  // BIP-8 over columns 8 to 3824: bytes 0 to 6 of each row's overhead lane are left out
  function automatic logic [7:0] frame_bip(ref frame_t words);
    logic [7:0] bip = '0;
    for (int w = 0; w < WORDS; w++) begin
      for (int k = 0; k < 32; k++) begin
        bit skip;
        skip = ((w == 0 || w == ROW3) && k < 7) || ((w == ROW2 || w == ROW4) && k >= 16 && k < 23);
        if (!skip) bip ^= byte_of(words[w], k);
      end
    end
    return bip;
  endfunction

  function automatic logic [255:0] random_word();
    return {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
  endfunction

  class looh_model;
    int errors;
    int checks;
    int persist_frames = 3;

    // Far-end overhead of each context and port
    logic [7:0] status_byte[MAX_CTX][PORTS][LEVELS];
    logic [7:0] bip_xor[MAX_CTX][PORTS][LEVELS];
    int flip_bits[MAX_CTX][PORTS];
    logic [7:0] tti_sent[MAX_CTX][PORTS][LEVELS][64];

    // Configuration
    logic [7:0] tti_tx[MAX_CTX][LEVELS][64];
    logic [7:0] tti_expected[MAX_CTX][LEVELS][32];
    logic [1:0] mode[MAX_CTX][LEVELS];
    logic [LEVELS-1:0] tim_enable[MAX_CTX];
    bit sel_port[MAX_CTX];
    bit ctx_sf[MAX_CTX][PORTS];  // server failure of a context copy, from the demapper
    logic [7:0] mfas[MAX_CTX];

    // Monitor state
    logic [7:0] last_bip[MAX_CTX][PORTS];
    logic [7:0] source_bip[MAX_CTX][PORTS];  // far-end BIP-8 of its last frame, before line errors
    bit have_last[MAX_CTX][PORTS];
    longint expect_bip[MAX_CTX][PORTS][LEVELS];
    longint expect_bei[MAX_CTX][PORTS][LEVELS];
    logic [7:0] declared[MAX_CTX][PORTS][LEVELS];
    int persist_count[MAX_CTX][PORTS][LEVELS][8];
    bit tti_run[MAX_CTX][PORTS];
    int tti_last[MAX_CTX][PORTS];
    bit tti_diff[MAX_CTX][PORTS][LEVELS];
    bit tim_raw[MAX_CTX][PORTS][LEVELS];

    // Transmit side
    longint sent_errors_sel[MAX_CTX][LEVELS];
    longint bei_sent[MAX_CTX][LEVELS];
    logic [255:0] tx_in[MAX_CTX][WORDS];
    logic [255:0] tx_out[MAX_CTX][WORDS];
    logic [7:0] tx_prev_bip[MAX_CTX];
    int tx_frames[MAX_CTX];

    function bit is_sink(int c, int l);
      return mode[c][l] == 2'd2 || mode[c][l] == 2'd3;
    endfunction

    function bit is_source(int c, int l);
      return mode[c][l] == 2'd1 || mode[c][l] == 2'd3;
    endfunction

    function void fail(string text);
      errors++;
      $display("ERROR %s", text);
    endfunction

    function void init_ctx(int c);
      mfas[c] = 8'($urandom());
      sel_port[c] = 1'b0;
      ctx_sf[c] = '{1'b0, 1'b0};
      for (int l = 0; l < LEVELS; l++) begin
        for (int k = 0; k < 64; k++) tti_tx[c][l][k] = 8'($urandom());
        for (int k = 0; k < 32; k++) tti_expected[c][l][k] = 8'($urandom());
        for (int p = 0; p < PORTS; p++) begin
          for (int k = 0; k < 64; k++) begin
            tti_sent[c][p][l][k] = k < 32 ? tti_expected[c][l][k] : 8'(k);
          end
          status_byte[c][p][l] = 8'h01;
          bip_xor[c][p][l] = '0;
          expect_bip[c][p][l] = 0;
          expect_bei[c][p][l] = 0;
        end
        sent_errors_sel[c][l] = 0;
        bei_sent[c][l] = 0;
      end
      for (int p = 0; p < PORTS; p++) flip_bits[c][p] = 0;
      tx_frames[c] = 0;
    endfunction

    // State the engine starts from when a context is enabled
    function void enable_ctx(int c);
      for (int p = 0; p < PORTS; p++) begin
        for (int l = 0; l < LEVELS; l++) begin
          declared[c][p][l] = '0;
          tim_raw[c][p][l]  = 1'b0;
          tti_diff[c][p][l] = 1'b0;
          for (int d = 0; d < 8; d++) persist_count[c][p][l][d] = 0;
        end
        tti_run[c][p]   = 1'b0;
        have_last[c][p] = 1'b0;
      end
      tx_frames[c] = 0;
    endfunction

    // Frame that the far end sends on port p for context c, with line errors after its BIP-8
    function void build_rx_frame(int c, int p, ref frame_t words);
      logic [7:0] bip_carried;
      for (int w = 0; w < WORDS; w++) words[w] = random_word();
      words[0][255-:64] = {FAS_PATTERN, mfas[c], 24'h000000, words[0][199:192]};
      bip_carried = have_last[c][p] ? source_bip[c][p] : 8'h00;
      for (int l = 0; l < LEVELS; l++) begin
        words[ROW2][255-128-8*l-:8] = tti_sent[c][p][l][mfas[c][5:0]];
        words[ROW3][255-8*l-:8] = bip_carried ^ bip_xor[c][p][l];
        words[ROW4][255-128-8*l-:8] = status_byte[c][p][l];
      end
      source_bip[c][p] = frame_bip(words);
      for (int n = 0; n < flip_bits[c][p]; n++) begin
        int w = 1 + ($urandom() % (WORDS - 1));
        int b = $urandom() % 192;
        words[w][b] = ~words[w][b];
      end
    endfunction

    function void build_tx_frame(int c);
      for (int w = 0; w < WORDS; w++) tx_in[c][w] = random_word();
      tx_in[c][0][255-:64] = {FAS_PATTERN, mfas[c], 32'h00000000};
    endfunction

    // Monitor of one received frame, in the engine's job order (row 2, row 3, row 4)
    function void receive(int c, int p, ref frame_t words);
      logic [7:0] frame_mfas;
      int k;
      frame_mfas = byte_of(words[0], 3);
      k = int'(frame_mfas[5:0]);

      // A frame of a failed copy is not monitored, and the frame after it is not judged for BIP-8
      if (ctx_sf[c][p]) begin
        tti_run[c][p]   = 1'b0;
        have_last[c][p] = 1'b0;
        return;
      end

      if (k < 32) begin
        bit start = k == 0;
        bit cont = !start && tti_run[c][p] && k == tti_last[c][p] + 1;
        for (int l = 0; l < LEVELS; l++) begin
          bit differs = byte_of(words[ROW2], 16 + l) != tti_expected[c][l][k];
          if (start) tti_diff[c][p][l] = differs;
          else if (cont) tti_diff[c][p][l] = tti_diff[c][p][l] || differs;
          if ((start || cont) && k == 31 && is_sink(c, l)) tim_raw[c][p][l] = tti_diff[c][p][l];
        end
        tti_run[c][p]  = (start || cont) && k != 31;
        tti_last[c][p] = k;
      end

      for (int l = 0; l < LEVELS; l++) begin
        logic [7:0] d = declared[c][p][l];
        if (is_sink(
                c, l
            ) && have_last[c][p] && !(d[D_IAE] || d[D_AIS] || d[D_OCI] || d[D_LCK])) begin
          int e = popcount(byte_of(words[ROW3], l) ^ last_bip[c][p]);
          expect_bip[c][p][l] += e;
          if (p == int'(sel_port[c]) && mode[c][l] == 2'd3) sent_errors_sel[c][l] += e;
        end
      end

      for (int l = 0; l < LEVELS; l++) begin
        logic [7:0] s = byte_of(words[ROW4], 16 + l);
        logic [7:0] raw = '0;
        int limit = persist_frames == 0 ? 1 : persist_frames;
        if (!is_sink(c, l)) begin
          declared[c][p][l] = '0;
          for (int d = 0; d < 8; d++) persist_count[c][p][l][d] = 0;
          continue;
        end
        if (!declared[c][p][l][D_BIAE] && s[7:4] <= 8) expect_bei[c][p][l] += s[7:4];
        raw[D_TIM] = tim_enable[c][l] && tim_raw[c][p][l];
        raw[D_BDI] = s[3];
        raw[D_AIS] = s[2:0] == 3'b111;
        raw[D_OCI] = s[2:0] == 3'b110;
        raw[D_LCK] = s[2:0] == 3'b101;
        if (l != 0) begin
          raw[D_LTC]  = s[2:0] == 3'b000;
          raw[D_IAE]  = s[2:0] == 3'b010;
          raw[D_BIAE] = s[7:4] == 4'b1011;
        end
        for (int d = 0; d < 8; d++) begin
          if (raw[d] == declared[c][p][l][d]) begin
            persist_count[c][p][l][d] = 0;
          end else if (persist_count[c][p][l][d] + 1 >= limit) begin
            declared[c][p][l][d] = raw[d];
            persist_count[c][p][l][d] = 0;
          end else begin
            persist_count[c][p][l][d]++;
          end
        end
      end
      last_bip[c][p]  = frame_bip(words);
      have_last[c][p] = 1'b1;
    endfunction

    // Source levels of a transmitted frame
    function void check_tx(int c);
      frame_t out;
      logic [7:0] m;
      out = tx_out[c];
      m   = byte_of(out[0], 3);
      for (int l = 0; l < LEVELS; l++) begin
        if (is_source(c, l)) begin
          logic [7:0] s = byte_of(out[ROW4], 16 + l);
          if (tx_frames[c] >= 2) begin
            checks++;
            if (byte_of(out[ROW2], 16 + l) != tti_tx[c][l][m[5:0]]) begin
              fail($sformatf(
                   "tx ctx %0d level %0d TTI byte %0d: %h, expected %h",
                   c,
                   l,
                   m[5:0],
                   byte_of(
                       out[ROW2], 16 + l
                   ),
                   tti_tx[c][l][m[5:0]]
                   ));
            end
          end
          if (tx_frames[c] >= 1) begin
            checks++;
            if (byte_of(out[ROW3], l) != tx_prev_bip[c]) begin
              fail($sformatf(
                   "tx ctx %0d level %0d BIP-8 %h, expected %h",
                   c,
                   l,
                   byte_of(
                       out[ROW3], l
                   ),
                   tx_prev_bip[c]
                   ));
            end
          end
          checks++;
          if (s[2:0] != 3'b001 || s[7:4] > 8 || (mode[c][l] == 2'd1 && s[7:3] != 0)) begin
            fail($sformatf("tx ctx %0d level %0d status byte %h", c, l, s));
          end
          bei_sent[c][l] += s[7:4];
        end else begin
          checks++;
          if (byte_of(
                  out[ROW2], 16 + l
              ) != byte_of(
                  tx_in[c][ROW2], 16 + l
              ) || byte_of(
                  out[ROW3], l
              ) != byte_of(
                  tx_in[c][ROW3], l
              ) || byte_of(
                  out[ROW4], 16 + l
              ) != byte_of(
                  tx_in[c][ROW4], 16 + l
              )) begin
            fail($sformatf("tx ctx %0d level %0d is not a source but was rewritten", c, l));
          end
        end
      end
      tx_prev_bip[c] = frame_bip(out);
      tx_frames[c]++;
    endfunction

    // Backward BDI of a transmitted frame, from the defects declared on the selected port by the
    // frames received before it
    function void check_tx_bdi(int c);
      int p = int'(sel_port[c]);
      for (int l = 0; l < LEVELS; l++) begin
        if (mode[c][l] == 2'd3) begin
          logic [7:0] d = declared[c][p][l];
          bit want = d[D_AIS] || d[D_OCI] || d[D_LCK] || d[D_LTC] || d[D_TIM] || ctx_sf[c][p];
          checks++;
          if (byte_of(tx_out[c][ROW4], 16 + l) != {4'd0, want, 3'b001}) begin
            fail($sformatf(
                 "tx ctx %0d level %0d status byte %h, expected BDI %0d",
                 c,
                 l,
                 byte_of(
                     tx_out[c][ROW4], 16 + l
                 ),
                 want
                 ));
          end
        end
      end
    endfunction

    function logic [63:0] expected_defects(int c, int p);
      logic [63:0] want = '0;
      for (int l = 0; l < LEVELS; l++) want[8*l+:8] = declared[c][p][l];
      return want;
    endfunction

    function am_looh_sf_t expected_sf(int c, int p);
      am_looh_sf_t sf;
      sf.pm_sf = is_sink(c, 0) && (declared[c][p][0][D_AIS] || declared[c][p][0][D_OCI] ||
                                   declared[c][p][0][D_LCK] || declared[c][p][0][D_TIM]);
      for (int l = 1; l < LEVELS; l++) begin
        sf.tcm_tsf[l-1] = is_sink(c, l) && (declared[c][p][l][D_AIS] || declared[c][p][l][D_OCI] ||
                                            declared[c][p][l][D_LCK] || declared[c][p][l][D_LTC]);
      end
      return sf;
    endfunction

    // Egress word w of context c, given what entered the stage
    function logic [255:0] egress_word(int c, int w, logic [255:0] in, bit ais,
                                       logic [7:0] pattern);
      logic [255:0] want = in;
      if (ais || pattern != 0) begin
        want = {32{ais ? 8'hFF : pattern}};
        if (w == 0) want[255-:56] = in[255-:56];
      end else begin
        for (int l = 1; l < LEVELS; l++) begin
          if (is_sink(c, l)) begin
            if (w == ROW2 || w == ROW4) want[255-128-8*l-:8] = 8'h00;
            if (w == ROW3) want[255-8*l-:8] = 8'h00;
          end
        end
      end
      return want;
    endfunction
  endclass

endpackage
