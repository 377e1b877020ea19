// AXI4-Lite registers, shadow tables, counters and interrupt.
module am_csr
  import am_pkg::*;
  import am_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-LITE SLAVE
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic                   irq,
    input  logic                   pm_tick,

    // CONFIGURATION
    output am_lrx_cfg_t  csr_lrx_cfg_0,
    output am_lrx_cfg_t  csr_lrx_cfg_1,
    output am_fecd_cfg_t csr_fecd_cfg_0,
    output am_fecd_cfg_t csr_fecd_cfg_1,
    output am_ohm_cfg_t  csr_ohm_cfg_0,
    output am_ohm_cfg_t  csr_ohm_cfg_1,
    output am_ltx_cfg_t  csr_ltx_cfg_0,
    output am_ltx_cfg_t  csr_ltx_cfg_1,
    output am_gmx_cfg_t  csr_gmx_cfg,
    output logic         csr_tbl_wr_valid,
    output am_tbl_wr_t   csr_tbl_wr,
    output logic         csr_gmx_switch_req,
    output logic         csr_tti_valid,
    output am_tti_wr_t   csr_tti,
    output logic         csr_snc_wr_valid,
    output am_snc_wr_t   csr_snc_wr,
    input  logic         snc_csr_wr_ready,
    output logic         csr_snc_rd_valid,
    output am_snc_addr_t csr_snc_rd_addr,

    // STATUS AND EVENTS
    input am_lrx_status_t                lrx_csr_status_0,
    input am_lrx_status_t                lrx_csr_status_1,
    input logic                          lrx_csr_evt_valid_0,
    input logic                          lrx_csr_evt_valid_1,
    input am_lrx_evt_t                   lrx_csr_evt_0,
    input am_lrx_evt_t                   lrx_csr_evt_1,
    input logic                          fecd_csr_evt_valid_0,
    input logic                          fecd_csr_evt_valid_1,
    input am_fecd_evt_t                  fecd_csr_evt_0,
    input am_fecd_evt_t                  fecd_csr_evt_1,
    input am_ohm_status_t                ohm_csr_status_0,
    input am_ohm_status_t                ohm_csr_status_1,
    input logic                          ohm_csr_evt_valid_0,
    input logic                          ohm_csr_evt_valid_1,
    input am_ohm_evt_t                   ohm_csr_evt_0,
    input am_ohm_evt_t                   ohm_csr_evt_1,
    input logic                          ltx_csr_evt_valid_0,
    input logic                          ltx_csr_evt_valid_1,
    input am_ltx_evt_t                   ltx_csr_evt_0,
    input am_ltx_evt_t                   ltx_csr_evt_1,
    input am_gmx_status_t                gmx_csr_status,
    input am_gdm_status_t                gdm_csr_status_0,
    input am_gdm_status_t                gdm_csr_status_1,
    input logic                          gdm_csr_evt_valid_0,
    input logic                          gdm_csr_evt_valid_1,
    input am_gdm_evt_t                   gdm_csr_evt_0,
    input am_gdm_evt_t                   gdm_csr_evt_1,
    input logic                          tbuf_ing_csr_evt_valid,
    input am_tbuf_evt_t                  tbuf_ing_csr_evt,
    input logic                          tbuf_egr_csr_evt_valid,
    input am_tbuf_evt_t                  tbuf_egr_csr_evt,
    input logic                          pace_csr_evt_valid,
    input am_pace_evt_t                  pace_csr_evt,
    input logic           [CONTEXTS-1:0] snc_csr_ctx_sf,
    input logic                          snc_csr_evt_valid,
    input am_snc_evt_t                   snc_csr_evt,
    input logic                          snc_csr_rd_valid,
    input am_snc_data_t                  snc_csr_rd_data,

    // LO OVERHEAD WINDOW
    output logic                               csr_looh_req_valid,
    output am_looh_reg_req_t                   csr_looh_req,
    input  logic                               looh_csr_rsp_valid,
    input  logic             [AXIL_DATA_W-1:0] looh_csr_rsp_rdata,
    input  logic                               looh_csr_defect_change,
    input  logic                               looh_csr_overflow,

    // AMP STATUS
    input am_amp_car_status_t [CONTEXTS-1:0]      amp_csr_carrier,
    input logic               [CONTEXTS-1:0][5:0] amp_csr_jc,
    input am_amp_status_t                         amp_csr_status,
    input logic                                   amp_csr_evt
);

  // RESET RELEASE
  // Ready outputs stay low until the first edge after reset.
  logic active_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // STATUS AND EVENT CAPTURE
  am_lrx_status_t [PORTS-1:0] lrx_status_q;
  am_lrx_status_t [PORTS-1:0] lrx_status_prev_q;
  am_ohm_status_t [PORTS-1:0] ohm_status_q;
  am_ohm_status_t [PORTS-1:0] ohm_status_prev_q;
  am_gdm_status_t [PORTS-1:0] gdm_status_q;
  logic gmx_bank_q;
  logic gmx_pending_q;
  logic gmx_bank_prev_q;
  logic [CONTEXTS-1:0] ctx_sf_q;
  logic pm_tick_q;
  logic [PORTS-1:0] lrx_evt_valid_q;
  am_lrx_evt_t [PORTS-1:0] lrx_evt_q;
  logic [PORTS-1:0] fecd_evt_valid_q;
  am_fecd_evt_t [PORTS-1:0] fecd_evt_q;
  logic [PORTS-1:0] ohm_evt_valid_q;
  am_ohm_evt_t [PORTS-1:0] ohm_evt_q;
  logic [PORTS-1:0] ltx_evt_valid_q;
  am_ltx_evt_t [PORTS-1:0] ltx_evt_q;
  logic [PORTS-1:0] gdm_evt_valid_q;
  am_gdm_evt_t [PORTS-1:0] gdm_evt_q;
  logic tbuf_ing_evt_valid_q;
  logic tbuf_ing_overflow_q;
  logic [CTX_W-1:0] tbuf_ing_ctx_q;
  logic tbuf_egr_evt_valid_q;
  am_tbuf_evt_t tbuf_egr_evt_q;
  logic pace_evt_valid_q;
  am_pace_evt_t pace_evt_q;
  logic snc_evt_valid_q;
  logic [CTX_W-1:0] snc_evt_ctx_q;
  logic looh_defect_q;
  logic looh_overflow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_status_q <= '0;
      lrx_status_prev_q <= '0;
      ohm_status_q <= '0;
      ohm_status_prev_q <= '0;
      gdm_status_q <= '0;
      gmx_bank_q <= 1'b0;
      gmx_pending_q <= 1'b0;
      gmx_bank_prev_q <= 1'b0;
      ctx_sf_q <= '0;
      pm_tick_q <= 1'b0;
      lrx_evt_valid_q <= '0;
      lrx_evt_q <= '0;
      fecd_evt_valid_q <= '0;
      fecd_evt_q <= '0;
      ohm_evt_valid_q <= '0;
      ohm_evt_q <= '0;
      ltx_evt_valid_q <= '0;
      ltx_evt_q <= '0;
      gdm_evt_valid_q <= '0;
      gdm_evt_q <= '0;
      tbuf_ing_evt_valid_q <= 1'b0;
      tbuf_ing_overflow_q <= 1'b0;
      tbuf_ing_ctx_q <= '0;
      tbuf_egr_evt_valid_q <= 1'b0;
      tbuf_egr_evt_q <= '0;
      pace_evt_valid_q <= 1'b0;
      pace_evt_q <= '0;
      snc_evt_valid_q <= 1'b0;
      snc_evt_ctx_q <= '0;
      looh_defect_q <= 1'b0;
      looh_overflow_q <= 1'b0;
    end else begin
      lrx_status_q <= {lrx_csr_status_1, lrx_csr_status_0};
      lrx_status_prev_q <= lrx_status_q;
      ohm_status_q <= {ohm_csr_status_1, ohm_csr_status_0};
      ohm_status_prev_q <= ohm_status_q;
      gdm_status_q <= {gdm_csr_status_1, gdm_csr_status_0};
      gmx_bank_q <= gmx_csr_status.bank;
      gmx_pending_q <= gmx_csr_status.switch_pending;
      gmx_bank_prev_q <= gmx_bank_q;
      ctx_sf_q <= snc_csr_ctx_sf;
      pm_tick_q <= pm_tick;
      lrx_evt_valid_q <= {lrx_csr_evt_valid_1, lrx_csr_evt_valid_0};
      lrx_evt_q <= {lrx_csr_evt_1, lrx_csr_evt_0};
      fecd_evt_valid_q <= {fecd_csr_evt_valid_1, fecd_csr_evt_valid_0};
      fecd_evt_q <= {fecd_csr_evt_1, fecd_csr_evt_0};
      ohm_evt_valid_q <= {ohm_csr_evt_valid_1, ohm_csr_evt_valid_0};
      ohm_evt_q <= {ohm_csr_evt_1, ohm_csr_evt_0};
      ltx_evt_valid_q <= {ltx_csr_evt_valid_1, ltx_csr_evt_valid_0};
      ltx_evt_q <= {ltx_csr_evt_1, ltx_csr_evt_0};
      gdm_evt_valid_q <= {gdm_csr_evt_valid_1, gdm_csr_evt_valid_0};
      gdm_evt_q <= {gdm_csr_evt_1, gdm_csr_evt_0};
      tbuf_ing_evt_valid_q <= tbuf_ing_csr_evt_valid;
      tbuf_ing_overflow_q <= tbuf_ing_csr_evt.overflow;
      tbuf_ing_ctx_q <= tbuf_ing_csr_evt.ctx;
      tbuf_egr_evt_valid_q <= tbuf_egr_csr_evt_valid;
      tbuf_egr_evt_q <= tbuf_egr_csr_evt;
      pace_evt_valid_q <= pace_csr_evt_valid;
      pace_evt_q <= pace_csr_evt;
      snc_evt_valid_q <= snc_csr_evt_valid;
      snc_evt_ctx_q <= snc_csr_evt.ctx;
      looh_defect_q <= looh_csr_defect_change;
      looh_overflow_q <= looh_csr_overflow;
    end
  end

  // READ STAGES
  logic read_s1;
  logic read_s2;
  logic [AXIL_ADDR_W-1:2] read_addr;
  region_e read_region;
  logic [CTX_W-1:0] read_index;

  // WRITE CHANNEL
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:2] aw_addr_q;
  logic w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic tti_busy_q;
  logic [1:0] tti_byte_q;
  logic tti_last;
  logic write_exec;
  logic write_full;
  decode_t write_decode;

  logic looh_write_busy_q;
  logic looh_write_done;
  logic write_looh;
  logic looh_read_start;
  logic looh_read_pending_q;
  logic looh_read_busy_q;
  logic looh_read_done;
  logic looh_issue_read;
  logic looh_bus_busy;
  logic [LOOH_ADDR_W+1:2] looh_read_addr_q;

  assign s_axil_awready = active_q && !aw_held_q && !bvalid_q && !tti_busy_q && !looh_write_busy_q;
  assign s_axil_wready  = active_q && !w_held_q && !bvalid_q && !tti_busy_q && !looh_write_busy_q;
  assign s_axil_bvalid  = bvalid_q;
  assign s_axil_bresp   = bresp_q;

  // A write to the LO overhead window waits while a read of the window is on its bus, and a
  // write to the selector window while am_snc still holds the previous one.
  // A whole context word first reads its entry from the table RAM and executes a cycle later.
  logic write_ready;
  logic ctx_rmw_read;
  logic ctx_old_valid_q;

  assign write_ready = aw_held_q && w_held_q
      && !(write_decode.region == REGION_LOOH && looh_read_busy_q)
      && !(write_decode.region == REGION_SNC && !snc_csr_wr_ready);
  // The context region holds neither wait term, so write_ready is left out to keep
  // snc_csr_wr_ready off the path to s_axil_arready.
  assign ctx_rmw_read = aw_held_q && w_held_q && write_full && write_decode.region == REGION_CTX
      && !ctx_old_valid_q && !read_s1;
  assign write_exec = write_ready
      && !(write_full && write_decode.region == REGION_CTX && !ctx_old_valid_q);
  assign write_full = &w_strb_q;
  assign write_decode = decode_address(aw_addr_q[AXIL_ADDR_W-1:2]);
  assign tti_last = tti_busy_q && tti_byte_q == 2'(TTI_BYTES_PER_WORD - 1);

  // Register decode of the write
  logic wbank_q;
  logic table_refused;
  logic write_table;
  logic write_slot;
  logic write_ctx;
  logic write_tti;
  logic write_global;
  logic write_port;
  logic write_snc;
  logic switch_pending;

  assign table_refused = wbank_q == gmx_bank_q || switch_pending;
  assign write_slot = write_exec && write_full && write_decode.region == REGION_SLOT;
  assign write_ctx = write_exec && write_full && write_decode.region == REGION_CTX;
  assign write_table = (write_slot || write_ctx) && !table_refused;
  assign write_tti = write_exec && write_full && write_decode.region == REGION_TTI;
  assign write_global = write_exec && write_full && write_decode.region == REGION_GLOBAL;
  assign write_port = write_exec && write_full && write_decode.region == REGION_PORT;
  assign write_snc = write_exec && write_full && write_decode.region == REGION_SNC;
  assign write_looh = write_exec && write_full && write_decode.region == REGION_LOOH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
      aw_addr_q <= '0;
      w_held_q <= 1'b0;
      w_data_q <= '0;
      w_strb_q <= '0;
      bvalid_q <= 1'b0;
      bresp_q <= RESP_OKAY;
      tti_busy_q <= 1'b0;
      tti_byte_q <= '0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
      end else if (write_exec) begin
        aw_held_q <= 1'b0;
      end

      if (s_axil_wvalid && s_axil_wready) begin
        w_held_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (write_exec) begin
        w_held_q <= 1'b0;
      end

      if (write_tti) begin
        tti_busy_q <= 1'b1;
        tti_byte_q <= '0;
      end else if (tti_busy_q) begin
        tti_byte_q <= tti_byte_q + 2'd1;
        if (tti_last) begin
          tti_busy_q <= 1'b0;
        end
      end

      if ((write_exec && !write_tti && !write_looh) || tti_last || looh_write_done) begin
        bvalid_q <= 1'b1;
        bresp_q  <= (write_slot || write_ctx) && table_refused ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // TTI BROADCAST
  logic [2:0] tti_level_q;
  logic tti_port_q;
  logic tti_expected_q;
  logic [3:0] tti_word_q;
  logic [AXIL_DATA_W-1:0] tti_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_level_q <= '0;
      tti_port_q <= 1'b0;
      tti_expected_q <= 1'b0;
      tti_word_q <= '0;
      tti_data_q <= '0;
    end else if (write_tti) begin
      tti_level_q <= aw_addr_q[9:7];
      tti_port_q <= write_decode.port;
      tti_expected_q <= aw_addr_q[6];
      tti_word_q <= write_decode.word[3:0];
      tti_data_q <= w_data_q;
    end else if (tti_busy_q) begin
      tti_data_q <= {tti_data_q[AXIL_DATA_W-9:0], 8'h00};
    end
  end

  assign csr_tti_valid = tti_busy_q;
  assign csr_tti.port = tti_port_q;
  assign csr_tti.expected = tti_expected_q;
  assign csr_tti.level = tti_level_q;
  assign csr_tti.index = {tti_word_q, tti_byte_q};
  assign csr_tti.data = tti_data_q[AXIL_DATA_W-1-:8];

  // GLOBAL REGISTERS
  logic [PORTS-1:0] tx_enable_q;
  logic [IRQ_BITS-1:0] irq_status_q;
  logic [IRQ_BITS-1:0] irq_mask_q;
  logic [IRQ_BITS-1:0] irq_set;
  logic [IRQ_BITS-1:0] irq_clear;
  logic switch_req_q;
  logic switch_hold_q;
  logic [15:0] ais_idle_cycles_q;
  logic irq_q;
  logic switch_write;
  logic tx_bank_flip;

  assign switch_write = write_global && write_decode.word[5:0] == GW_TABLE_CTRL && w_data_q[0];
  assign tx_bank_flip = gmx_bank_q != gmx_bank_prev_q;
  assign switch_pending = switch_hold_q || gmx_pending_q;
  assign irq_clear = write_global && write_decode.word[5:0] == GW_IRQ_STATUS ?
      w_data_q[IRQ_BITS-1:0] : '0;

  // Sticky event sources
  always_comb begin
    irq_set = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      irq_set[0+p]  = lrx_status_q[p].align.lof && !lrx_status_prev_q[p].align.lof;
      irq_set[2+p]  = lrx_status_q[p].align.lom && !lrx_status_prev_q[p].align.lom;
      irq_set[4+p]  = lrx_status_q[p].los && !lrx_status_prev_q[p].los;
      irq_set[6+p]  = ohm_status_q[p].server_fail != ohm_status_prev_q[p].server_fail;
      irq_set[11+p] = fecd_evt_valid_q[p] && fecd_evt_q[p].uncorrectable != '0;
      irq_set[13+p] = ltx_evt_valid_q[p] && (ltx_evt_q[p].underrun || ltx_evt_q[p].overrun);
    end
    irq_set[8]  = tbuf_ing_evt_valid_q && tbuf_ing_overflow_q;
    irq_set[9]  = tbuf_egr_evt_valid_q && tbuf_egr_evt_q.overflow;
    irq_set[10] = |(gdm_evt_valid_q &{gdm_evt_q[1].jc_error, gdm_evt_q[0].jc_error});
    irq_set[15] = tx_bank_flip;
    irq_set[16] = pm_tick_q;
    irq_set[17] = snc_evt_valid_q;
    irq_set[18] = amp_csr_evt;
    irq_set[19] = looh_defect_q;
    irq_set[20] = looh_overflow_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_enable_q <= '1;
      irq_status_q <= '0;
      irq_mask_q <= '0;
      wbank_q <= 1'b0;
      switch_req_q <= 1'b0;
      switch_hold_q <= 1'b0;
      ais_idle_cycles_q <= 16'd4096;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= |(irq_status_q & irq_mask_q);
      switch_req_q <= switch_write && !switch_pending;

      // The unit reports pending a few cycles after the request, so hold it here until then.
      if (switch_write && !switch_pending) begin
        switch_hold_q <= 1'b1;
      end else if (gmx_pending_q || tx_bank_flip) begin
        switch_hold_q <= 1'b0;
      end

      if (write_global) begin
        case (write_decode.word[5:0])
          GW_CTRL: tx_enable_q <= w_data_q[PORTS-1:0];
          GW_IRQ_MASK: irq_mask_q <= w_data_q[IRQ_BITS-1:0];
          GW_TABLE_CTRL: wbank_q <= w_data_q[4];
          GW_GMX_CFG: ais_idle_cycles_q <= w_data_q[15:0];
          default: ;
        endcase
      end
    end
  end

  assign irq = irq_q;
  assign csr_gmx_switch_req = switch_req_q;
  assign csr_gmx_cfg.ais_idle_cycles = ais_idle_cycles_q;

  // PROTECTION SELECTOR WINDOW
  assign csr_snc_wr_valid = write_snc;
  assign csr_snc_wr.addr = aw_addr_q[SNC_ADDR_W+1:2];
  assign csr_snc_wr.data = w_data_q;

  // PER-PORT REGISTERS
  port_regs_t [PORTS-1:0] port_regs_q;

  am_csr_ports u_ports (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_valid   (write_port),
      .write_port    (write_decode.port),
      .write_word    (write_decode.word),
      .write_data    (w_data_q[3*LEVELS-1:0]),
      .tx_enable     (tx_enable_q),
      .port_regs     (port_regs_q),
      .csr_lrx_cfg_0 (csr_lrx_cfg_0),
      .csr_lrx_cfg_1 (csr_lrx_cfg_1),
      .csr_fecd_cfg_0(csr_fecd_cfg_0),
      .csr_fecd_cfg_1(csr_fecd_cfg_1),
      .csr_ohm_cfg_0 (csr_ohm_cfg_0),
      .csr_ohm_cfg_1 (csr_ohm_cfg_1),
      .csr_ltx_cfg_0 (csr_ltx_cfg_0),
      .csr_ltx_cfg_1 (csr_ltx_cfg_1)
  );

  // TABLES
  // Both banks are kept here for readback; every consumer holds its own copy.
  logic [CTX_W-1:0] read_index_s1;
  am_slot_entry_t read_slot_entry;
  am_ctx_cfg_t read_ctx_entry;

  assign read_index_s1 = decode_address(read_addr).index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_old_valid_q <= 1'b0;
    end else begin
      ctx_old_valid_q <= ctx_rmw_read;
    end
  end

  am_csr_tables u_tables (
      .clk             (clk),
      .rst_n           (rst_n),
      .wbank           (wbank_q),
      .write_table     (write_table),
      .write_slot      (write_slot),
      .write_ctx       (write_ctx),
      .ctx_rmw_read    (ctx_rmw_read),
      .write_index     (write_decode.index),
      .write_word      (write_decode.word[1:0]),
      .write_data      (w_data_q),
      .read_s1         (read_s1),
      .read_index_s1   (read_index_s1),
      .read_index_s2   (read_index),
      .read_slot_entry (read_slot_entry),
      .read_ctx_entry  (read_ctx_entry),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr      (csr_tbl_wr)
  );

  // COUNTERS
  logic [PORTS-1:0][PORT_COUNTERS-1:0][INC_W-1:0] port_inc;
  logic [CTX_COUNTERS-1:0] ctx_evt_a_valid;
  logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_a_ctx;
  logic [CTX_COUNTERS-1:0] ctx_evt_b_valid;
  logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_b_ctx;
  logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_live;
  logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_snap;
  logic count_start;
  logic [CTX_W-1:0] count_ctx;
  logic [COUNTER_SEL_W-1:0] count_counter;
  logic count_snapshot;
  logic count_done;
  logic [AXIL_DATA_W-1:0] count_data;

  always_comb begin
    port_inc = '0;
    for (int unsigned p = 0; p < PORTS; p++) begin
      if (fecd_evt_valid_q[p]) begin
        port_inc[p][0] = INC_W'(fecd_evt_q[p].bytes);
        port_inc[p][1] = fecd_evt_q[p].ones;
        port_inc[p][2] = fecd_evt_q[p].zeros;
        port_inc[p][3] = INC_W'(fecd_evt_q[p].uncorrectable);
      end
      if (ohm_evt_valid_q[p]) begin
        port_inc[p][4] = INC_W'(ohm_evt_q[p].sm_bip);
        port_inc[p][5] = INC_W'(ohm_evt_q[p].sm_bei);
        for (int unsigned l = 0; l < LEVELS; l++) begin
          port_inc[p][6+l]  = INC_W'(ohm_evt_q[p].bip[l]);
          port_inc[p][13+l] = INC_W'(ohm_evt_q[p].bei[l]);
        end
      end
      if (ltx_evt_valid_q[p]) begin
        port_inc[p][20] = INC_W'(ltx_evt_q[p].underrun);
        port_inc[p][21] = INC_W'(ltx_evt_q[p].overrun);
      end
      if (lrx_evt_valid_q[p]) begin
        port_inc[p][22] = INC_W'(lrx_evt_q[p].oof_entry);
      end
      if (gdm_evt_valid_q[p]) begin
        port_inc[p][23] = INC_W'(gdm_evt_q[p].jc_error);
        port_inc[p][24] = INC_W'(gdm_evt_q[p].jc_corrected);
      end
    end
  end

  // Context counter sources: ingress overflow, egress overflow, JC error, egress underflow,
  // selector switches
  assign ctx_evt_a_valid = {
    snc_evt_valid_q,
    pace_evt_valid_q && pace_evt_q.underflow,
    gdm_evt_valid_q[0] && gdm_evt_q[0].jc_error,
    tbuf_egr_evt_valid_q && tbuf_egr_evt_q.overflow,
    tbuf_ing_evt_valid_q && tbuf_ing_overflow_q
  };
  assign ctx_evt_a_ctx[4] = snc_evt_ctx_q;
  assign ctx_evt_a_ctx[3] = pace_evt_q.ctx;
  assign ctx_evt_a_ctx[2] = gdm_evt_q[0].ctx;
  assign ctx_evt_a_ctx[1] = tbuf_egr_evt_q.ctx;
  assign ctx_evt_a_ctx[0] = tbuf_ing_ctx_q;
  assign ctx_evt_b_valid = {
    1'b0,
    tbuf_egr_evt_valid_q && tbuf_egr_evt_q.underflow,
    gdm_evt_valid_q[1] && gdm_evt_q[1].jc_error,
    2'b00
  };
  assign ctx_evt_b_ctx[4] = '0;
  assign ctx_evt_b_ctx[3] = tbuf_egr_evt_q.ctx;
  assign ctx_evt_b_ctx[2] = gdm_evt_q[1].ctx;
  assign ctx_evt_b_ctx[1:0] = '0;

  am_csr_counters #(
      .PORT_COUNTERS(PORT_COUNTERS),
      .CTX_COUNTERS (CTX_COUNTERS),
      .INC_W        (INC_W)
  ) u_counters (
      .clk              (clk),
      .rst_n            (rst_n),
      .pm_tick_q        (pm_tick_q),
      .port_inc_q       (port_inc),
      .ctx_evt_a_valid_q(ctx_evt_a_valid),
      .ctx_evt_a_ctx_q  (ctx_evt_a_ctx),
      .ctx_evt_b_valid_q(ctx_evt_b_valid),
      .ctx_evt_b_ctx_q  (ctx_evt_b_ctx),
      .port_live        (port_live),
      .port_snap        (port_snap),
      .ctx_rd_start     (count_start),
      .ctx_rd_ctx       (count_ctx),
      .ctx_rd_counter   (count_counter),
      .ctx_rd_snapshot  (count_snapshot),
      .ctx_rd_done      (count_done),
      .ctx_rd_data      (count_data)
  );

  // READ PIPELINE
  logic [AXIL_DATA_W-1:0] table_ctrl_word;

  assign looh_read_start = read_s2 && read_region == REGION_LOOH;
  assign table_ctrl_word = {
    18'd0,
    gdm_status_q[1].bank_locked,
    gdm_status_q[1].bank,
    gdm_status_q[0].bank_locked,
    gdm_status_q[0].bank,
    switch_pending,
    gmx_bank_q,
    3'd0,
    wbank_q,
    4'd0
  };

  am_csr_read u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .active            (active_q),
      .ar_word_addr      (s_axil_araddr[AXIL_ADDR_W-1:2]),
      .s_axil_arvalid    (s_axil_arvalid),
      .s_axil_arready    (s_axil_arready),
      .s_axil_rdata      (s_axil_rdata),
      .s_axil_rresp      (s_axil_rresp),
      .s_axil_rvalid     (s_axil_rvalid),
      .s_axil_rready     (s_axil_rready),
      .ctx_rmw_read      (ctx_rmw_read),
      .read_s1           (read_s1),
      .read_s2           (read_s2),
      .read_addr         (read_addr),
      .read_region       (read_region),
      .read_index        (read_index),
      .tx_enable         (tx_enable_q),
      .irq_status        (irq_status_q),
      .irq_mask          (irq_mask_q),
      .ais_idle_cycles   (ais_idle_cycles_q),
      .table_ctrl_word   (table_ctrl_word),
      .ctx_sf            (ctx_sf_q),
      .port_regs         (port_regs_q),
      .lrx_status        (lrx_status_q),
      .ohm_status        (ohm_status_q),
      .port_live         (port_live),
      .port_snap         (port_snap),
      .read_slot_entry   (read_slot_entry),
      .read_ctx_entry    (read_ctx_entry),
      .amp_csr_carrier   (amp_csr_carrier),
      .amp_csr_jc        (amp_csr_jc),
      .amp_csr_status    (amp_csr_status),
      .count_start       (count_start),
      .count_ctx         (count_ctx),
      .count_counter     (count_counter),
      .count_snapshot    (count_snapshot),
      .count_done        (count_done),
      .count_data        (count_data),
      .csr_snc_rd_valid  (csr_snc_rd_valid),
      .csr_snc_rd_addr   (csr_snc_rd_addr),
      .snc_csr_rd_valid  (snc_csr_rd_valid),
      .snc_csr_rd_data   (snc_csr_rd_data),
      .looh_read_done    (looh_read_done),
      .looh_csr_rsp_rdata(looh_csr_rsp_rdata)
  );

  // LO OVERHEAD WINDOW
  // am_looh takes one request at a time and answers it within a few cycles. A write that meets
  // a read goes first, and the read waits for the bus.
  assign looh_bus_busy   = looh_write_busy_q || looh_read_busy_q;
  assign looh_issue_read = looh_read_pending_q && !looh_bus_busy && !write_looh;
  assign looh_write_done = looh_write_busy_q && looh_csr_rsp_valid;
  assign looh_read_done  = looh_read_busy_q && looh_csr_rsp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      looh_write_busy_q <= 1'b0;
      looh_read_pending_q <= 1'b0;
      looh_read_busy_q <= 1'b0;
      looh_read_addr_q <= '0;
      csr_looh_req_valid <= 1'b0;
      csr_looh_req <= '0;
    end else begin
      csr_looh_req_valid <= write_looh || looh_issue_read;
      if (write_looh) begin
        csr_looh_req.write <= 1'b1;
        csr_looh_req.addr  <= aw_addr_q[LOOH_ADDR_W+1:2];
        csr_looh_req.wdata <= w_data_q;
      end else if (looh_issue_read) begin
        csr_looh_req.write <= 1'b0;
        csr_looh_req.addr  <= looh_read_addr_q;
        csr_looh_req.wdata <= '0;
      end

      if (write_looh) begin
        looh_write_busy_q <= 1'b1;
      end else if (looh_write_done) begin
        looh_write_busy_q <= 1'b0;
      end

      if (looh_read_start) begin
        looh_read_pending_q <= 1'b1;
        looh_read_addr_q <= read_addr[LOOH_ADDR_W+1:2];
      end else if (looh_issue_read) begin
        looh_read_pending_q <= 1'b0;
      end

      if (looh_issue_read) begin
        looh_read_busy_q <= 1'b1;
      end else if (looh_read_done) begin
        looh_read_busy_q <= 1'b0;
      end
    end
  end

endmodule
