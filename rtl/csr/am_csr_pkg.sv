// Address map, register types and address decode of the register block.
package am_csr_pkg;

  import am_pkg::*;

  // CONSTANTS
  localparam logic [AXIL_DATA_W-1:0] CHIP_ID = 32'h414D_5850;
  localparam logic [AXIL_DATA_W-1:0] CHIP_VERSION = 32'h0001_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned PORT_COUNTERS = 25;
  localparam int unsigned CTX_COUNTERS = 5;
  localparam int unsigned SNC_SWITCHES = 4;  // context counter column of selector switches
  localparam int unsigned COUNTER_SEL_W = $clog2(CTX_COUNTERS);
  localparam int unsigned INC_W = 9;
  localparam int unsigned IRQ_BITS = 21;
  localparam int unsigned CTX_WORDS = 3;
  localparam int unsigned TTI_BYTES_PER_WORD = 4;
  localparam int unsigned REGIONS = 8;

  // Global register word addresses (byte address / 4)
  localparam logic [5:0] GW_ID = 6'h00;
  localparam logic [5:0] GW_VERSION = 6'h01;
  localparam logic [5:0] GW_CTRL = 6'h02;
  localparam logic [5:0] GW_IRQ_STATUS = 6'h04;
  localparam logic [5:0] GW_IRQ_MASK = 6'h05;
  localparam logic [5:0] GW_TABLE_CTRL = 6'h08;
  localparam logic [5:0] GW_GMX_CFG = 6'h0C;
  localparam logic [5:0] GW_CTX_SF0 = 6'h14;
  localparam logic [5:0] GW_CTX_SF1 = 6'h15;
  localparam logic [5:0] GW_CTX_SF2 = 6'h16;

  // Per-port register word offsets
  localparam logic [6:0] PW_LRX_STATUS = 7'h00;
  localparam logic [6:0] PW_LOF_FRAMES = 7'h01;
  localparam logic [6:0] PW_LOM_FRAMES = 7'h02;
  localparam logic [6:0] PW_LOS_CYCLES = 7'h03;
  localparam logic [6:0] PW_LTX_CTRL = 7'h04;
  localparam logic [6:0] PW_LEVEL_MODE = 7'h05;
  localparam logic [6:0] PW_OHM_CFG = 7'h06;
  localparam logic [6:0] PW_LTX_STAT = 7'h07;
  localparam logic [6:0] PW_OHM_STATUS = 7'h08;
  localparam logic [6:0] PW_LEVEL_STATUS = 7'h09;
  localparam logic [6:0] PW_FECD_CFG = 7'h10;
  localparam logic [6:0] PW_SNAP = 7'h20;
  localparam logic [6:0] PW_LIVE = 7'h60;

  // Read regions
  typedef enum logic [3:0] {
    REGION_GLOBAL = 4'd0,
    REGION_PORT   = 4'd1,
    REGION_SLOT   = 4'd2,
    REGION_CTX    = 4'd3,
    REGION_COUNT  = 4'd4,
    REGION_TTI    = 4'd5,
    REGION_SNC    = 4'd6,
    REGION_AMP    = 4'd7,
    REGION_LOOH   = 4'd8,
    REGION_NONE   = 4'd9
  } region_e;

  // Decoded address
  typedef struct packed {
    region_e region;
    logic port;
    logic [6:0] word;  // register word inside a region
    logic [CTX_W-1:0] index;  // slot or context
  } decode_t;

  // Per-port register file
  typedef struct packed {
    logic [15:0] lof_frames;
    logic [15:0] lom_frames;
    logic [15:0] los_cycles;
    logic [1:0] maint;
    logic [2*LEVELS-1:0] level_mode;
    logic [7:0] persist_frames;
    logic [7:0] tim_enable;
    logic [3*LEVELS-1:0] ltx_stat;
    logic fecd_bypass;
  } port_regs_t;

  localparam port_regs_t PORT_REGS_RESET = '{
      lof_frames: 16'd2568,
      lom_frames: 16'd2568,
      los_cycles: 16'd4096,
      maint: 2'd0,
      level_mode: 14'h0003,
      persist_frames: 8'd3,
      tim_enable: 8'd0,
      ltx_stat: 21'h000001,
      fecd_bypass: 1'b0
  };

  function automatic decode_t decode_address(input logic [AXIL_ADDR_W-1:2] addr);
    decode_t d;
    d = '0;
    d.region = REGION_NONE;
    d.word = addr[8:2];
    d.port = addr[9];
    if (addr[15:8] == 8'h00) begin
      d.region = REGION_GLOBAL;
      d.word   = {1'b0, addr[7:2]};
    end else if (addr[15:10] == 6'b000001) begin
      d.region = REGION_PORT;
    end else if (addr[15:9] == 7'b0001_000) begin
      d.index = addr[8:2];
      if (addr[8:2] < 7'(SLOTS)) d.region = REGION_SLOT;
    end else if (addr[15:12] == 4'h2) begin
      d.index = addr[10:4];
      d.word  = {5'd0, addr[3:2]};
      if (addr[11] == 1'b0 && addr[10:4] < 7'(CONTEXTS) && addr[3:2] < 2'(CTX_WORDS)) begin
        d.region = REGION_CTX;
      end
    end else if (addr[15:12] == 4'h3) begin
      d.port = addr[10];
      d.word = {3'd0, addr[5:2]};
      if (addr[11] == 1'b0 && !(addr[6] && addr[5])) d.region = REGION_TTI;
    end else if (addr[15:13] == 3'b010) begin
      d.index = addr[10:4];
      d.word  = {4'd0, addr[12], addr[3:2]};
      if (addr[11] == 1'b0 && addr[10:4] < 7'(CONTEXTS)) d.region = REGION_COUNT;
    end else if (addr[15:12] == 4'h6) begin
      d.index = addr[10:4];
      d.word  = {4'd0, addr[11], addr[3:2]};
      if (addr[10:4] < 7'(CONTEXTS)) d.region = REGION_SNC;
    end else if (addr[15:14] == 2'b10) begin
      d.region = REGION_LOOH;
    end else if (addr[15:12] == 4'h7) begin
      d.index = addr[8:2];
      d.word  = {4'd0, addr[11:9]};
      if ((addr[11:10] == 2'b00 && addr[8:2] < 7'(CONTEXTS)) || addr[11:2] == 10'h100) begin
        d.region = REGION_AMP;
      end
    end
    return d;
  endfunction

  // CARRIER_STATUS fields, port 1 above port 0
  function automatic logic [11:0] amp_carrier_word(input am_amp_car_status_t status);
    logic [11:0] word;
    word = '0;
    word[0] = status.carrier;
    word[1] = status.tx_bank;
    word[2] = status.tx_announce;
    for (int unsigned p = 0; p < PORTS; p++) begin
      word[4+4*p] = status.rx[p].bank;
      word[5+4*p] = status.rx[p].locked;
      word[6+4*p] = status.rx[p].in_mf;
      word[7+4*p] = status.rx[p].fail;
    end
    return word;
  endfunction

  // CTX_SF0 to CTX_SF2 read as one vector
  localparam int unsigned CTX_SF_WORDS = 3;
  localparam int unsigned CTX_SF_W = CTX_SF_WORDS * AXIL_DATA_W;

endpackage
