// Frame map, geometry and inter-unit types shared by every Allemande-MXP unit.
package am_pkg;

  // WORD AND LANE GEOMETRY
  localparam int unsigned WORD_BITS = 256;
  localparam int unsigned WORD_BYTES = 32;
  localparam int unsigned LANE_BITS = 64;
  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = 2;
  localparam int unsigned PORTS = 2;

  // OTU4 AND ODU FRAME
  localparam int unsigned ROWS = 4;
  localparam int unsigned OTU_COLS = 4080;
  localparam int unsigned ODU_COLS = 3824;
  localparam int unsigned OTU_FRAME_BYTES = ROWS * OTU_COLS;
  localparam int unsigned ODU_FRAME_BYTES = ROWS * ODU_COLS;
  localparam int unsigned OTU_BEATS = 510;
  localparam int unsigned ODU_WORDS = 478;
  localparam int unsigned PAYLOAD_WORDS = 477;
  localparam int unsigned BEAT_W = 9;
  localparam int unsigned WORD_W = 9;
  localparam int unsigned FEC_WORDS_PER_ROW = 8;

  // Row starts as (beat or word, lane); odd rows start at lane 2
  localparam logic [ROWS-1:0][BEAT_W-1:0] OTU_ROW_BEAT = {9'd382, 9'd255, 9'd127, 9'd0};
  localparam logic [ROWS-1:0][WORD_W-1:0] ODU_ROW_WORD = {9'd358, 9'd239, 9'd119, 9'd0};
  localparam logic [ROWS-1:0][LANE_W-1:0] ROW_LANE = {2'd2, 2'd0, 2'd2, 2'd0};

  // OVERHEAD LANE BYTES (byte k of a lane sits at bits [63-8k -: 8])
  localparam int unsigned OH_FAS0 = 0;
  localparam int unsigned OH_FAS2 = 2;
  localparam int unsigned OH_MFAS = 3;
  localparam int unsigned OH_SM_TTI = 4;
  localparam int unsigned OH_SM_BIP = 5;
  localparam int unsigned OH_SM_STAT = 6;
  localparam int unsigned OH_OPU = 7;
  localparam logic [23:0] FAS_PATTERN = 24'hF6F628;
  localparam int unsigned FAS_BITS = 24;

  // BYTE PATTERNS
  localparam logic [7:0] AIS_BYTE = 8'hFF;
  localparam logic [7:0] OCI_BYTE = 8'h66;
  localparam logic [7:0] LCK_BYTE = 8'h55;

  // MONITORING LEVELS
  localparam int unsigned LEVELS = 7;
  localparam int unsigned LEVEL_PM = 0;
  localparam int unsigned TTI_BYTES = 64;
  localparam int unsigned TTI_SAPI_DAPI_BYTES = 32;

  typedef enum logic [1:0] {
    MODE_TRANSPARENT = 2'd0,
    MODE_SOURCE      = 2'd1,
    MODE_SINK        = 2'd2,
    MODE_BOTH        = 2'd3
  } am_level_mode_e;

  typedef enum logic [2:0] {
    STAT_NO_SOURCE = 3'b000,
    STAT_NORMAL    = 3'b001,
    STAT_IAE       = 3'b010,
    STAT_LCK       = 3'b101,
    STAT_OCI       = 3'b110,
    STAT_AIS       = 3'b111
  } am_stat_e;

  typedef enum logic [1:0] {
    MAINT_NONE = 2'd0,
    MAINT_AIS  = 2'd1,
    MAINT_OCI  = 2'd2,
    MAINT_LCK  = 2'd3
  } am_maint_e;

  // FEC
  localparam int unsigned FEC_CODEWORDS = 16;
  localparam int unsigned RS_N = 255;
  localparam int unsigned RS_K = 239;
  localparam int unsigned RS_PARITY = 16;
  localparam int unsigned RS_T = 8;
  localparam logic [8:0] GF_POLY = 9'h11D;

  // SCRAMBLER (1 + x + x^3 + x^12 + x^16, all-ones at the MFAS byte)
  localparam logic [15:0] SCRAMBLER_SEED = 16'hFFFF;

  // MULTIPLEXING
  localparam int unsigned SLOTS = 80;
  // A layout or netlist build at reduced size sets AM_CONTEXTS (8 contexts on the full 80 slots)
`ifdef AM_CONTEXTS
  localparam int unsigned CONTEXTS = `AM_CONTEXTS;
`else
  localparam int unsigned CONTEXTS = 80;
`endif
  localparam int unsigned CTX_INDEX_W = $clog2(CONTEXTS);  // index into a per-context array
  localparam int unsigned SLOT_W = 7;
  localparam int unsigned CTX_W = 7;
  localparam int unsigned MF_FRAMES = 80;
  localparam int unsigned MF_W = 7;
  localparam int unsigned CM_W = 16;
  localparam int unsigned CM_FRAC_W = 16;
  localparam int unsigned FILL_W = 12;
  localparam logic [7:0] JC_CRC_POLY = 8'h0D;

  typedef enum logic [2:0] {
    ODU0    = 3'd0,
    ODU1    = 3'd1,
    ODU2    = 3'd2,
    ODU2E   = 3'd3,
    ODU3    = 3'd4,
    ODUFLEX = 3'd5
  } am_odu_kind_e;

  // AMP carrier geometry
  localparam int unsigned CARRIER_SLOTS_MAX = 16;

  // TRIBUTARY BUFFER
  localparam int unsigned TBUF_WORDS = 2048;
  localparam int unsigned TBUF_PAGE_WORDS = 4;
  localparam int unsigned TBUF_PAGES = 512;
  localparam int unsigned TBUF_PAGE_W = 9;
  localparam int unsigned TBUF_PAGES_PER_SLOT = 5;
  localparam int unsigned TBUF_POOL_PAGES = 112;
  localparam int unsigned TBUF_CAP_PAGES = 16;
  localparam int unsigned TBUF_BANKS = 8;
  localparam int unsigned TBUF_RD_LATENCY = 4;  // accepted read to data, in cycles

  // STREAM TYPES

  // Line beat, framed: index 0..509 within the OTU4 frame
  typedef struct packed {
    logic oof;
    logic lof;
    logic oom;
    logic lom;
    logic miss;  // FAS and MFAS of this frame both missed
  } am_align_t;

  typedef struct packed {
    am_align_t align;
    logic [BEAT_W-1:0] index;
    logic [WORD_BITS-1:0] data;
  } am_beat_t;

  // ODU4 frame word: index 0..477; mfas is the OTU MFAS of the frame
  typedef struct packed {
    logic sf;
    logic skip;  // frame not demapped, its FAS and MFAS both missed
    logic unaligned;  // OOF, OOM or an index slip since the last word
    logic [7:0] mfas;
    logic [WORD_W-1:0] index;
    logic [WORD_BITS-1:0] data;
  } am_odu_word_t;

  // Word of one context's LO ODU stream; sof marks word 0 of its frame
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic sof;
    logic [WORD_BITS-1:0] data;
  } am_ctx_word_t;

  // Cm that governs the next multiframe of one context
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [CM_W-1:0]  cm;
  } am_cm_evt_t;

  // Backward values from a port's receiver to the same port's transmitter,
  // one update per received frame (valid qualifies bei counts)
  typedef struct packed {
    logic sm_bdi;
    logic sm_biae;
    logic [3:0] sm_bei;
    logic [LEVELS-1:0] bdi;
    logic [LEVELS-1:0][3:0] bei;
  } am_back_t;

  // TABLES

  typedef struct packed {
    logic valid;
    logic [CTX_W-1:0] ctx;
  } am_slot_entry_t;

  typedef struct packed {
    logic enable;
    am_odu_kind_e kind;
    logic sub;  // AMP sub-tributary of parent
    logic [CTX_W-1:0] parent;
    logic [SLOT_W-1:0] slot_count;  // ODU4 slots (direct) or carrier slots (sub)
    logic [SLOT_W-1:0] first_slot;  // lowest ODU4 slot or lowest carrier slot
    logic [CARRIER_SLOTS_MAX-1:0] carrier_slots;  // sub: carrier slot mask
    logic [CM_W+CM_FRAC_W-1:0] cm_nominal;  // words per multiframe, UQ16.16
  } am_ctx_cfg_t;

  typedef struct packed {
    logic bank;
    logic is_ctx;
    logic [CTX_W-1:0] index;
    am_slot_entry_t slot;
    am_ctx_cfg_t cfg;
  } am_tbl_wr_t;

  // UNIT CONFIGURATION, STATUS AND EVENTS
  // Each unit owns its own section below.

  // Overhead TTI byte write, broadcast by am_csr.
  // level 0 is SM, 1 is PM, 2 to 7 are TCM1 to TCM6.
  typedef struct packed {
    logic port;
    logic expected;  // 0 transmit TTI (64 bytes), 1 expected SAPI/DAPI (32 bytes)
    logic [2:0] level;
    logic [5:0] index;
    logic [7:0] data;
  } am_tti_wr_t;

  typedef struct packed {
    logic tim;
    logic bdi;
    logic ais;
    logic oci;
    logic lck;
    logic ltc;
    logic iae;
    logic biae;
  } am_defects_t;

  // SECTION am_lrx
  typedef struct packed {
    logic [15:0] lof_frames;  // persistence of OOF before LOF, and of IF before clear
    logic [15:0] lom_frames;
    logic [15:0] los_cycles;  // clk cycles without rx valid that declare LOS
  } am_lrx_cfg_t;

  typedef struct packed {
    am_align_t align;
    logic los;
    logic [7:0] offset;  // bit offset in force
  } am_lrx_status_t;

  typedef struct packed {
    logic oof_entry;
    logic fas_error;
    logic mfas_error;
  } am_lrx_evt_t;
  // END am_lrx

  // SECTION am_fecd
  typedef struct packed {
    logic bypass;  // pass data uncorrected, still count
  } am_fecd_cfg_t;

  typedef struct packed {
    logic [5:0] bytes;  // corrected bytes
    logic [8:0] ones;  // corrected 1 to 0 bits
    logic [8:0] zeros;  // corrected 0 to 1 bits
    logic [4:0] uncorrectable;  // codewords
  } am_fecd_evt_t;
  // END am_fecd

  // SECTION am_ohm
  typedef struct packed {
    logic [LEVELS-1:0][1:0] mode;  // am_level_mode_e per level, PM first
    logic [LEVELS:0] tim_enable;    // SM is bit LEVELS
    logic [7:0] persist_frames;     // frames for defect entry and exit
  } am_ohm_cfg_t;

  typedef struct packed {
    logic server_fail;
    am_defects_t sm;
    logic [LEVELS-1:0] level_active;
    am_defects_t [LEVELS-1:0] level;
  } am_ohm_status_t;

  typedef struct packed {
    logic [3:0] sm_bip;
    logic [3:0] sm_bei;
    logic [LEVELS-1:0][3:0] bip;
    logic [LEVELS-1:0][3:0] bei;
  } am_ohm_evt_t;
  // END am_ohm

  // SECTION am_ltx
  typedef struct packed {
    logic enable;
    am_maint_e maint;
    logic [LEVELS-1:0][1:0] mode;
    logic [LEVELS:0][2:0] stat;  // transmitted STAT per level, SM ignores it
  } am_ltx_cfg_t;

  typedef struct packed {
    logic underrun;
    logic overrun;
  } am_ltx_evt_t;
  // END am_ltx

  // SECTION am_gmx
  typedef struct packed {
    logic [15:0] ais_idle_cycles;  // ingress silence that turns a context to ODU-AIS
  } am_gmx_cfg_t;

  typedef struct packed {
    logic bank;
    logic switch_pending;
    logic [MF_W-1:0] mf_index;
  } am_gmx_status_t;

  // Cycles from a cycle with any ltx_gmx_pull high to the word it buys, two of them in the AMP mux
  localparam int unsigned GMX_PULL_LATENCY = TBUF_RD_LATENCY + 8;

  // Cycles from a mapper read to its word at the mapper: the buffer, two AMP mux stages and the
  // output register of the LO overhead tap
  localparam int unsigned GMX_RD_LATENCY = TBUF_RD_LATENCY + 3;

  // Context fields kept by the GMP mapper and demapper
  typedef struct packed {
    logic enable;
    logic sub;
    logic [SLOT_W-1:0] slot_count;
    logic [SLOT_W-1:0] first_slot;
    logic [CM_W+CM_FRAC_W-1:0] cm_nominal;
  } am_gmx_ctx_t;
  // END am_gmx

  // SECTION am_gdm
  typedef struct packed {
    logic bank;
    logic bank_locked;
    logic [MF_W-1:0] mf_index;
  } am_gdm_status_t;

  typedef struct packed {
    logic jc_error;
    logic jc_corrected;
    logic [CTX_W-1:0] ctx;
  } am_gdm_evt_t;
  // END am_gdm

  // SECTION am_tbuf
  typedef struct packed {
    logic overflow;
    logic underflow;
    logic [CTX_W-1:0] ctx;
  } am_tbuf_evt_t;
  // END am_tbuf

  // SECTION am_pace
  typedef struct packed {
    logic underflow;
    logic [CTX_W-1:0] ctx;
  } am_pace_evt_t;
  // END am_pace

  // SECTION am_looh
  // Signal fail of one context on one port, from the receive taps toward the selectors
  typedef struct packed {
    logic pm_sf;  // PM AIS, OCI, LCK or TIM declared on a sink PM
    logic [LEVELS-2:0] tcm_tsf;  // TSF of TCM1 (bit 0) to TCM6 (bit 5), sink levels only
  } am_looh_sf_t;

  localparam int unsigned LOOH_TAPS = 6;
  localparam int unsigned LOOH_TAP_TX_OUTER = 0;
  localparam int unsigned LOOH_TAP_TX_INNER = 1;
  localparam int unsigned LOOH_TAP_RX_OUTER = 2;  // port p at 2 + p
  localparam int unsigned LOOH_TAP_RX_INNER = 4;  // port p at 4 + p
  localparam int unsigned LOOH_PERSIST_W = 3;
  localparam int unsigned LOOH_ADDR_W = 12;  // word address inside the 16 KiB window

  typedef enum logic [1:0] {
    LOOH_JOB_ROW2 = 2'd0,
    LOOH_JOB_ROW3 = 2'd1,
    LOOH_JOB_ROW4 = 2'd2,
    LOOH_JOB_TX   = 2'd3
  } am_looh_kind_e;

  // Overhead of one row of one frame, from a tap to the engine
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    am_looh_kind_e kind;
    logic frame_ok;
    logic bip_ok;
    logic [7:0] mfas;
    logic [7:0] bip;  // BIP-8 of the previous frame
    logic [LEVELS-1:0][7:0] bytes;  // overhead lane bytes 0 to 6, level l in byte l
  } am_looh_job_t;

  // Per-context configuration held by am_looh
  typedef struct packed {
    am_maint_e egr_maint;
    am_maint_e tx_maint;
    logic [LEVELS-1:0] tim_enable;
    logic [LEVELS-1:0][1:0] mode;  // am_level_mode_e per level, PM first
    logic enable;
  } am_looh_ctx_cfg_t;

  // Prepared transmit overhead of one context, looked up by a transmit tap
  typedef struct packed {
    logic enable;
    logic [LEVELS-1:0] source;
    am_maint_e maint;
    logic [LEVELS-1:0][7:0] tti;
    logic [LEVELS-1:0][7:0] status;
  } am_looh_prep_t;

  // Register access from am_csr into the window 0x8000 to 0xBFFF
  typedef struct packed {
    logic write;
    logic [LOOH_ADDR_W-1:0] addr;
    logic [31:0] wdata;
  } am_looh_reg_req_t;
  // END am_looh

  // SECTION am_snc
  localparam int unsigned SNC_HOLDOFF_W = 24;  // up to 19.5 s of ODU4 frames
  localparam int unsigned SNC_WTR_W = 30;  // up to 20.9 min of ODU4 frames
  localparam int unsigned SNC_ADDR_W = 10;  // word address in the 4 KB register window
  localparam logic [SNC_WTR_W-1:0] SNC_WTR_RESET = SNC_WTR_W'(256_916_400);  // 5 minutes

  typedef enum logic [2:0] {
    SNC_CMD_CLEAR = 3'd0,
    SNC_CMD_LO    = 3'd1,
    SNC_CMD_FS    = 3'd2,
    SNC_CMD_MS_P  = 3'd3,
    SNC_CMD_MS_W  = 3'd4
  } am_snc_cmd_e;

  // Request codes as shown in SNC_STATUS, in rising priority except that MS-P and MS-W share one
  typedef enum logic [3:0] {
    SNC_REQ_NR   = 4'd0,
    SNC_REQ_DNR  = 4'd1,
    SNC_REQ_WTR  = 4'd2,
    SNC_REQ_MS_W = 4'd3,
    SNC_REQ_MS_P = 4'd4,
    SNC_REQ_SF   = 4'd5,
    SNC_REQ_FS   = 4'd6,
    SNC_REQ_SF_P = 4'd7,
    SNC_REQ_LO   = 4'd8
  } am_snc_req_e;

  // Word address in the selector window: {status half, context, register}
  typedef logic [SNC_ADDR_W-1:0] am_snc_addr_t;
  typedef logic [31:0] am_snc_data_t;

  typedef struct packed {
    am_snc_addr_t addr;
    am_snc_data_t data;
  } am_snc_wr_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;  // context whose selector moved
  } am_snc_evt_t;

  // Selector state of one context, written back by each visit
  typedef struct packed {
    logic sel;  // 0 working (port 0), 1 protection (port 1)
    am_snc_req_e req;
    logic [PORTS-1:0] sf;  // declared after hold-off
    logic [PORTS-1:0] defect;  // raw, as sampled by the visit
    logic [PORTS-1:0] holdoff_run;
  } am_snc_state_t;

  // Settings and state of one context, one row of the selector RAM
  typedef struct packed {
    logic revertive;
    logic [SNC_HOLDOFF_W-1:0] holdoff;
    logic [SNC_WTR_W-1:0] wtr;
    am_snc_cmd_e command;
    am_snc_state_t state;
    logic [PORTS-1:0][SNC_HOLDOFF_W-1:0] holdoff_left;
    logic [SNC_WTR_W-1:0] wtr_left;
  } am_snc_row_t;
  // END am_snc

  // SECTION am_amp
  localparam int unsigned AMP_CARRIERS = 20;  // carrier state entries, both banks together
  localparam int unsigned AMP_CAR_W = 5;
  localparam int unsigned AMP_SLOT_W = 4;  // carrier slot, 0 to 15
  localparam int unsigned AMP_POS_W = 11;  // sub-tributary position, up to 1907

  typedef enum logic [1:0] {
    JC_NOMINAL = 2'b00,
    JC_NJO_DATA = 2'b01,
    JC_UNUSED = 2'b10,
    JC_PJO_STUFF = 2'b11
  } am_jc_e;

  // Carrier slot of payload word w of carrier frame f, (477 f + w) mod S, and 477 is 13 mod 16
  function automatic logic [AMP_SLOT_W-1:0] carrier_slot(input logic [AMP_SLOT_W-1:0] word_low,
                                                          input logic [AMP_SLOT_W-1:0] f,
                                                          input logic [AMP_SLOT_W-1:0] mask);
    return (word_low + {f[0], 3'b000} + {f[1:0], 2'b00} + f) & mask;
  endfunction

  // Position decision shared by the GMP mapper and the AMP mux
  typedef enum logic [1:0] {
    MODE_DATA  = 2'd0,
    MODE_AIS   = 2'd1,
    MODE_PROBE = 2'd2
  } am_place_mode_e;

  typedef enum logic [2:0] {
    KIND_STUFF = 3'd0,
    KIND_DATA  = 3'd1,
    KIND_FILL  = 3'd2,
    KIND_AIS   = 3'd3,
    KIND_PROBE = 3'd4
  } am_place_kind_e;

  // LO frame delineation of one context, shared by the GMP demapper and the AMP demux
  typedef struct packed {
    logic [WORD_W-1:0] pos;  // word of the predicted LO frame
    logic cand;
    logic locked;
    logic [2:0] miss;
    logic ais;  // every word of the frame so far is ODU-AIS
    logic rephase;  // words were lost since the last FAS
  } am_lo_frame_t;

  // One decided carrier word, waiting for the mapper to take it
  typedef struct packed {
    am_place_kind_e kind;
    logic read;
    logic [CTX_W-1:0] sub;
    logic [WORD_W-1:0] lo_word;
    logic [7:0] lo_mfas;
    logic announce;
    logic odu3;
  } am_amp_desc_t;

  // A carrier or direct word on its way back from the ingress buffer
  typedef struct packed {
    logic valid;
    logic carrier;
    logic [CTX_W-1:0] ctx;
    logic [AMP_CAR_W-1:0] entry;
    logic [WORD_W-1:0] k;
    logic [7:0] mfas;
    logic [AMP_SLOT_W-1:0] f;
    logic announce;
    logic consume;
    am_place_kind_e kind;
    logic read;
    logic [CTX_W-1:0] sub;
    logic [WORD_W-1:0] lo_word;
    logic [7:0] lo_mfas;
  } am_amp_late_t;

  // Context fields kept by the AMP mux and demux
  typedef struct packed {
    logic enable;
    logic sub;
    logic placed;  // sub-tributary that passes sub_fits under a sound carrier
    am_odu_kind_e kind;
    logic [CTX_W-1:0] parent;
    logic [AMP_SLOT_W-1:0] first_slot;
    logic [CARRIER_SLOTS_MAX-1:0] carrier_slots;
  } am_amp_ctx_t;

  typedef struct packed {
    logic bank;
    logic locked;  // an accepted bank is in force
    logic in_mf;
    logic fail;
  } am_amp_rx_status_t;

  // Status of one carrier, indexed by its context
  typedef struct packed {
    logic carrier;
    logic tx_bank;
    logic tx_announce;
    am_amp_rx_status_t [PORTS-1:0] rx;
  } am_amp_car_status_t;

  typedef struct packed {
    logic [AMP_CAR_W-1:0] used;
    logic full;
  } am_amp_status_t;

  // Request from the mapper to the buffer read port, through the AMP mux
  typedef struct packed {
    logic carrier;  // build a word of this carrier instead of reading the buffer
    logic [CTX_W-1:0] ctx;
  } am_amp_rd_t;

  // Cycles from a mapper read request to the word the AMP mux returns
  localparam int unsigned AMP_MUX_LATENCY = TBUF_RD_LATENCY + 2;
  // Cycles from a carrier word into the demux to the sub-tributary word it gives
  localparam int unsigned AMP_DMX_LATENCY = 5;
  // END am_amp

  // SECTION am_csr
  localparam int unsigned AXIL_ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  // END am_csr

  // FUNCTIONS

  // JC3 over JC1 and JC2, x^8 + x^3 + x^2 + 1, MSB first, zero seed
  function automatic logic [7:0] jc_crc8(input logic [15:0] cm);
    logic [7:0] crc;
    crc = 8'h00;
    for (int i = 15; i >= 0; i--) begin
      if (crc[7] ^ cm[i]) begin
        crc = {crc[6:0], 1'b0} ^ JC_CRC_POLY;
      end else begin
        crc = {crc[6:0], 1'b0};
      end
    end
    return crc;
  endfunction

  // Byte k (0 = first on the line) of a word
  function automatic logic [7:0] word_byte(input logic [WORD_BITS-1:0] word, input int unsigned k);
    return word[WORD_BITS-1-8*k-:8];
  endfunction

  // Context numbers 0 to 127 travel in CTX_W bits, and only those below CONTEXTS have state. The
  // check is a compare against a constant, and the index drops no bit in the full build.
  function automatic logic ctx_valid(input logic [CTX_W-1:0] ctx);
    return 32'(ctx) < CONTEXTS;
  endfunction

  function automatic logic [CTX_INDEX_W-1:0] ctx_index(input logic [CTX_W-1:0] checked_ctx);
    return checked_ctx[CTX_INDEX_W-1:0];
  endfunction

  // CARRIER AND SUB-TRIBUTARY CHECKS
  // The buffer and the AMP unit both apply them, so a faulty entry never reaches the pages or
  // the carrier words of another context.
  function automatic logic carrier_kind(input logic enable, input logic sub,
                                        input am_odu_kind_e kind);
    return enable && !sub && (kind == ODU2 || kind == ODU3);
  endfunction

  // ODU1 in ODU2 (carrier slots 0 to 3), ODU1 in ODU3 (0 to 15), ODU2 in ODU3 (0, 4, 8 or 12)
  function automatic logic sub_fits(input am_odu_kind_e parent_kind, input am_odu_kind_e kind,
                                    input logic [SLOT_W-1:0] first_slot);
    if (parent_kind == ODU3 && kind == ODU2) begin
      return 32'(first_slot) < CARRIER_SLOTS_MAX && first_slot[1:0] == 2'b00;
    end
    if (parent_kind == ODU3 && kind == ODU1) begin
      return 32'(first_slot) < CARRIER_SLOTS_MAX;
    end
    if (parent_kind == ODU2 && kind == ODU1) begin
      return 32'(first_slot) < CARRIER_SLOTS_MAX / 4;
    end
    return 1'b0;
  endfunction

  // Lane k (0 = bits 255:192) of a word
  function automatic logic [LANE_BITS-1:0] word_lane(input logic [WORD_BITS-1:0] word,
                                                     input int unsigned k);
    return word[WORD_BITS-1-LANE_BITS*k-:LANE_BITS];
  endfunction

endpackage
