// Register model of the management map: mirror, masks, expected reads and broadcasts.
class csr_model;
  // REGISTER DESCRIPTION
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_WO
  } access_e;

  typedef struct {
    logic [15:0] addr;
    access_e access;
    logic [31:0] mask;
    logic [31:0] reset;
    string name;
  } reg_t;

  reg_t regs[$];

  // MIRROR
  logic [31:0] value[logic [15:0]];
  logic [7:0] slot_table[2][80];
  logic [31:0] ctx_table[2][80][3];
  logic tx_bank;
  logic pending;
  logic [31:0] irq_status;

  // Status driven by the testbench
  logic [31:0] lrx_status_word[2];
  logic [31:0] ohm_status_word[2];
  logic [31:0] level_status_word[2][7];
  logic [79:0] ctx_sf;
  logic [3:0] bank_flags;

  // Counters
  logic [31:0] port_live[2][25];
  logic [31:0] port_snap[2][25];
  logic [31:0] ctx_live[80][4];
  logic [31:0] ctx_snap[80][4];

  // Expected table broadcasts
  logic [255:0] tbl_expected[$];

  function new();
    add(16'h0000, ACC_RO, 32'hFFFF_FFFF, 32'h414D_5850, "ID");
    add(16'h0004, ACC_RO, 32'hFFFF_FFFF, 32'h0001_0000, "VERSION");
    add(16'h0008, ACC_RW, 32'h0000_0003, 32'h0000_0003, "CTRL");
    add(16'h0010, ACC_W1C, 32'h001F_FFFF, 32'h0, "IRQ_STATUS");
    add(16'h0014, ACC_RW, 32'h001F_FFFF, 32'h0, "IRQ_MASK");
    add(16'h0020, ACC_RW, 32'h0000_0010, 32'h0, "TABLE_CTRL");
    add(16'h0030, ACC_RW, 32'h0000_FFFF, 32'd4096, "GMX_CFG");
    add(16'h0050, ACC_RO, 32'hFFFF_FFFF, 32'h0, "CTX_SF0");
    add(16'h0054, ACC_RO, 32'hFFFF_FFFF, 32'h0, "CTX_SF1");
    add(16'h0058, ACC_RO, 32'h0000_FFFF, 32'h0, "CTX_SF2");
    for (int p = 0; p < 2; p++) begin
      logic [15:0] b;
      b = 16'h0400 + 16'(p * 'h200);
      add(b + 16'h000, ACC_RO, 32'h0000_FF1F, 32'h0, $sformatf("P%0d_LRX_STATUS", p));
      add(b + 16'h004, ACC_RW, 32'h0000_FFFF, 32'd2568, $sformatf("P%0d_LRX_LOF_FRAMES", p));
      add(b + 16'h008, ACC_RW, 32'h0000_FFFF, 32'd2568, $sformatf("P%0d_LRX_LOM_FRAMES", p));
      add(b + 16'h00C, ACC_RW, 32'h0000_FFFF, 32'd4096, $sformatf("P%0d_LRX_LOS_CYCLES", p));
      add(b + 16'h010, ACC_RW, 32'h0000_0003, 32'h0, $sformatf("P%0d_LTX_CTRL", p));
      add(b + 16'h014, ACC_RW, 32'h0000_3FFF, 32'h3, $sformatf("P%0d_LEVEL_MODE", p));
      add(b + 16'h018, ACC_RW, 32'h0000_FFFF, 32'h3, $sformatf("P%0d_OHM_CFG", p));
      add(b + 16'h01C, ACC_RW, 32'h001F_FFFF, 32'h1, $sformatf("P%0d_LTX_STAT", p));
      add(b + 16'h020, ACC_RO, 32'h0000_FF01, 32'h0, $sformatf("P%0d_OHM_STATUS", p));
      for (int l = 0; l < 7; l++) begin
        add(b + 16'h024 + 16'(4 * l), ACC_RO, 32'h0000_01FF, 32'h0, $sformatf("P%0d_LEVEL%0d", p, l
            ));
      end
      add(b + 16'h040, ACC_RW, 32'h0000_0001, 32'h0, $sformatf("P%0d_FECD_CFG", p));
    end
    reset();
  endfunction

  function void add(logic [15:0] addr, access_e access, logic [31:0] mask, logic [31:0] rst,
                    string name);
    reg_t r;
    r.addr   = addr;
    r.access = access;
    r.mask   = mask;
    r.reset  = rst;
    r.name   = name;
    regs.push_back(r);
  endfunction

  function void reset();
    foreach (regs[i]) value[regs[i].addr] = regs[i].reset;
    foreach (slot_table[b, s]) slot_table[b][s] = '0;
    foreach (ctx_table[b, c, w]) ctx_table[b][c][w] = '0;
    foreach (port_live[p, k]) begin
      port_live[p][k] = '0;
      port_snap[p][k] = '0;
    end
    foreach (ctx_live[c, k]) begin
      ctx_live[c][k] = '0;
      ctx_snap[c][k] = '0;
    end
    tx_bank = 1'b0;
    pending = 1'b0;
    irq_status = '0;
    lrx_status_word = '{default: '0};
    ohm_status_word = '{default: '0};
    level_status_word = '{default: '0};
    ctx_sf = '0;
    bank_flags = '0;
    tbl_expected.delete();
  endfunction

  function int find(logic [15:0] addr);
    foreach (regs[i]) if (regs[i].addr == addr) return i;
    return -1;
  endfunction

  function logic wbank();
    return value[16'h0020][4];
  endfunction

  // EXPECTED READ
  function logic [31:0] read(logic [15:0] addr);
    int i;
    addr = {addr[15:2], 2'b00};
    if (addr >= 16'h1000 && addr < 16'h1000 + 16'(4 * 80))
      return {24'd0, slot_table[wbank()][(addr-16'h1000)/4]};
    if (addr >= 16'h2000 && addr < 16'h2000 + 16'(16 * 80)) begin
      if (addr[3:2] == 2'd3) return '0;
      return ctx_table[wbank()][(addr-16'h2000)/16][addr[3:2]];
    end
    if (addr >= 16'h4000 && addr < 16'h4000 + 16'(16 * 80))
      return ctx_snap[(addr-16'h4000)/16][addr[3:2]];
    if (addr >= 16'h5000 && addr < 16'h5000 + 16'(16 * 80))
      return ctx_live[(addr-16'h5000)/16][addr[3:2]];
    for (int p = 0; p < 2; p++) begin
      logic [15:0] b;
      b = 16'h0400 + 16'(p * 'h200);
      if (addr >= b + 16'h080 && addr < b + 16'h080 + 16'd100)
        return port_snap[p][(addr-b-16'h080)/4];
      if (addr >= b + 16'h180 && addr < b + 16'h180 + 16'd100)
        return port_live[p][(addr-b-16'h180)/4];
      if (addr == b) return lrx_status_word[p];
      if (addr == b + 16'h020) return ohm_status_word[p];
      if (addr >= b + 16'h024 && addr < b + 16'h040)
        return level_status_word[p][(addr-b-16'h024)/4];
    end
    case (addr)
      16'h0010: return irq_status;
      16'h0020: return {18'd0, bank_flags, pending, tx_bank, 3'd0, wbank(), 4'd0};
      16'h0050: return ctx_sf[31:0];
      16'h0054: return ctx_sf[63:32];
      16'h0058: return {16'd0, ctx_sf[79:64]};
      default:  ;
    endcase
    i = find(addr);
    if (i < 0) return '0;
    return value[addr] & regs[i].mask;
  endfunction

  // EXPECTED WRITE; returns the response
  function logic [1:0] write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    int   i;
    logic refused;
    addr = {addr[15:2], 2'b00};
    if (strb != 4'hF) return 2'b00;
    refused = wbank() == tx_bank || pending;
    if (addr >= 16'h1000 && addr < 16'h1000 + 16'(4 * 80)) begin
      int s;
      s = (addr - 16'h1000) / 4;
      if (refused) return 2'b10;
      slot_table[wbank()][s] = data[7:0];
      tbl_expected.push_back(broadcast(1'b0, s));
      return 2'b00;
    end
    if (addr >= 16'h2000 && addr < 16'h2000 + 16'(16 * 80) && addr[3:2] != 2'd3) begin
      int c;
      logic [31:0] m[3];
      m = '{32'h7F7F_7F1F, 32'h0000_FFFF, 32'hFFFF_FFFF};
      c = (addr - 16'h2000) / 16;
      if (refused) return 2'b10;
      ctx_table[wbank()][c][addr[3:2]] = data & m[addr[3:2]];
      tbl_expected.push_back(broadcast(1'b1, c));
      return 2'b00;
    end
    if (addr == 16'h0010) begin
      irq_status &= ~data;
      return 2'b00;
    end
    if (addr == 16'h0020 && data[0] && !pending) pending = 1'b1;
    i = find(addr);
    if (i >= 0 && regs[i].access == ACC_RW) value[addr] = data & regs[i].mask;
    return 2'b00;
  endfunction

  // Table broadcast as the packed am_tbl_wr_t, zero extended
  function logic [255:0] broadcast(logic is_ctx, int index);
    am_pkg::am_tbl_wr_t t;
    logic [31:0] w0;
    t = '0;
    t.bank = wbank();
    t.is_ctx = is_ctx;
    t.index = 7'(index);
    if (!is_ctx) begin
      t.slot = slot_table[wbank()][index];
    end else begin
      w0 = ctx_table[wbank()][index][0];
      t.cfg.enable = w0[0];
      t.cfg.kind = am_pkg::am_odu_kind_e'(w0[3:1]);
      t.cfg.sub = w0[4];
      t.cfg.parent = w0[14:8];
      t.cfg.slot_count = w0[22:16];
      t.cfg.first_slot = w0[30:24];
      t.cfg.carrier_slots = ctx_table[wbank()][index][1][15:0];
      t.cfg.cm_nominal = ctx_table[wbank()][index][2];
    end
    return 256'(t);
  endfunction

  // Counter events of one cycle; pm starts a new interval in the same cycle
  function void count(logic pm, logic [8:0] port_inc[2][25], int ctx_hits[80][4]);
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 25; k++) begin
        if (pm) begin
          port_snap[p][k] = port_live[p][k];
          port_live[p][k] = 32'(port_inc[p][k]);
        end else begin
          port_live[p][k] += 32'(port_inc[p][k]);
        end
      end
    end
    for (int c = 0; c < 80; c++) begin
      for (int k = 0; k < 4; k++) begin
        if (pm) begin
          ctx_snap[c][k] = ctx_live[c][k];
          ctx_live[c][k] = 32'(ctx_hits[c][k]);
        end else begin
          ctx_live[c][k] += 32'(ctx_hits[c][k]);
        end
      end
    end
  endfunction
endclass
