// Self-checking testbench of the management registers.
`timescale 1ps / 1ps

module tb_csr;
  import am_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 1_000_000;
  localparam int unsigned SWITCH_CYCLES = 40;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1111 clk = !clk;

  // A falling edge of reset at the start clears the random initial state
  initial #1 rst_n = 1'b0;

  axil_if bus (.clk(clk));

  // DUT INPUTS
  logic pm_tick;
  am_lrx_status_t lrx_status[2];
  am_ohm_status_t ohm_status[2];
  am_gdm_status_t gdm_status[2];
  am_gmx_status_t gmx_status;
  logic [CONTEXTS-1:0] ctx_sf;
  logic lrx_evt_valid[2];
  am_lrx_evt_t lrx_evt[2];
  logic fecd_evt_valid[2];
  am_fecd_evt_t fecd_evt[2];
  logic ohm_evt_valid[2];
  am_ohm_evt_t ohm_evt[2];
  logic ltx_evt_valid[2];
  am_ltx_evt_t ltx_evt[2];
  logic gdm_evt_valid[2];
  am_gdm_evt_t gdm_evt[2];
  logic tbuf_ing_evt_valid;
  am_tbuf_evt_t tbuf_ing_evt;
  logic tbuf_egr_evt_valid;
  am_tbuf_evt_t tbuf_egr_evt;
  logic pace_evt_valid;
  am_pace_evt_t pace_evt;

  // DUT OUTPUTS
  logic irq;
  am_lrx_cfg_t lrx_cfg[2];
  am_fecd_cfg_t fecd_cfg[2];
  am_ohm_cfg_t ohm_cfg[2];
  am_ltx_cfg_t ltx_cfg[2];
  am_gmx_cfg_t gmx_cfg;
  logic tbl_wr_valid;
  am_tbl_wr_t tbl_wr;
  logic switch_req;
  logic tti_valid;
  am_tti_wr_t tti;
  logic snc_wr_valid;
  am_snc_wr_t snc_wr;
  logic snc_rd_valid;
  am_snc_addr_t snc_rd_addr;
  am_snc_wr_t snc_last_wr;
  logic snc_rd_answer = 1'b0;

  always @(posedge clk) if (snc_wr_valid) snc_last_wr <= snc_wr;

  // The selector window answers every read with 0 in the next cycle
  always @(posedge clk) snc_rd_answer <= snc_rd_valid;

  logic looh_req_valid;
  am_looh_reg_req_t looh_req;
  logic looh_rsp_valid = 1'b0;

  am_csr u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (bus.awaddr),
      .s_axil_awvalid        (bus.awvalid),
      .s_axil_awready        (bus.awready),
      .s_axil_wdata          (bus.wdata),
      .s_axil_wstrb          (bus.wstrb),
      .s_axil_wvalid         (bus.wvalid),
      .s_axil_wready         (bus.wready),
      .s_axil_bresp          (bus.bresp),
      .s_axil_bvalid         (bus.bvalid),
      .s_axil_bready         (bus.bready),
      .s_axil_araddr         (bus.araddr),
      .s_axil_arvalid        (bus.arvalid),
      .s_axil_arready        (bus.arready),
      .s_axil_rdata          (bus.rdata),
      .s_axil_rresp          (bus.rresp),
      .s_axil_rvalid         (bus.rvalid),
      .s_axil_rready         (bus.rready),
      .irq                   (irq),
      .pm_tick               (pm_tick),
      .csr_lrx_cfg_0         (lrx_cfg[0]),
      .csr_lrx_cfg_1         (lrx_cfg[1]),
      .csr_fecd_cfg_0        (fecd_cfg[0]),
      .csr_fecd_cfg_1        (fecd_cfg[1]),
      .csr_ohm_cfg_0         (ohm_cfg[0]),
      .csr_ohm_cfg_1         (ohm_cfg[1]),
      .csr_ltx_cfg_0         (ltx_cfg[0]),
      .csr_ltx_cfg_1         (ltx_cfg[1]),
      .csr_gmx_cfg           (gmx_cfg),
      .csr_tbl_wr_valid      (tbl_wr_valid),
      .csr_tbl_wr            (tbl_wr),
      .csr_gmx_switch_req    (switch_req),
      .csr_tti_valid         (tti_valid),
      .csr_tti               (tti),
      .csr_snc_wr_valid      (snc_wr_valid),
      .csr_snc_wr            (snc_wr),
      .snc_csr_wr_ready      (1'b1),
      .csr_snc_rd_valid      (snc_rd_valid),
      .csr_snc_rd_addr       (snc_rd_addr),
      .lrx_csr_status_0      (lrx_status[0]),
      .lrx_csr_status_1      (lrx_status[1]),
      .lrx_csr_evt_valid_0   (lrx_evt_valid[0]),
      .lrx_csr_evt_valid_1   (lrx_evt_valid[1]),
      .lrx_csr_evt_0         (lrx_evt[0]),
      .lrx_csr_evt_1         (lrx_evt[1]),
      .fecd_csr_evt_valid_0  (fecd_evt_valid[0]),
      .fecd_csr_evt_valid_1  (fecd_evt_valid[1]),
      .fecd_csr_evt_0        (fecd_evt[0]),
      .fecd_csr_evt_1        (fecd_evt[1]),
      .ohm_csr_status_0      (ohm_status[0]),
      .ohm_csr_status_1      (ohm_status[1]),
      .ohm_csr_evt_valid_0   (ohm_evt_valid[0]),
      .ohm_csr_evt_valid_1   (ohm_evt_valid[1]),
      .ohm_csr_evt_0         (ohm_evt[0]),
      .ohm_csr_evt_1         (ohm_evt[1]),
      .ltx_csr_evt_valid_0   (ltx_evt_valid[0]),
      .ltx_csr_evt_valid_1   (ltx_evt_valid[1]),
      .ltx_csr_evt_0         (ltx_evt[0]),
      .ltx_csr_evt_1         (ltx_evt[1]),
      .gmx_csr_status        (gmx_status),
      .gdm_csr_status_0      (gdm_status[0]),
      .gdm_csr_status_1      (gdm_status[1]),
      .gdm_csr_evt_valid_0   (gdm_evt_valid[0]),
      .gdm_csr_evt_valid_1   (gdm_evt_valid[1]),
      .gdm_csr_evt_0         (gdm_evt[0]),
      .gdm_csr_evt_1         (gdm_evt[1]),
      .tbuf_ing_csr_evt_valid(tbuf_ing_evt_valid),
      .tbuf_ing_csr_evt      (tbuf_ing_evt),
      .tbuf_egr_csr_evt_valid(tbuf_egr_evt_valid),
      .tbuf_egr_csr_evt      (tbuf_egr_evt),
      .pace_csr_evt_valid    (pace_evt_valid),
      .pace_csr_evt          (pace_evt),
      .snc_csr_ctx_sf        (ctx_sf),
      .snc_csr_evt_valid     (1'b0),
      .snc_csr_evt           ('0),
      .snc_csr_rd_valid      (snc_rd_answer),
      .snc_csr_rd_data       ('0),
      .csr_looh_req_valid    (looh_req_valid),
      .csr_looh_req          (looh_req),
      .looh_csr_rsp_valid    (looh_rsp_valid),
      .looh_csr_rsp_rdata    (32'h0),
      .looh_csr_defect_change(1'b0),
      .looh_csr_overflow     (1'b0),
      .amp_csr_carrier       ('0),
      .amp_csr_jc            ('0),
      .amp_csr_status        ('0),
      .amp_csr_evt           (1'b0)
  );

  // The LO overhead window answers every request one cycle later with zero
  always @(posedge clk) looh_rsp_valid <= looh_req_valid;

  bind am_csr am_csr_chk u_chk (.*);
  bind am_cnt_sram am_cnt_sram_chk #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .COUNT_W    (COUNT_W)
  ) u_chk (.*);
  bind am_csr_counters am_csr_counters_chk #(
      .CTX_COUNTERS(CTX_COUNTERS),
      .PENDING_W   (PENDING_W),
      .ROW_W       (ROW_W)
  ) u_chk (.*);

  axil_driver drv;
  csr_model model;
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned cycle = 0;

  // WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  task automatic check(string what, logic [31:0] got, logic [31:0] expected);
    checks++;
    if (got !== expected) begin
      errors++;
      $display("%%Error mismatch %s: got %08x expected %08x", what, got, expected);
    end
  endtask

  // TRANSMIT BANK STAND-IN
  // Reports pending a few cycles after a request and flips the bank later.
  int switch_timer = -1;
  always @(negedge clk) begin
    if (!rst_n) begin
      switch_timer = -1;
    end else if (switch_timer >= 0) begin
      switch_timer--;
      if (switch_timer == SWITCH_CYCLES - 3) gmx_status.switch_pending = 1'b1;
      if (switch_timer == 0) begin
        gmx_status.bank = !gmx_status.bank;
        gmx_status.switch_pending = 1'b0;
        model.tx_bank = gmx_status.bank;
        model.pending = 1'b0;
        model.irq_status[15] = 1'b1;
        switch_timer = -1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && switch_req) begin
      if (switch_timer >= 0) begin
        errors++;
        $display("%%Error switch request while pending");
      end
      switch_timer = SWITCH_CYCLES;
    end
  end

  // BROADCAST MONITORS
  logic [255:0] tbl_seen[$];
  am_tti_wr_t tti_seen[$];
  int unsigned switch_count = 0;

  always @(posedge clk) begin
    if (rst_n && tbl_wr_valid) tbl_seen.push_back(256'(tbl_wr));
    if (rst_n && tti_valid) tti_seen.push_back(tti);
    if (rst_n && switch_req) switch_count++;
  end

  // READ LATENCY
  // Rising edges from the address handshake to the first edge with the data valid.
  int unsigned read_start = 0;
  logic [15:0] read_addr = '0;
  logic read_open = 1'b0;
  int unsigned latency_register_max = 0;
  int unsigned latency_counter_max = 0;
  int unsigned latency_counter_min = 1000;

  always @(negedge clk) begin
    if (!rst_n) begin
      read_open <= 1'b0;
    end else begin
      if (read_open && bus.rvalid) begin
        int unsigned edges;
        edges = int'(cycle) - read_start - 1;
        read_open <= 1'b0;
        if (read_addr[15:13] == 3'b010 && read_addr[11] == 1'b0 && read_addr[10:4] < 7'd80) begin
          if (edges > latency_counter_max) latency_counter_max = edges;
          if (edges < latency_counter_min) latency_counter_min = edges;
        end else if (edges > latency_register_max) begin
          latency_register_max = edges;
        end
      end
      if (bus.arvalid && bus.arready) begin
        read_start <= int'(cycle);
        read_addr  <= bus.araddr;
        read_open  <= 1'b1;
      end
    end
  end

  // VALUES OF A WATCHED COUNTER WHILE IT IS READ
  logic watching = 1'b0;
  logic [15:0] watch_addr;
  logic [31:0] watch_values[$];

  task automatic check_broadcasts();
    repeat (3) @(negedge clk);
    checks++;
    if (tbl_seen.size() != model.tbl_expected.size()) begin
      errors++;
      $display("%%Error %0d table broadcasts, expected %0d", tbl_seen.size(),
               model.tbl_expected.size());
    end else begin
      foreach (tbl_seen[i])
      check($sformatf("broadcast %0d bits", i), $countones(tbl_seen[i] ^ model.tbl_expected[i]), 0);
    end
    tbl_seen.delete();
    model.tbl_expected.delete();
  endtask

  // INPUT DEFAULTS
  task automatic clear_inputs();
    pm_tick = 1'b0;
    gmx_status = '0;
    ctx_sf = '0;
    tbuf_ing_evt_valid = 1'b0;
    tbuf_ing_evt = '0;
    tbuf_egr_evt_valid = 1'b0;
    tbuf_egr_evt = '0;
    pace_evt_valid = 1'b0;
    pace_evt = '0;
    for (int p = 0; p < 2; p++) begin
      lrx_status[p] = '0;
      ohm_status[p] = '0;
      gdm_status[p] = '0;
      lrx_evt_valid[p] = 1'b0;
      lrx_evt[p] = '0;
      fecd_evt_valid[p] = 1'b0;
      fecd_evt[p] = '0;
      ohm_evt_valid[p] = 1'b0;
      ohm_evt[p] = '0;
      ltx_evt_valid[p] = 1'b0;
      ltx_evt[p] = '0;
      gdm_evt_valid[p] = 1'b0;
      gdm_evt[p] = '0;
    end
  endtask

  // REGISTER ACCESS WITH CHECKING
  task automatic write_check(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    logic [1:0] expected;
    expected = model.write(addr, data, strb);
    drv.write(addr, data, resp, strb, $urandom_range(0, 2), $urandom_range(0, 2), $urandom_range(
              0, 2));
    check($sformatf("bresp %04x", addr), 32'(resp), 32'(expected));
  endtask

  task automatic read_check(logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    drv.read(addr, data, resp, $urandom_range(0, 2), $urandom_range(0, 2));
    check($sformatf("rresp %04x", addr), 32'(resp), 0);
    check($sformatf("read %04x", addr), data, model.read(addr));
  endtask

  // EVENTS OF ONE CYCLE, APPLIED ON THE FALLING EDGE
  typedef struct {
    logic pm;
    logic [8:0] port_inc[2][25];
    int ctx_hits[80][4];
  } cycle_events_t;

  task automatic random_events(int unsigned percent, logic pm);
    cycle_events_t e;
    e.pm = pm;
    e.port_inc = '{default: '0};
    e.ctx_hits = '{default: 0};
    pm_tick = pm;
    for (int p = 0; p < 2; p++) begin
      fecd_evt_valid[p] = $urandom_range(0, 99) < percent;
      fecd_evt[p] = {6'($urandom), 9'($urandom), 9'($urandom), 5'($urandom_range(0, 16))};
      ohm_evt_valid[p] = $urandom_range(0, 99) < percent;
      ohm_evt[p] = am_ohm_evt_t'({$urandom, $urandom});
      ltx_evt_valid[p] = $urandom_range(0, 99) < percent;
      ltx_evt[p] = 2'($urandom);
      lrx_evt_valid[p] = $urandom_range(0, 99) < percent;
      lrx_evt[p] = 3'($urandom);
      gdm_evt_valid[p] = $urandom_range(0, 99) < percent;
      gdm_evt[p].jc_error = 1'($urandom);
      gdm_evt[p].jc_corrected = !gdm_evt[p].jc_error && 1'($urandom);
      gdm_evt[p].ctx = 7'($urandom_range(0, 84));
      if (fecd_evt_valid[p]) begin
        e.port_inc[p][0] = 9'(fecd_evt[p].bytes);
        e.port_inc[p][1] = fecd_evt[p].ones;
        e.port_inc[p][2] = fecd_evt[p].zeros;
        e.port_inc[p][3] = 9'(fecd_evt[p].uncorrectable);
        if (fecd_evt[p].uncorrectable != 0) model.irq_status[11+p] = 1'b1;
      end
      if (ohm_evt_valid[p]) begin
        e.port_inc[p][4] = 9'(ohm_evt[p].sm_bip);
        e.port_inc[p][5] = 9'(ohm_evt[p].sm_bei);
        for (int l = 0; l < 7; l++) begin
          e.port_inc[p][6+l]  = 9'(ohm_evt[p].bip[l]);
          e.port_inc[p][13+l] = 9'(ohm_evt[p].bei[l]);
        end
      end
      if (ltx_evt_valid[p]) begin
        e.port_inc[p][20] = 9'(ltx_evt[p].underrun);
        e.port_inc[p][21] = 9'(ltx_evt[p].overrun);
        if (ltx_evt[p].underrun || ltx_evt[p].overrun) model.irq_status[13+p] = 1'b1;
      end
      if (lrx_evt_valid[p]) e.port_inc[p][22] = 9'(lrx_evt[p].oof_entry);
    end
    // Force both ports onto one context now and then. The JC events are counted after this,
    // so a port 1 event that is replaced here is not counted.
    if (gdm_evt_valid[0] && $urandom_range(0, 3) == 0) begin
      gdm_evt[1] = gdm_evt[0];
      gdm_evt_valid[1] = 1'b1;
    end
    for (int p = 0; p < 2; p++) begin
      if (gdm_evt_valid[p] && gdm_evt[p].jc_error) begin
        e.port_inc[p][23] = 9'd1;
        model.irq_status[10] = 1'b1;
        if (gdm_evt[p].ctx < 80) e.ctx_hits[gdm_evt[p].ctx][2]++;
      end
      if (gdm_evt_valid[p] && gdm_evt[p].jc_corrected) e.port_inc[p][24] = 9'd1;
    end
    // Force both ports onto one context now and then
    // Port 1's own event is replaced, so its count is taken back first.
    if (gdm_evt_valid[0] && $urandom_range(0, 3) == 0) begin
      if (gdm_evt_valid[1] && gdm_evt[1].jc_error) begin
        e.port_inc[1][23] = 9'd0;
        if (gdm_evt[1].ctx < 80) e.ctx_hits[gdm_evt[1].ctx][2]--;
      end
      gdm_evt[1] = gdm_evt[0];
      gdm_evt_valid[1] = 1'b1;
      if (gdm_evt[1].jc_error) begin
        e.port_inc[1][23] = 9'd1;
        if (gdm_evt[1].ctx < 80) e.ctx_hits[gdm_evt[1].ctx][2]++;
      end
      e.port_inc[1][24] = 9'(gdm_evt[1].jc_corrected);
    end
    tbuf_ing_evt_valid = $urandom_range(0, 99) < percent;
    tbuf_ing_evt = {2'($urandom), 7'($urandom_range(0, 90))};
    tbuf_egr_evt_valid = $urandom_range(0, 99) < percent;
    tbuf_egr_evt = {2'($urandom), 7'($urandom_range(0, 90))};
    pace_evt_valid = $urandom_range(0, 99) < percent;
    pace_evt = {1'($urandom), 7'($urandom_range(0, 90))};
    if (tbuf_ing_evt_valid && tbuf_ing_evt.overflow) begin
      model.irq_status[8] = 1'b1;
      if (tbuf_ing_evt.ctx < 80) e.ctx_hits[tbuf_ing_evt.ctx][0]++;
    end
    if (tbuf_egr_evt_valid && tbuf_egr_evt.overflow) begin
      model.irq_status[9] = 1'b1;
      if (tbuf_egr_evt.ctx < 80) e.ctx_hits[tbuf_egr_evt.ctx][1]++;
    end
    if (tbuf_egr_evt_valid && tbuf_egr_evt.underflow && tbuf_egr_evt.ctx < 80) begin
      e.ctx_hits[tbuf_egr_evt.ctx][3]++;
    end
    if (pace_evt_valid && pace_evt.underflow && pace_evt.ctx < 80) e.ctx_hits[pace_evt.ctx][3]++;
    if (pm) model.irq_status[16] = 1'b1;
    model.count(e.pm, e.port_inc, e.ctx_hits);
    if (watching) watch_values.push_back(model.read(watch_addr));
  endtask

  // Events of chosen counters on one context, from one or both sources of each counter
  task automatic ctx_events(int c, logic [3:0] counters, logic both, logic pm);
    logic [8:0] port_inc[2][25];
    int ctx_hits[80][4];
    port_inc = '{default: '0};
    ctx_hits = '{default: 0};
    clear_events();
    pm_tick = pm;
    if (counters[0]) begin
      tbuf_ing_evt_valid = 1'b1;
      tbuf_ing_evt = '{overflow: 1'b1, underflow: 1'b0, ctx: 7'(c)};
      ctx_hits[c][0]++;
      model.irq_status[8] = 1'b1;
    end
    if (counters[1] || (counters[3] && both)) begin
      tbuf_egr_evt_valid = 1'b1;
      tbuf_egr_evt = '{overflow: counters[1], underflow: counters[3] && both, ctx: 7'(c)};
      if (counters[1]) begin
        ctx_hits[c][1]++;
        model.irq_status[9] = 1'b1;
      end
      if (counters[3] && both) ctx_hits[c][3]++;
    end
    if (counters[2]) begin
      for (int p = 0; p < (both ? 2 : 1); p++) begin
        gdm_evt_valid[p] = 1'b1;
        gdm_evt[p] = '{jc_error: 1'b1, jc_corrected: 1'b0, ctx: 7'(c)};
        port_inc[p][23] = 9'd1;
        ctx_hits[c][2]++;
      end
      model.irq_status[10] = 1'b1;
    end
    if (counters[3]) begin
      pace_evt_valid = 1'b1;
      pace_evt = '{underflow: 1'b1, ctx: 7'(c)};
      ctx_hits[c][3]++;
    end
    if (pm) model.irq_status[16] = 1'b1;
    model.count(pm, port_inc, ctx_hits);
    if (watching) watch_values.push_back(model.read(watch_addr));
  endtask

  task automatic clear_events();
    pm_tick = 1'b0;
    tbuf_ing_evt_valid = 1'b0;
    tbuf_egr_evt_valid = 1'b0;
    pace_evt_valid = 1'b0;
    for (int p = 0; p < 2; p++) begin
      lrx_evt_valid[p]  = 1'b0;
      fecd_evt_valid[p] = 1'b0;
      ohm_evt_valid[p]  = 1'b0;
      ltx_evt_valid[p]  = 1'b0;
      gdm_evt_valid[p]  = 1'b0;
    end
  endtask

  task automatic quiet_events();
    cycle_events_t e;
    e.port_inc = '{default: '0};
    e.ctx_hits = '{default: 0};
    random_events(0, 1'b0);
  endtask

  // STATUS CHANGES WITH THEIR STICKY BITS
  task automatic set_status(int p, logic lof, logic lom, logic los, logic sf);
    if (lof && !lrx_status[p].align.lof) model.irq_status[0+p] = 1'b1;
    if (lom && !lrx_status[p].align.lom) model.irq_status[2+p] = 1'b1;
    if (los && !lrx_status[p].los) model.irq_status[4+p] = 1'b1;
    if (sf != ohm_status[p].server_fail) model.irq_status[6+p] = 1'b1;
    lrx_status[p].align.lof = lof;
    lrx_status[p].align.lom = lom;
    lrx_status[p].los = los;
    ohm_status[p].server_fail = sf;
    model.lrx_status_word[p] = {
      16'd0,
      lrx_status[p].offset,
      3'd0,
      los,
      lom,
      lrx_status[p].align.oom,
      lof,
      lrx_status[p].align.oof
    };
    model.ohm_status_word[p] = {16'd0, ohm_status[p].sm, 7'd0, sf};
  endtask

  task automatic do_reset(int unsigned cycles);
    rst_n = 1'b0;
    clear_inputs();
    model.reset();
    tbl_seen.delete();
    tti_seen.delete();
    repeat (cycles) @(negedge clk);
    #500 rst_n = 1'b1;
  endtask

  // TESTS
  task automatic test_first_cycle();
    logic [31:0] data;
    logic [ 1:0] resp;
    // Address valid in the first cycle after reset is released
    @(negedge clk);
    fork
      begin
        bus.araddr  = 16'h0000;
        bus.arvalid = 1'b1;
        while (!bus.arready) @(negedge clk);
        @(negedge clk);
        bus.arvalid = 1'b0;
      end
      drv.take_r(data, resp, 0);
    join
    check("ID after reset", data, 32'h414D_5850);
  endtask

  task automatic test_reset_values();
    foreach (model.regs[i]) read_check(model.regs[i].addr);
    for (int s = 0; s < 80; s += 7) read_check(16'h1000 + 16'(4 * s));
    for (int c = 0; c < 80; c += 5) read_check(16'h2000 + 16'(16 * c));
    for (int c = 0; c < 80; c += 9) read_check(16'h4000 + 16'(16 * c + 4 * (c % 4)));
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [15:0] unmapped[15] = '{
        16'h000C,
        16'h0060,
        16'h00FC,
        16'h0444,
        16'h05FC,
        16'h0800,
        16'h1140,
        16'h200C,
        16'h2500,
        16'h3000,
        16'h3460,
        16'h4500,
        16'h5FFC,
        16'h6500,
        16'hFFFC
    };
    foreach (model.regs[i]) begin
      if (model.regs[i].addr == 16'h0010 || model.regs[i].addr == 16'h0020) continue;
      data = $urandom;
      write_check(model.regs[i].addr, data);
      read_check(model.regs[i].addr);
      write_check(model.regs[i].addr, ~data, 4'($urandom_range(0, 14)));
      read_check(model.regs[i].addr);
    end
    // Unmapped and write-only addresses
    foreach (unmapped[i]) begin
      write_check(unmapped[i], $urandom);
      read_check(unmapped[i]);
    end
  endtask

  // Configuration fields seen by the units
  task automatic test_config_outputs();
    write_check(16'h0008, 32'h2);
    write_check(16'h0414, 32'h2D1B);
    write_check(16'h0418, 32'hA57F);
    write_check(16'h041C, 32'h1234AB);
    write_check(16'h0410, 32'h2);
    write_check(16'h0440, 32'h1);
    write_check(16'h0604, 32'd17);
    write_check(16'h0030, 32'd99);
    write_check(16'h6024, 32'h00AB_CDEF);
    @(negedge clk);
    check("ltx0 enable", 32'(ltx_cfg[0].enable), 0);
    check("ltx1 enable", 32'(ltx_cfg[1].enable), 1);
    check("ltx0 maint", 32'(ltx_cfg[0].maint), 2);
    for (int l = 0; l < 7; l++) begin
      check($sformatf("mode %0d", l), 32'(ohm_cfg[0].mode[l]), 32'((32'h2D1B >> (2 * l)) & 3));
      check($sformatf("ltx mode %0d", l), 32'(ltx_cfg[0].mode[l]), 32'((32'h2D1B >> (2 * l)) & 3));
      check($sformatf("stat %0d", l), 32'(ltx_cfg[0].stat[l]), 32'((32'h1234AB >> (3 * l)) & 7));
      check($sformatf("tim %0d", l), 32'(ohm_cfg[0].tim_enable[l]), 32'((32'hA5 >> (1 + l)) & 1));
    end
    check("tim sm", 32'(ohm_cfg[0].tim_enable[LEVELS]), 1);
    check("persist", 32'(ohm_cfg[0].persist_frames), 32'h7F);
    check("bypass", 32'(fecd_cfg[0].bypass), 1);
    check("lof1", 32'(lrx_cfg[1].lof_frames), 17);
    check("ais idle", 32'(gmx_cfg.ais_idle_cycles), 99);
    check("selector write address", 32'(snc_last_wr.addr), 32'h009);
    check("selector write data", snc_last_wr.data, 32'h00AB_CDEF);
  endtask

  task automatic test_status_and_irq();
    logic [1:0] resp;
    gdm_status[0] = '{bank: 1'b1, bank_locked: 1'b1, mf_index: 7'd5};
    gdm_status[1] = '{bank: 1'b0, bank_locked: 1'b1, mf_index: 7'd9};
    model.bank_flags = 4'b1011;
    ctx_sf = {16'hA5A5, 32'h1234_5678, 32'h9ABC_DEF0};
    model.ctx_sf = ctx_sf;
    lrx_status[1].offset = 8'd77;
    lrx_status[1].align.oof = 1'b1;
    ohm_status[0].sm = 8'hC3;
    for (int l = 0; l < 7; l++) begin
      ohm_status[1].level[l] = 8'(l * 37 + 1);
      ohm_status[1].level_active[l] = l[0];
      model.level_status_word[1][l] = {23'd0, 1'(l[0]), 8'(l * 37 + 1)};
    end
    set_status(0, 1'b1, 1'b0, 1'b1, 1'b1);
    set_status(1, 1'b0, 1'b1, 1'b0, 1'b0);
    repeat (4) @(negedge clk);
    for (int a = 'h50; a <= 'h58; a += 4) read_check(16'(a));
    read_check(16'h0020);
    read_check(16'h0400);
    read_check(16'h0600);
    read_check(16'h0420);
    for (int l = 0; l < 7; l++) read_check(16'h0624 + 16'(4 * l));
    read_check(16'h0010);

    // Level clear and W1C
    write_check(16'h0014, 32'h0);
    set_status(0, 1'b0, 1'b0, 1'b0, 1'b0);
    repeat (4) @(negedge clk);
    read_check(16'h0010);
    write_check(16'h0010, 32'h0000_0011);
    read_check(16'h0010);
    check("irq masked off", 32'(irq), 0);
    write_check(16'h0014, 32'h0000_0040);
    repeat (3) @(negedge clk);
    check("irq on", 32'(irq), 1);
    write_check(16'h0010, 32'h0001_FFFF);
    repeat (3) @(negedge clk);
    check("irq off", 32'(irq), 0);
    read_check(16'h0010);

    // Set and clear in the same cycle: the event wins
    @(negedge clk);
    bus.awaddr = 16'h0010;
    bus.awvalid = 1'b1;
    bus.wdata = 32'h0000_0100;
    bus.wstrb = 4'hF;
    bus.wvalid = 1'b1;
    tbuf_ing_evt = '{overflow: 1'b1, underflow: 1'b0, ctx: 7'd3};
    tbuf_ing_evt_valid = 1'b1;
    check("ready for same-cycle W1C", 32'({bus.awready, bus.wready}), 3);
    @(negedge clk);
    bus.awvalid = 1'b0;
    bus.wvalid = 1'b0;
    tbuf_ing_evt_valid = 1'b0;
    drv.take_b(resp, 0);
    model.irq_status[8] = 1'b1;
    model.ctx_live[3][0] += 1;
    read_check(16'h0010);
    write_check(16'h0014, 32'h0);
  endtask

  task automatic test_tables();
    // Bank 0 is in force, so it is refused
    write_check(16'h1000, 32'h85);
    write_check(16'h2008, 32'h1234_5678);
    check_broadcasts();
    write_check(16'h0020, 32'h10);
    for (int i = 0; i < 60; i++) begin
      int s;
      s = $urandom_range(0, 79);
      write_check(16'h1000 + 16'(4 * s), $urandom);
      read_check(16'h1000 + 16'(4 * s));
      write_check(16'h2000 + 16'(16 * s) + 16'(4 * $urandom_range(0, 2)), $urandom);
      read_check(16'h2000 + 16'(16 * s));
      read_check(16'h2004 + 16'(16 * s));
      read_check(16'h2008 + 16'(16 * s));
    end
    write_check(16'h2000 + 16'(16 * 79), 32'hFFFF_FFFF, 4'h7);
    check_broadcasts();

    // Switch, refusal while pending, repeated request ignored
    switch_count = 0;
    write_check(16'h0020, 32'h11);
    read_check(16'h0020);
    write_check(16'h1004, 32'h81);
    write_check(16'h0020, 32'h11);
    repeat (SWITCH_CYCLES + 4) @(negedge clk);
    check("switch pulses", switch_count, 1);
    read_check(16'h0020);
    read_check(16'h0010);
    write_check(16'h1004, 32'h81);
    write_check(16'h0020, 32'h00);
    write_check(16'h1008, 32'h82);
    read_check(16'h1008);
    check_broadcasts();
  endtask

  task automatic test_tti();
    tti_seen.delete();
    write_check(16'h3000 + 16'h400 + 16'h80 * 3 + 16'h0 + 16'(4 * 5), 32'hDEAD_BEEF);
    write_check(16'h3000 + 16'h80 * 7 + 16'h40 + 16'(4 * 7), 32'h0102_0304);
    write_check(16'h3000 + 16'h40 + 16'(4 * 8), 32'h0102_0304);
    write_check(16'h3000 + 16'h40, 32'h0102_0304, 4'h3);
    read_check(16'h3000 + 16'h400 + 16'h80 * 3 + 16'(4 * 5));
    repeat (2) @(negedge clk);
    check("tti bytes", tti_seen.size(), 8);
    if (tti_seen.size() == 8) begin
      for (int k = 0; k < 4; k++) begin
        check("tti a", 32'(tti_seen[k]), 32'({
              1'b1, 1'b0, 3'd3, 6'(20 + k), 8'(32'hDEAD_BEEF >> (24 - 8 * k))}));
        check("tti b", 32'(tti_seen[4+k]), 32'({1'b0, 1'b1, 3'd7, 6'(28 + k), 8'(k + 1)}));
      end
    end
  endtask

  task automatic test_counters(int unsigned cycles_total);
    for (int n = 0; n < cycles_total; n++) begin
      @(negedge clk);
      random_events(30, n % 97 == 50 || n == cycles_total - 40);
    end
    @(negedge clk);
    quiet_events();
    repeat (3) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < 25; k++) begin
        read_check(16'h0480 + 16'(p * 'h200 + 4 * k));
        read_check(16'h0580 + 16'(p * 'h200 + 4 * k));
      end
    end
    for (int c = 0; c < 80; c++) begin
      for (int k = 0; k < 4; k++) begin
        read_check(16'h4000 + 16'(16 * c + 4 * k));
        read_check(16'h5000 + 16'(16 * c + 4 * k));
      end
    end
    read_check(16'h0010);
  endtask

  // COUNTER BANKS
  // A read in traffic passes when it returns a value that the model held between four cycles
  // before the read and its data.
  task automatic read_window(logic [15:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    logic        found;
    watch_addr = addr;
    watch_values.delete();
    watch_values.push_back(model.read(addr));
    watching = 1'b1;
    repeat (4) @(negedge clk);
    drv.read(addr, data, resp, 0, $urandom_range(0, 2));
    watching = 1'b0;
    found = 1'b0;
    foreach (watch_values[i]) if (watch_values[i] == data) found = 1'b1;
    checks++;
    if (!found) begin
      errors++;
      $display("%%Error read %04x in traffic: got %08x, model held %p", addr, data, watch_values);
    end
  endtask

  function automatic logic [15:0] counter_address(int c, int k, logic live);
    return (live ? 16'h5000 : 16'h4000) + 16'(16 * c + 4 * k);
  endfunction

  task automatic read_all_ctx();
    for (int c = 0; c < 80; c++) begin
      for (int k = 0; k < 4; k++) begin
        read_check(counter_address(c, k, 1'b0));
        read_check(counter_address(c, k, 1'b1));
      end
    end
  endtask

  function automatic int unsigned ram_nonzero_words();
    int unsigned n = 0;
    for (int i = 0; i < 256; i++) begin
      if (u_dut.u_counters.u_banks.g_macro[0].u_ram.g_fakeram_256x256.u_macro.mem_q[i] != '0) n++;
    end
    return n;
  endfunction

  // After reset every counter reads zero, whatever the RAM holds
  task automatic test_ram_reset();
    int unsigned nonzero;
    nonzero = ram_nonzero_words();
    $display("RESULT counter_ram_nonzero_words_after_power_up %0d", nonzero);
    check("counter RAM starts random", 32'(nonzero > 128), 1);
    read_all_ctx();

    // The first event of a row writes only its own count, and an old bank reads zero after a flip
    for (int interval = 0; interval < 3; interval++) begin
      @(negedge clk);
      ctx_events(6 + interval, 4'b0001 << interval, 1'b1, 1'b0);
      @(negedge clk);
      ctx_events(40 + interval, 4'b1111, 1'b0, 1'b0);
      @(negedge clk);
      quiet_events();
      repeat (3) @(negedge clk);
      read_all_ctx();
      @(negedge clk);
      random_events(0, 1'b1);
      @(negedge clk);
      quiet_events();
    end
    repeat (3) @(negedge clk);
    read_all_ctx();
  endtask

  // Events just before, in and just after the tick cycle
  task automatic test_tick_cycle_event();
    @(negedge clk);
    ctx_events(9, 4'b1111, 1'b1, 1'b0);
    @(negedge clk);
    ctx_events(9, 4'b1111, 1'b1, 1'b1);
    @(negedge clk);
    ctx_events(9, 4'b0101, 1'b0, 1'b0);
    @(negedge clk);
    ctx_events(8, 4'b1010, 1'b1, 1'b1);
    @(negedge clk);
    quiet_events();
    repeat (3) @(negedge clk);
    for (int c = 8; c < 10; c++) begin
      for (int k = 0; k < 4; k++) begin
        read_check(counter_address(c, k, 1'b0));
        read_check(counter_address(c, k, 1'b1));
      end
    end
  endtask

  // Context 20 on two cycles of three and its neighbour on the third, so requests of one RAM row
  // follow each other whether a row holds one context or two
  int unsigned forwarded = 0;
  always @(negedge clk) begin
    if (rst_n && u_dut.u_counters.u_banks.forward && u_dut.u_counters.u_banks.s1_valid_q) begin
      forwarded++;
    end
  end

  // Late events of an interval that a second tick has made invisible
  int unsigned pending_dropped = 0;
  int unsigned requests_dropped = 0;
  always @(negedge clk) begin
    if (rst_n && u_dut.u_counters.pm_tick_q) begin
      if (u_dut.u_counters.pending_q[u_dut.u_counters.cleared_set] != '0) pending_dropped++;
      if (u_dut.u_counters.u_banks.count_q != 0 || u_dut.u_counters.u_banks.s1_valid_q ||
          (u_dut.u_counters.inc_valid_q && !u_dut.u_counters.ram_inc_valid)) begin
        requests_dropped++;
      end
    end
  end

  task automatic test_same_row();
    logic done;
    int unsigned forwarded_before;
    forwarded_before = forwarded;
    done = 1'b0;
    fork
      begin
        for (int n = 0; n < 800; n++) begin
          @(negedge clk);
          ctx_events(n % 3 == 2 ? 21 : 20, 4'($urandom), $urandom_range(0, 3) == 0, n == 400);
        end
        @(negedge clk);
        quiet_events();
        done = 1'b1;
      end
      while (!done)
      read_window(counter_address($urandom_range(20, 21), $urandom_range(0, 3), 1'($urandom)));
    join
    repeat (3) @(negedge clk);
    for (int c = 19; c < 23; c++) begin
      for (int k = 0; k < 4; k++) begin
        read_check(counter_address(c, k, 1'b0));
        read_check(counter_address(c, k, 1'b1));
      end
    end
    $display("RESULT counter_forwarded_requests %0d", forwarded - forwarded_before);
    check("forwarding exercised", 32'(forwarded > forwarded_before), 1);
  endtask

  // Several intervals of intermittent events, with reads in the traffic
  task automatic test_intervals();
    int unsigned ticks[7] = '{520, 1100, 1102, 1700, 1701, 2300, 3500};
    logic done;
    done = 1'b0;
    fork
      begin
        for (int n = 0; n < 4200; n++) begin
          logic pm;
          pm = 1'b0;
          foreach (ticks[i]) if (ticks[i] == n) pm = 1'b1;
          @(negedge clk);
          random_events((n / 150) % 2 == 0 ? 0 : 6, pm);
        end
        @(negedge clk);
        quiet_events();
        done = 1'b1;
      end
      while (!done)
      read_window(counter_address($urandom_range(0, 79), $urandom_range(0, 3), 1'($urandom)));
    join
    repeat (3) @(negedge clk);
    read_all_ctx();
    $display("RESULT ticks_with_pending_dropped %0d, with requests in flight %0d", pending_dropped,
             requests_dropped);
    check("dropping exercised", 32'(pending_dropped > 0 && requests_dropped > 0), 1);
  endtask

  // Reset while events run, with counts in both banks
  task automatic test_reset_in_traffic();
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      random_events(20, n == 200);
    end
    do_reset(2);
    check("counter RAM holds old counts", 32'(ram_nonzero_words() > 0), 1);
    test_first_cycle();
    read_all_ctx();
  endtask

  // Reads and writes issued back to back on both channels at once
  task automatic test_back_to_back();
    logic [31:0] data;
    logic [1:0] resp;
    int unsigned start;
    start = cycle;
    fork
      for (int i = 0; i < 50; i++) begin
        logic [15:0] a;
        a = 16'h0404 + 16'(4 * (i % 2));
        void'(model.write(a, 32'(i * 3), 4'hF));
        drv.write(a, 32'(i * 3), resp);
      end
      for (int i = 0; i < 50; i++) begin
        drv.read(16'h0000 + 16'(4 * (i % 2)), data, resp);
        check("b2b read", data, model.read(16'h0000 + 16'(4 * (i % 2))));
      end
    join
    $display("RESULT back_to_back_cycles_per_100 %0d", cycle - start);
    read_check(16'h0404);
    read_check(16'h0408);
  endtask

  // A write and a read handshaken in the same cycle on one address return the new value
  task automatic test_same_cycle();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int i = 0; i < 4; i++) begin
      logic [31:0] v;
      v = $urandom;
      @(negedge clk);
      bus.awaddr  = 16'h0404;
      bus.awvalid = 1'b1;
      bus.wdata   = v;
      bus.wstrb   = 4'hF;
      bus.wvalid  = 1'b1;
      bus.araddr  = 16'h0404;
      bus.arvalid = 1'b1;
      check("all ready", 32'({bus.awready, bus.wready, bus.arready}), 7);
      @(negedge clk);
      bus.awvalid = 1'b0;
      bus.wvalid  = 1'b0;
      bus.arvalid = 1'b0;
      void'(model.write(16'h0404, v, 4'hF));
      fork
        drv.take_b(resp, 0);
        drv.take_r(data, resp, 0);
      join
      check("same cycle read", data, model.read(16'h0404));
    end
  endtask

  // Reset between the address and data of a write, and during a read
  task automatic test_reset_mid_access();
    logic [31:0] data;
    logic [ 1:0] resp;
    @(negedge clk);
    bus.awaddr  = 16'h0408;
    bus.awvalid = 1'b1;
    bus.araddr  = 16'h0000;
    bus.arvalid = 1'b1;
    @(negedge clk);
    bus.awvalid = 1'b0;
    bus.arvalid = 1'b0;
    @(negedge clk);
    #300 rst_n = 1'b0;
    #10;
    check("ready in reset", 32'({bus.awready, bus.wready, bus.arready, bus.bvalid, bus.rvalid}), 0);
    clear_inputs();
    model.reset();
    tbl_seen.delete();
    bus.wdata  = 32'hFFFF_FFFF;
    bus.wstrb  = 4'hF;
    bus.wvalid = 1'b1;
    repeat (3) @(negedge clk);
    check("ready in reset", 32'({bus.awready, bus.wready, bus.arready, bus.bvalid, bus.rvalid}), 0);
    bus.wvalid = 1'b0;
    #500 rst_n = 1'b1;
    test_first_cycle();
    read_check(16'h0408);
    read_check(16'h0008);
  endtask

  initial begin
    model = new();
    drv   = new(bus);
    drv.idle();
    clear_inputs();
    do_reset(5);
    test_first_cycle();
    $display("cycle %0d counters from random RAM", cycle);
    test_ram_reset();
    $display("cycle %0d reset values", cycle);
    test_reset_values();
    $display("cycle %0d access types", cycle);
    test_access_types();
    test_config_outputs();
    $display("cycle %0d status and irq", cycle);
    test_status_and_irq();
    $display("cycle %0d tables", cycle);
    test_tables();
    $display("cycle %0d tti", cycle);
    test_tti();
    $display("cycle %0d counters", cycle);
    test_counters(600);
    $display("cycle %0d counter banks", cycle);
    test_tick_cycle_event();
    test_same_row();
    test_intervals();
    test_reset_in_traffic();
    $display("cycle %0d back to back", cycle);
    test_back_to_back();
    test_same_cycle();
    $display("cycle %0d reset in mid-access", cycle);
    test_reset_mid_access();
    test_counters(200);
    $display("RESULT register_read_edges_max %0d", latency_register_max);
    $display("RESULT counter_read_edges_min %0d max %0d", latency_counter_min, latency_counter_max);
    check("register read latency", latency_register_max, 3);
    check("counter read latency within 6 to 16 edges",
          32'(latency_counter_min >= 6 && latency_counter_max <= 16), 1);
    $display("RESULT register_checks %0d", checks);
    $display("RESULT mismatches %0d", errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("%%Error TEST FAILED");
    $finish;
  end

endmodule
