// Reference models for the line transmit testbench.
package ltx_tb_pkg;
  import am_pkg::*;

  localparam int OTU_BYTES = 16320;
  localparam int ODU_BYTES = 15296;
  localparam int OTU_ROW = 4080;
  localparam int ODU_ROW = 3824;
  localparam int DATA_SYMBOLS = 239;
  localparam int PARITY_SYMBOLS = 16;

  typedef byte unsigned otu_frame_t[OTU_BYTES];
  typedef byte unsigned odu_frame_t[ODU_BYTES];

  // GF(2^8) BY LOG TABLES
  class gf256;
    static int exp_table[512];
    static int log_table[256];
    static bit built = 0;

    static function void build();
      int x;
      if (built) return;
      x = 1;
      for (int i = 0; i < 255; i++) begin
        exp_table[i] = x;
        exp_table[i+255] = x;
        log_table[x] = i;
        x = x << 1;
        if (x & 'h100) x = x ^ 'h11d;
      end
      built = 1;
    endfunction

    static function byte unsigned mul(byte unsigned a, byte unsigned b);
      if (a == 0 || b == 0) return 0;
      return byte'(exp_table[log_table[a]+log_table[b]]);
    endfunction
  endclass

  // RS(255,239) BY LONG DIVISION
  class rs_model;
    byte unsigned generator[PARITY_SYMBOLS+1];  // [0] is the x^16 coefficient

    function new();
      byte unsigned next[PARITY_SYMBOLS+1];
      gf256::build();
      foreach (generator[j]) generator[j] = 0;
      generator[0] = 1;
      for (int i = 0; i < PARITY_SYMBOLS; i++) begin
        byte unsigned root;
        root = byte'(gf256::exp_table[i]);
        foreach (next[j]) next[j] = 0;
        for (int j = 0; j <= i; j++) begin
          next[j] ^= generator[j];
          next[j+1] ^= gf256::mul(generator[j], root);
        end
        generator = next;
      end
    endfunction

    function void encode(input byte unsigned message[DATA_SYMBOLS],
                         output byte unsigned parity[PARITY_SYMBOLS]);
      byte unsigned work[255];
      foreach (work[i]) work[i] = i < DATA_SYMBOLS ? message[i] : 0;
      for (int i = 0; i < DATA_SYMBOLS; i++) begin
        byte unsigned coefficient;
        coefficient = work[i];
        if (coefficient != 0) begin
          for (int j = 1; j <= PARITY_SYMBOLS; j++) begin
            work[i+j] ^= gf256::mul(generator[j], coefficient);
          end
        end
      end
      for (int k = 0; k < PARITY_SYMBOLS; k++) parity[k] = work[DATA_SYMBOLS+k];
    endfunction
  endclass

  // SCRAMBLER KEYSTREAM, ONE BIT AT A TIME
  class scrambler_model;
    byte unsigned keystream[OTU_BYTES];

    function new();
      bit bits  [];
      int count;
      count = (OTU_BYTES - 3) * 8;
      bits  = new[count];
      for (int n = 0; n < count; n++) begin
        bits[n] = n < 16 ? 1'b1 : bits[n-1] ^ bits[n-3] ^ bits[n-12] ^ bits[n-16];
      end
      for (int i = 0; i < 3; i++) keystream[i] = 0;
      for (int i = 3; i < OTU_BYTES; i++) begin
        byte unsigned value;
        value = 0;
        for (int b = 0; b < 8; b++) value = byte'({value, bits[(i-3)*8+b]});
        keystream[i] = value;
      end
    endfunction
  endclass

  // ODU4 SOURCE FRAMES, REPRODUCIBLE FROM THEIR SEQUENCE NUMBER
  class odu_source;
    int unsigned first_mfas;

    function new(int unsigned first_mfas);
      this.first_mfas = first_mfas;
    endfunction

    function byte unsigned mfas(int seq);
      return byte'((first_mfas + seq) % 256);
    endfunction

    function void frame(int seq, output odu_frame_t bytes);
      int unsigned state;
      state = 32'h9E3779B9 ^ (seq * 32'h01000193 + 1);
      for (int i = 0; i < ODU_BYTES; i++) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        bytes[i] = byte'(state >> 11);
      end
    endfunction
  endclass

  // TRANSMITTER MODEL
  class ltx_model;
    rs_model rs;
    scrambler_model scrambler;
    int maint;
    bit [1:0] mode[LEVELS];
    bit [2:0] stat[LEVELS];
    byte unsigned tti[LEVELS+1][TTI_BYTES];
    int pending[LEVELS+1];  // SM last
    bit bdi[LEVELS];
    bit sm_bdi;
    bit sm_biae;
    longint bei_received;
    longint bei_sent;
    longint bei_cleared;  // pending counts dropped by a reset

    function new();
      rs = new();
      scrambler = new();
      maint = 0;
      reset_state();
    endfunction

    function void reset_state();
      foreach (tti[t, i]) tti[t][i] = 0;
      foreach (pending[l]) begin
        bei_cleared += pending[l];
        pending[l] = 0;
      end
      foreach (bdi[l]) bdi[l] = 0;
      sm_bdi  = 0;
      sm_biae = 0;
    endfunction

    static function int clip(int bei);
      return bei > 8 ? 0 : bei;
    endfunction

    function void back(am_back_t value);
      for (int l = 0; l < LEVELS; l++) begin
        pending[l] += clip(int'(value.bei[l]));
        bei_received += clip(int'(value.bei[l]));
        bdi[l] = value.bdi[l];
      end
      pending[LEVELS] += clip(int'(value.sm_bei));
      bei_received += clip(int'(value.sm_bei));
      sm_bdi  = value.sm_bdi;
      sm_biae = value.sm_biae;
    endfunction

    function int take(int level);
      int sent;
      sent = pending[level] > 8 ? 8 : pending[level];
      pending[level] -= sent;
      bei_sent += sent;
      return sent;
    endfunction

    // SM status is sampled when a frame starts
    function byte unsigned sm_status();
      if (sm_biae) return byte'({4'b1011, sm_bdi, 3'b000});
      return byte'({4'(take(LEVELS)), sm_bdi, 3'b000});
    endfunction

    function bit source(int level);
      return mode[level][0];
    endfunction

    function byte unsigned pattern_byte(int code);
      case (code)
        2: return OCI_BYTE;
        3: return LCK_BYTE;
        default: return AIS_BYTE;
      endcase
    endfunction

    // Unscrambled OTU4 frame, with pattern 0 for none or an am_maint_e code
    function void build(input odu_frame_t odu_in, input byte unsigned mfas, input int pattern,
                        input byte unsigned bip, input byte unsigned sm_byte,
                        input byte unsigned tti_bytes[LEVELS+1], output otu_frame_t otu);
      odu_frame_t   odu;
      byte unsigned message[  DATA_SYMBOLS];
      byte unsigned parity [PARITY_SYMBOLS];
      odu = odu_in;
      if (pattern != 0) begin
        for (int i = 0; i < ODU_BYTES; i++) begin
          if (i >= 7) odu[i] = pattern_byte(pattern);
        end
      end
      odu[0] = 8'hF6;
      odu[1] = 8'hF6;
      odu[2] = 8'h28;
      odu[3] = mfas;
      odu[4] = tti_bytes[0];
      odu[5] = bip;
      odu[6] = sm_byte;
      if (pattern == 0) begin
        for (int l = 0; l < LEVELS; l++) begin
          if (source(l)) begin
            odu[ODU_ROW+l]   = tti_bytes[l+1];
            odu[2*ODU_ROW+l] = bip;
            odu[3*ODU_ROW+l] = byte'({4'(take(l)), bdi[l], stat[l]});
          end
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        for (int j = 0; j < ODU_ROW; j++) otu[OTU_ROW*r+j] = odu[ODU_ROW*r+j];
        for (int c = 0; c < FEC_CODEWORDS; c++) begin
          for (int k = 0; k < DATA_SYMBOLS; k++) message[k] = otu[OTU_ROW*r+c+16*k];
          rs.encode(message, parity);
          for (int k = 0; k < PARITY_SYMBOLS; k++) otu[OTU_ROW*r+ODU_ROW+c+16*k] = parity[k];
        end
      end
    endfunction

    // BIP-8 over columns 8 to 3824 of an unscrambled OTU4 frame
    static function byte unsigned bip(input otu_frame_t otu);
      byte unsigned sum;
      sum = 0;
      for (int r = 0; r < ROWS; r++) begin
        for (int j = 7; j < ODU_ROW; j++) sum ^= otu[OTU_ROW*r+j];
      end
      return sum;
    endfunction

    // Codewords of a frame whose parity differs from the model encoder
    function int parity_errors(input otu_frame_t otu);
      byte unsigned message[DATA_SYMBOLS];
      byte unsigned parity[PARITY_SYMBOLS];
      int errors;
      errors = 0;
      for (int r = 0; r < ROWS; r++) begin
        for (int c = 0; c < FEC_CODEWORDS; c++) begin
          bit bad;
          for (int k = 0; k < DATA_SYMBOLS; k++) message[k] = otu[OTU_ROW*r+c+16*k];
          rs.encode(message, parity);
          bad = 0;
          for (int k = 0; k < PARITY_SYMBOLS; k++) begin
            if (otu[OTU_ROW*r+ODU_ROW+c+16*k] != parity[k]) bad = 1;
          end
          errors += bad;
        end
      end
      return errors;
    endfunction
  endclass

endpackage
