// Allemande-MXP top: two OTU4 line ports, LO ODU ingress and egress, management.
module am_top
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE PORT 0
    input  logic [WORD_BITS-1:0] rx0_data,
    input  logic                 rx0_valid,
    output logic [WORD_BITS-1:0] tx0_data,
    output logic                 tx0_valid,
    input  logic                 tx0_ready,

    // LINE PORT 1
    input  logic [WORD_BITS-1:0] rx1_data,
    input  logic                 rx1_valid,
    output logic [WORD_BITS-1:0] tx1_data,
    output logic                 tx1_valid,
    input  logic                 tx1_ready,

    // LO ODU INGRESS
    input  logic [WORD_BITS-1:0] ing_tdata,
    input  logic                 ing_tvalid,
    output logic                 ing_tready,
    input  logic [    CTX_W-1:0] ing_tdest,
    input  logic                 ing_tuser,

    // LO ODU EGRESS
    output logic [WORD_BITS-1:0] egr_tdata,
    output logic                 egr_tvalid,
    input  logic                 egr_tready,
    output logic [    CTX_W-1:0] egr_tdest,
    output logic                 egr_tuser,

    // MANAGEMENT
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
    input  logic                   pm_tick
);

  // RESET
  logic rst_core_n;

  am_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_core_n)
  );

  // REGISTERS
  am_lrx_cfg_t csr_lrx_cfg_0;
  am_lrx_cfg_t csr_lrx_cfg_1;
  am_fecd_cfg_t csr_fecd_cfg_0;
  am_fecd_cfg_t csr_fecd_cfg_1;
  am_ohm_cfg_t csr_ohm_cfg_0;
  am_ohm_cfg_t csr_ohm_cfg_1;
  am_ltx_cfg_t csr_ltx_cfg_0;
  am_ltx_cfg_t csr_ltx_cfg_1;
  am_gmx_cfg_t csr_gmx_cfg;
  logic csr_tbl_wr_valid;
  am_tbl_wr_t csr_tbl_wr;
  logic csr_gmx_switch_req;
  logic csr_tti_valid;
  am_tti_wr_t csr_tti;
  logic csr_snc_wr_valid;
  am_snc_wr_t csr_snc_wr;
  logic snc_csr_wr_ready;
  logic csr_snc_rd_valid;
  am_snc_addr_t csr_snc_rd_addr;

  // LINE RECEIVE
  logic lrx_fecd_valid_0;
  am_beat_t lrx_fecd_beat_0;
  am_lrx_status_t lrx_csr_status_0;
  logic lrx_csr_evt_valid_0;
  am_lrx_evt_t lrx_csr_evt_0;
  logic fecd_ohm_valid_0;
  am_beat_t fecd_ohm_beat_0;
  logic fecd_csr_evt_valid_0;
  am_fecd_evt_t fecd_csr_evt_0;
  logic ohm_gdm_valid_0;
  am_odu_word_t ohm_gdm_word_0;
  logic ohm_port_sf_0;
  logic ohm_ltx_back_valid_0;
  am_back_t ohm_ltx_back_0;
  am_ohm_status_t ohm_csr_status_0;
  logic ohm_csr_evt_valid_0;
  am_ohm_evt_t ohm_csr_evt_0;
  logic ltx_csr_evt_valid_0;
  am_ltx_evt_t ltx_csr_evt_0;
  logic [CONTEXTS-1:0] gdm_ctx_sf_0;
  am_gdm_status_t gdm_csr_status_0;
  logic gdm_csr_evt_valid_0;
  am_gdm_evt_t gdm_csr_evt_0;

  logic lrx_fecd_valid_1;
  am_beat_t lrx_fecd_beat_1;
  am_lrx_status_t lrx_csr_status_1;
  logic lrx_csr_evt_valid_1;
  am_lrx_evt_t lrx_csr_evt_1;
  logic fecd_ohm_valid_1;
  am_beat_t fecd_ohm_beat_1;
  logic fecd_csr_evt_valid_1;
  am_fecd_evt_t fecd_csr_evt_1;
  logic ohm_gdm_valid_1;
  am_odu_word_t ohm_gdm_word_1;
  logic ohm_port_sf_1;
  logic ohm_ltx_back_valid_1;
  am_back_t ohm_ltx_back_1;
  am_ohm_status_t ohm_csr_status_1;
  logic ohm_csr_evt_valid_1;
  am_ohm_evt_t ohm_csr_evt_1;
  logic ltx_csr_evt_valid_1;
  am_ltx_evt_t ltx_csr_evt_1;
  logic [CONTEXTS-1:0] gdm_ctx_sf_1;
  am_gdm_status_t gdm_csr_status_1;
  logic gdm_csr_evt_valid_1;
  am_gdm_evt_t gdm_csr_evt_1;

  // MULTIPLEXING
  logic [PORTS-1:0] ltx_gmx_pull;
  logic [PORTS-1:0] ltx_gmx_sync;
  am_gmx_status_t gmx_csr_status;
  logic gmx_tx_bank;
  logic gmx_tx_switch;
  logic gmx_tbuf_rd_valid;
  logic [CTX_W-1:0] gmx_tbuf_rd_ctx;
  logic tbuf_gmx_rd_valid;
  am_ctx_word_t tbuf_gmx_rd_word;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_gmx_fill;
  logic gmx_ltx_valid;
  am_odu_word_t gmx_ltx_word;
  logic [PORTS-1:0] gdm_tbuf_valid;
  am_ctx_word_t [PORTS-1:0] gdm_tbuf_word;
  logic [PORTS-1:0] gdm_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] gdm_pace_cm;

  // AMP SECOND STAGE
  logic [1:0][CONTEXTS-1:0] amp_carrier;
  logic [1:0][CONTEXTS-1:0] amp_ing_drop;
  logic gmx_amp_rd_carrier;
  logic [CONTEXTS-1:0] gmx_amp_idle;
  logic amp_tbuf_rd_valid;
  logic [CTX_W-1:0] amp_tbuf_rd_ctx;
  logic tbuf_amp_rd_valid;
  am_ctx_word_t tbuf_amp_rd_word;
  logic [PORTS-1:0] gdm_amp_valid;
  am_ctx_word_t [PORTS-1:0] gdm_amp_word;
  logic [PORTS-1:0] gdm_amp_bank;
  logic [PORTS-1:0][CONTEXTS-1:0] gdm_amp_sf;
  logic [PORTS-1:0] gdm_amp_mf_tick;
  logic [PORTS-1:0] amp_egr_valid;
  am_ctx_word_t [PORTS-1:0] amp_egr_word;
  logic [PORTS-1:0] amp_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] amp_pace_cm;
  logic [PORTS-1:0][CONTEXTS-1:0] amp_ctx_sf;
  am_amp_car_status_t [CONTEXTS-1:0] amp_csr_carrier;
  logic [CONTEXTS-1:0][5:0] amp_csr_jc;
  am_amp_status_t amp_csr_status;
  logic amp_csr_evt;
  am_amp_rd_t gmx_amp_rd;
  logic amp_looh_tap_valid;
  am_ctx_word_t amp_looh_tap_word;
  logic looh_amp_tap_valid;
  logic [WORD_BITS-1:0] looh_amp_tap_data;
  logic [PORTS-1:0] egr_wr_valid;
  am_ctx_word_t [PORTS-1:0] egr_wr_word;
  logic [PORTS-1:0] pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] pace_cm;

  // BUFFERS AND PACER
  logic [PORTS-1:0] ing_tbuf_wr_valid;
  am_ctx_word_t [PORTS-1:0] ing_tbuf_wr_word;
  logic [PORTS-1:0] tbuf_ing_wr_ready;
  logic tbuf_ing_csr_evt_valid;
  am_tbuf_evt_t tbuf_ing_csr_evt;
  logic pace_tbuf_rd_valid;
  logic [CTX_W-1:0] pace_tbuf_rd_ctx;
  logic tbuf_pace_rd_refused;
  logic tbuf_pace_rd_valid;
  am_ctx_word_t tbuf_pace_rd_word;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_pace_fill;
  logic [CONTEXTS-1:0] tbuf_pace_moved;
  logic [CONTEXTS-1:0] tbuf_looh_tx_restart;
  logic [CONTEXTS-1:0] tbuf_looh_egr_restart;
  logic tbuf_pace_bank;
  logic tbuf_egr_csr_evt_valid;
  am_tbuf_evt_t tbuf_egr_csr_evt;
  logic pace_csr_evt_valid;
  am_pace_evt_t pace_csr_evt;

  // PROTECTION
  logic [CONTEXTS-1:0] snc_sel_port;
  logic [CONTEXTS-1:0] snc_ctx_sf;
  logic snc_csr_evt_valid;
  am_snc_evt_t snc_csr_evt;
  logic snc_csr_rd_valid;
  am_snc_data_t snc_csr_rd_data;
  am_looh_sf_t [PORTS-1:0][CONTEXTS-1:0] looh_snc_sf;
  logic gmx_snc_tick;
  // LO OVERHEAD
  logic looh_gmx_rd_valid;
  am_ctx_word_t looh_gmx_rd_word;
  logic [WORD_BITS-1:0] pace_looh_tdata;
  logic pace_looh_tvalid;
  logic looh_pace_tready;
  logic [CTX_W-1:0] pace_looh_tdest;
  logic pace_looh_tuser;
  logic csr_looh_req_valid;
  am_looh_reg_req_t csr_looh_req;
  logic looh_csr_rsp_valid;
  logic [AXIL_DATA_W-1:0] looh_csr_rsp_rdata;
  logic looh_csr_defect_change;
  logic looh_csr_overflow;

  // COPY STATUS WITH CARRIER FAILURE
  logic [PORTS-1:0][CONTEXTS-1:0] copy_ctx_sf;

  am_csr u_csr (
      .clk                   (clk),
      .rst_n                 (rst_core_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .irq                   (irq),
      .pm_tick               (pm_tick),
      .csr_lrx_cfg_0         (csr_lrx_cfg_0),
      .csr_lrx_cfg_1         (csr_lrx_cfg_1),
      .csr_fecd_cfg_0        (csr_fecd_cfg_0),
      .csr_fecd_cfg_1        (csr_fecd_cfg_1),
      .csr_ohm_cfg_0         (csr_ohm_cfg_0),
      .csr_ohm_cfg_1         (csr_ohm_cfg_1),
      .csr_ltx_cfg_0         (csr_ltx_cfg_0),
      .csr_ltx_cfg_1         (csr_ltx_cfg_1),
      .csr_gmx_cfg           (csr_gmx_cfg),
      .csr_tbl_wr_valid      (csr_tbl_wr_valid),
      .csr_tbl_wr            (csr_tbl_wr),
      .csr_gmx_switch_req    (csr_gmx_switch_req),
      .csr_tti_valid         (csr_tti_valid),
      .csr_tti               (csr_tti),
      .csr_snc_wr_valid      (csr_snc_wr_valid),
      .csr_snc_wr            (csr_snc_wr),
      .snc_csr_wr_ready      (snc_csr_wr_ready),
      .csr_snc_rd_valid      (csr_snc_rd_valid),
      .csr_snc_rd_addr       (csr_snc_rd_addr),
      .lrx_csr_status_0      (lrx_csr_status_0),
      .lrx_csr_status_1      (lrx_csr_status_1),
      .lrx_csr_evt_valid_0   (lrx_csr_evt_valid_0),
      .lrx_csr_evt_valid_1   (lrx_csr_evt_valid_1),
      .lrx_csr_evt_0         (lrx_csr_evt_0),
      .lrx_csr_evt_1         (lrx_csr_evt_1),
      .fecd_csr_evt_valid_0  (fecd_csr_evt_valid_0),
      .fecd_csr_evt_valid_1  (fecd_csr_evt_valid_1),
      .fecd_csr_evt_0        (fecd_csr_evt_0),
      .fecd_csr_evt_1        (fecd_csr_evt_1),
      .ohm_csr_status_0      (ohm_csr_status_0),
      .ohm_csr_status_1      (ohm_csr_status_1),
      .ohm_csr_evt_valid_0   (ohm_csr_evt_valid_0),
      .ohm_csr_evt_valid_1   (ohm_csr_evt_valid_1),
      .ohm_csr_evt_0         (ohm_csr_evt_0),
      .ohm_csr_evt_1         (ohm_csr_evt_1),
      .ltx_csr_evt_valid_0   (ltx_csr_evt_valid_0),
      .ltx_csr_evt_valid_1   (ltx_csr_evt_valid_1),
      .ltx_csr_evt_0         (ltx_csr_evt_0),
      .ltx_csr_evt_1         (ltx_csr_evt_1),
      .gmx_csr_status        (gmx_csr_status),
      .gdm_csr_status_0      (gdm_csr_status_0),
      .gdm_csr_status_1      (gdm_csr_status_1),
      .gdm_csr_evt_valid_0   (gdm_csr_evt_valid_0),
      .gdm_csr_evt_valid_1   (gdm_csr_evt_valid_1),
      .gdm_csr_evt_0         (gdm_csr_evt_0),
      .gdm_csr_evt_1         (gdm_csr_evt_1),
      .tbuf_ing_csr_evt_valid(tbuf_ing_csr_evt_valid),
      .tbuf_ing_csr_evt      (tbuf_ing_csr_evt),
      .tbuf_egr_csr_evt_valid(tbuf_egr_csr_evt_valid),
      .tbuf_egr_csr_evt      (tbuf_egr_csr_evt),
      .pace_csr_evt_valid    (pace_csr_evt_valid),
      .pace_csr_evt          (pace_csr_evt),
      .snc_csr_ctx_sf        (snc_ctx_sf),
      .snc_csr_evt_valid     (snc_csr_evt_valid),
      .snc_csr_evt           (snc_csr_evt),
      .snc_csr_rd_valid      (snc_csr_rd_valid),
      .snc_csr_rd_data       (snc_csr_rd_data),
      .csr_looh_req_valid    (csr_looh_req_valid),
      .csr_looh_req          (csr_looh_req),
      .looh_csr_rsp_valid    (looh_csr_rsp_valid),
      .looh_csr_rsp_rdata    (looh_csr_rsp_rdata),
      .looh_csr_defect_change(looh_csr_defect_change),
      .looh_csr_overflow     (looh_csr_overflow),
      .amp_csr_carrier       (amp_csr_carrier),
      .amp_csr_jc            (amp_csr_jc),
      .amp_csr_status        (amp_csr_status),
      .amp_csr_evt           (amp_csr_evt)
  );

  // PORT 0
  am_lrx u_lrx0 (
      .clk(clk),
      .rst_n(rst_core_n),
      .gbx_lrx_data(rx0_data),
      .gbx_lrx_valid(rx0_valid),
      .csr_lrx_cfg(csr_lrx_cfg_0),
      .lrx_fecd_valid(lrx_fecd_valid_0),
      .lrx_fecd_beat(lrx_fecd_beat_0),
      .lrx_csr_status(lrx_csr_status_0),
      .lrx_csr_evt_valid(lrx_csr_evt_valid_0),
      .lrx_csr_evt(lrx_csr_evt_0)
  );

  am_fecd u_fecd0 (
      .clk(clk),
      .rst_n(rst_core_n),
      .lrx_fecd_valid(lrx_fecd_valid_0),
      .lrx_fecd_beat(lrx_fecd_beat_0),
      .csr_fecd_cfg(csr_fecd_cfg_0),
      .fecd_ohm_valid(fecd_ohm_valid_0),
      .fecd_ohm_beat(fecd_ohm_beat_0),
      .fecd_csr_evt_valid(fecd_csr_evt_valid_0),
      .fecd_csr_evt(fecd_csr_evt_0)
  );

  am_ohm #(
      .PORT(1'b0)
  ) u_ohm0 (
      .clk(clk),
      .rst_n(rst_core_n),
      .fecd_ohm_valid(fecd_ohm_valid_0),
      .fecd_ohm_beat(fecd_ohm_beat_0),
      .lrx_ohm_status(lrx_csr_status_0),
      .csr_ohm_cfg(csr_ohm_cfg_0),
      .csr_ohm_tti_valid(csr_tti_valid),
      .csr_ohm_tti(csr_tti),
      .ohm_gdm_valid(ohm_gdm_valid_0),
      .ohm_gdm_word(ohm_gdm_word_0),
      .ohm_port_sf(ohm_port_sf_0),
      .ohm_ltx_back_valid(ohm_ltx_back_valid_0),
      .ohm_ltx_back(ohm_ltx_back_0),
      .ohm_csr_status(ohm_csr_status_0),
      .ohm_csr_evt_valid(ohm_csr_evt_valid_0),
      .ohm_csr_evt(ohm_csr_evt_0)
  );

  am_gdm #(
      .PORT(1'b0)
  ) u_gdm0 (
      .clk(clk),
      .rst_n(rst_core_n),
      .ohm_gdm_valid(ohm_gdm_valid_0),
      .ohm_gdm_word(ohm_gdm_word_0),
      .ohm_gdm_sf(ohm_port_sf_0),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_gdm_bank(gmx_tx_bank),
      .gdm_tbuf_valid(gdm_tbuf_valid[0]),
      .gdm_tbuf_word(gdm_tbuf_word[0]),
      .gdm_pace_cm_valid(gdm_pace_cm_valid[0]),
      .gdm_pace_cm(gdm_pace_cm[0]),
      .gdm_ctx_sf(gdm_ctx_sf_0),
      .gdm_csr_status(gdm_csr_status_0),
      .gdm_csr_evt_valid(gdm_csr_evt_valid_0),
      .gdm_csr_evt(gdm_csr_evt_0)
  );

  am_ltx #(
      .PORT(1'b0)
  ) u_ltx0 (
      .clk(clk),
      .rst_n(rst_core_n),
      .gmx_ltx_valid(gmx_ltx_valid),
      .gmx_ltx_word(gmx_ltx_word),
      .ltx_gmx_pull(ltx_gmx_pull[0]),
      .ltx_gmx_sync(ltx_gmx_sync[0]),
      .ohm_ltx_back_valid(ohm_ltx_back_valid_0),
      .ohm_ltx_back(ohm_ltx_back_0),
      .csr_ltx_cfg(csr_ltx_cfg_0),
      .csr_ltx_tti_valid(csr_tti_valid),
      .csr_ltx_tti(csr_tti),
      .ltx_gbx_data(tx0_data),
      .ltx_gbx_valid(tx0_valid),
      .gbx_ltx_ready(tx0_ready),
      .ltx_csr_evt_valid(ltx_csr_evt_valid_0),
      .ltx_csr_evt(ltx_csr_evt_0)
  );

  // PORT 1
  am_lrx u_lrx1 (
      .clk(clk),
      .rst_n(rst_core_n),
      .gbx_lrx_data(rx1_data),
      .gbx_lrx_valid(rx1_valid),
      .csr_lrx_cfg(csr_lrx_cfg_1),
      .lrx_fecd_valid(lrx_fecd_valid_1),
      .lrx_fecd_beat(lrx_fecd_beat_1),
      .lrx_csr_status(lrx_csr_status_1),
      .lrx_csr_evt_valid(lrx_csr_evt_valid_1),
      .lrx_csr_evt(lrx_csr_evt_1)
  );

  am_fecd u_fecd1 (
      .clk(clk),
      .rst_n(rst_core_n),
      .lrx_fecd_valid(lrx_fecd_valid_1),
      .lrx_fecd_beat(lrx_fecd_beat_1),
      .csr_fecd_cfg(csr_fecd_cfg_1),
      .fecd_ohm_valid(fecd_ohm_valid_1),
      .fecd_ohm_beat(fecd_ohm_beat_1),
      .fecd_csr_evt_valid(fecd_csr_evt_valid_1),
      .fecd_csr_evt(fecd_csr_evt_1)
  );

  am_ohm #(
      .PORT(1'b1)
  ) u_ohm1 (
      .clk(clk),
      .rst_n(rst_core_n),
      .fecd_ohm_valid(fecd_ohm_valid_1),
      .fecd_ohm_beat(fecd_ohm_beat_1),
      .lrx_ohm_status(lrx_csr_status_1),
      .csr_ohm_cfg(csr_ohm_cfg_1),
      .csr_ohm_tti_valid(csr_tti_valid),
      .csr_ohm_tti(csr_tti),
      .ohm_gdm_valid(ohm_gdm_valid_1),
      .ohm_gdm_word(ohm_gdm_word_1),
      .ohm_port_sf(ohm_port_sf_1),
      .ohm_ltx_back_valid(ohm_ltx_back_valid_1),
      .ohm_ltx_back(ohm_ltx_back_1),
      .ohm_csr_status(ohm_csr_status_1),
      .ohm_csr_evt_valid(ohm_csr_evt_valid_1),
      .ohm_csr_evt(ohm_csr_evt_1)
  );

  am_gdm #(
      .PORT(1'b1)
  ) u_gdm1 (
      .clk(clk),
      .rst_n(rst_core_n),
      .ohm_gdm_valid(ohm_gdm_valid_1),
      .ohm_gdm_word(ohm_gdm_word_1),
      .ohm_gdm_sf(ohm_port_sf_1),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_gdm_bank(gmx_tx_bank),
      .gdm_tbuf_valid(gdm_tbuf_valid[1]),
      .gdm_tbuf_word(gdm_tbuf_word[1]),
      .gdm_pace_cm_valid(gdm_pace_cm_valid[1]),
      .gdm_pace_cm(gdm_pace_cm[1]),
      .gdm_ctx_sf(gdm_ctx_sf_1),
      .gdm_csr_status(gdm_csr_status_1),
      .gdm_csr_evt_valid(gdm_csr_evt_valid_1),
      .gdm_csr_evt(gdm_csr_evt_1)
  );

  am_ltx #(
      .PORT(1'b1)
  ) u_ltx1 (
      .clk(clk),
      .rst_n(rst_core_n),
      .gmx_ltx_valid(gmx_ltx_valid),
      .gmx_ltx_word(gmx_ltx_word),
      .ltx_gmx_pull(ltx_gmx_pull[1]),
      .ltx_gmx_sync(ltx_gmx_sync[1]),
      .ohm_ltx_back_valid(ohm_ltx_back_valid_1),
      .ohm_ltx_back(ohm_ltx_back_1),
      .csr_ltx_cfg(csr_ltx_cfg_1),
      .csr_ltx_tti_valid(csr_tti_valid),
      .csr_ltx_tti(csr_tti),
      .ltx_gbx_data(tx1_data),
      .ltx_gbx_valid(tx1_valid),
      .gbx_ltx_ready(tx1_ready),
      .ltx_csr_evt_valid(ltx_csr_evt_valid_1),
      .ltx_csr_evt(ltx_csr_evt_1)
  );

  // MAPPER
  am_gmx u_gmx (
      .clk(clk),
      .rst_n(rst_core_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .csr_gmx_switch_req(csr_gmx_switch_req),
      .csr_gmx_cfg(csr_gmx_cfg),
      .gmx_csr_status(gmx_csr_status),
      .gmx_tx_bank(gmx_tx_bank),
      .gmx_tx_switch(gmx_tx_switch),
      .gmx_tbuf_rd_valid(gmx_tbuf_rd_valid),
      .gmx_tbuf_rd_ctx(gmx_tbuf_rd_ctx),
      .gmx_amp_rd_carrier(gmx_amp_rd_carrier),
      .tbuf_gmx_rd_valid(looh_gmx_rd_valid),
      .tbuf_gmx_rd_word(looh_gmx_rd_word),
      .tbuf_gmx_fill(tbuf_gmx_fill),
      .amp_gmx_carrier(amp_carrier),
      .gmx_amp_idle(gmx_amp_idle),
      .ltx_gmx_pull(ltx_gmx_pull),
      .ltx_gmx_sync(ltx_gmx_sync),
      .gmx_ltx_valid(gmx_ltx_valid),
      .gmx_ltx_word(gmx_ltx_word)
  );

  // INGRESS BUFFER
  // A sub-tributary's words are taken and dropped here until its carrier carries it
  logic ing_drop;

  assign ing_drop = ctx_valid(ing_tdest) && amp_ing_drop[gmx_tx_bank][ctx_index(ing_tdest)];
  assign ing_tbuf_wr_valid = {1'b0, ing_tvalid && !ing_drop};
  assign ing_tbuf_wr_word[0] = '{ctx: ing_tdest, sof: ing_tuser, data: ing_tdata};
  assign ing_tbuf_wr_word[1] = '0;
  assign ing_tready = tbuf_ing_wr_ready[0];

  am_tbuf #(
      .EGRESS(1'b0)
  ) u_tbuf_ing (
      .clk(clk),
      .rst_n(rst_core_n),
      .src_tbuf_wr_valid(ing_tbuf_wr_valid),
      .src_tbuf_wr_word(ing_tbuf_wr_word),
      .tbuf_src_wr_ready(tbuf_ing_wr_ready),
      .dst_tbuf_rd_valid(amp_tbuf_rd_valid),
      .dst_tbuf_rd_ctx(amp_tbuf_rd_ctx),
      .tbuf_dst_rd_refused(),
      .tbuf_dst_rd_valid(tbuf_amp_rd_valid),
      .tbuf_dst_rd_word(tbuf_amp_rd_word),
      .tbuf_dst_fill(tbuf_gmx_fill),
      .tbuf_dst_moved(),
      .tbuf_dst_restart(tbuf_looh_tx_restart),
      .tbuf_dst_bank(),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_tbuf_bank(gmx_tx_bank),
      .gmx_tbuf_switch(gmx_tx_switch),
      .sel_tbuf_port('0),
      .flush_tbuf_valid(1'b0),
      .flush_tbuf_ctx('0),
      .tbuf_csr_evt_valid(tbuf_ing_csr_evt_valid),
      .tbuf_csr_evt(tbuf_ing_csr_evt)
  );

  // AMP MUX AND DEMUX
  // Carrier words leave each demapper for the demux, and the other words wait as long as the
  // demux takes, so the demux output and the delayed words never meet in one cycle.
  logic [PORTS-1:0][AMP_DMX_LATENCY-1:0] direct_valid_q;
  am_ctx_word_t [PORTS-1:0][AMP_DMX_LATENCY-1:0] direct_word_q;
  logic [PORTS-1:0][MF_W-1:0] gdm_mf_q;
  am_gdm_status_t [PORTS-1:0] gdm_status;
  logic [PORTS-1:0][CONTEXTS-1:0] gdm_ctx_sf;

  assign gdm_status = {gdm_csr_status_1, gdm_csr_status_0};
  assign gdm_ctx_sf = {gdm_ctx_sf_1, gdm_ctx_sf_0};
  assign copy_ctx_sf = gdm_ctx_sf | amp_ctx_sf;

  for (genvar p = 0; p < PORTS; p++) begin : g_amp_port
    logic carrier_word;

    assign carrier_word = ctx_valid(gdm_tbuf_word[p].ctx)
        && amp_carrier[gdm_status[p].bank][ctx_index(gdm_tbuf_word[p].ctx)];
    assign gdm_amp_valid[p] = gdm_tbuf_valid[p] && carrier_word;
    assign gdm_amp_word[p] = gdm_tbuf_word[p];
    assign gdm_amp_bank[p] = gdm_status[p].bank;
    assign gdm_amp_sf[p] = gdm_ctx_sf[p];
    assign gdm_amp_mf_tick[p] = (gdm_status[p].mf_index == '0) && (gdm_mf_q[p] != '0);

    always_ff @(posedge clk or negedge rst_core_n) begin
      if (!rst_core_n) begin
        direct_valid_q[p] <= '0;
        gdm_mf_q[p] <= '0;
      end else begin
        direct_valid_q[p] <= {
          direct_valid_q[p][AMP_DMX_LATENCY-2:0], gdm_tbuf_valid[p] && !carrier_word
        };
        gdm_mf_q[p] <= gdm_status[p].mf_index;
      end
    end

    always_ff @(posedge clk) begin
      direct_word_q[p][0] <= gdm_tbuf_word[p];
      for (int unsigned k = 1; k < AMP_DMX_LATENCY; k++) begin
        direct_word_q[p][k] <= direct_word_q[p][k-1];
      end
    end

    assign egr_wr_valid[p] = direct_valid_q[p][AMP_DMX_LATENCY-1] || amp_egr_valid[p];
    assign egr_wr_word[p] = amp_egr_valid[p] ? amp_egr_word[p]
        : direct_word_q[p][AMP_DMX_LATENCY-1];
    assign pace_cm_valid[p] = gdm_pace_cm_valid[p] || amp_pace_cm_valid[p];
    assign pace_cm[p] = amp_pace_cm_valid[p] ? amp_pace_cm[p] : gdm_pace_cm[p];
  end

  assign gmx_amp_rd.carrier = gmx_amp_rd_carrier;
  assign gmx_amp_rd.ctx = gmx_tbuf_rd_ctx;

  am_amp u_amp (
      .clk(clk),
      .rst_n(rst_core_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_tx_bank(gmx_tx_bank),
      .amp_carrier(amp_carrier),
      .amp_ing_drop(amp_ing_drop),
      .gmx_amp_rd_valid(gmx_tbuf_rd_valid),
      .gmx_amp_rd(gmx_amp_rd),
      .gmx_amp_idle(gmx_amp_idle),
      .amp_gmx_rd_valid(tbuf_gmx_rd_valid),
      .amp_gmx_rd_word(tbuf_gmx_rd_word),
      .amp_tbuf_rd_valid(amp_tbuf_rd_valid),
      .amp_tbuf_rd_ctx(amp_tbuf_rd_ctx),
      .tbuf_amp_rd_valid(tbuf_amp_rd_valid),
      .tbuf_amp_rd_word(tbuf_amp_rd_word),
      .tbuf_amp_fill(tbuf_gmx_fill),
      .amp_looh_tap_valid(amp_looh_tap_valid),
      .amp_looh_tap_word(amp_looh_tap_word),
      .amp_looh_tap_carrier(),
      .looh_amp_tap_valid(looh_amp_tap_valid),
      .looh_amp_tap_data(looh_amp_tap_data),
      .gdm_amp_valid(gdm_amp_valid),
      .gdm_amp_word(gdm_amp_word),
      .gdm_amp_bank(gdm_amp_bank),
      .gdm_amp_sf(gdm_amp_sf),
      .gdm_amp_mf_tick(gdm_amp_mf_tick),
      .gdm_amp_cm_busy(gdm_pace_cm_valid),
      .amp_egr_valid(amp_egr_valid),
      .amp_egr_word(amp_egr_word),
      .amp_pace_cm_valid(amp_pace_cm_valid),
      .amp_pace_cm(amp_pace_cm),
      .amp_ctx_sf(amp_ctx_sf),
      .amp_csr_carrier(amp_csr_carrier),
      .amp_csr_jc(amp_csr_jc),
      .amp_csr_status(amp_csr_status),
      .amp_csr_evt(amp_csr_evt)
  );

  // EGRESS BUFFER
  am_tbuf #(
      .EGRESS(1'b1)
  ) u_tbuf_egr (
      .clk(clk),
      .rst_n(rst_core_n),
      .src_tbuf_wr_valid(egr_wr_valid),
      .src_tbuf_wr_word(egr_wr_word),
      .tbuf_src_wr_ready(),
      .dst_tbuf_rd_valid(pace_tbuf_rd_valid),
      .dst_tbuf_rd_ctx(pace_tbuf_rd_ctx),
      .tbuf_dst_rd_refused(tbuf_pace_rd_refused),
      .tbuf_dst_rd_valid(tbuf_pace_rd_valid),
      .tbuf_dst_rd_word(tbuf_pace_rd_word),
      .tbuf_dst_fill(tbuf_pace_fill),
      .tbuf_dst_moved(tbuf_pace_moved),
      .tbuf_dst_restart(tbuf_looh_egr_restart),
      .tbuf_dst_bank(tbuf_pace_bank),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_tbuf_bank(gmx_tx_bank),
      .gmx_tbuf_switch(gmx_tx_switch),
      .sel_tbuf_port(snc_sel_port),
      .flush_tbuf_valid(1'b0),
      .flush_tbuf_ctx('0),
      .tbuf_csr_evt_valid(tbuf_egr_csr_evt_valid),
      .tbuf_csr_evt(tbuf_egr_csr_evt)
  );

  // PROTECTION SELECTORS
  assign gmx_snc_tick = gmx_ltx_valid && gmx_ltx_word.index == '0;

  am_snc u_snc (
      .clk              (clk),
      .rst_n            (rst_core_n),
      .ohm_snc_port_sf  ({ohm_port_sf_1, ohm_port_sf_0}),
      .gdm_snc_ctx_sf   (copy_ctx_sf),
      .looh_snc_sf      (looh_snc_sf),
      .gmx_snc_tick     (gmx_snc_tick),
      .csr_snc_wr_valid (csr_snc_wr_valid),
      .csr_snc_wr       (csr_snc_wr),
      .snc_csr_wr_ready (snc_csr_wr_ready),
      .csr_snc_rd_valid (csr_snc_rd_valid),
      .csr_snc_rd_addr  (csr_snc_rd_addr),
      .snc_csr_rd_valid (snc_csr_rd_valid),
      .snc_csr_rd_data  (snc_csr_rd_data),
      .snc_sel_port     (snc_sel_port),
      .snc_ctx_sf       (snc_ctx_sf),
      .snc_csr_evt_valid(snc_csr_evt_valid),
      .snc_csr_evt      (snc_csr_evt)
  );

  // EGRESS PACER
  am_pace u_pace (
      .clk(clk),
      .rst_n(rst_core_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr(csr_tbl_wr),
      .gmx_pace_bank(gmx_tx_bank),
      .gdm_pace_cm_valid(pace_cm_valid),
      .gdm_pace_cm(pace_cm),
      .sel_pace_port(snc_sel_port),
      .sf_pace_ctx(snc_ctx_sf),
      .amp_pace_carrier(amp_carrier),
      .tbuf_pace_fill(tbuf_pace_fill),
      .tbuf_pace_moved(tbuf_pace_moved),
      .tbuf_pace_bank(tbuf_pace_bank),
      .pace_tbuf_rd_valid(pace_tbuf_rd_valid),
      .pace_tbuf_rd_ctx(pace_tbuf_rd_ctx),
      .tbuf_pace_rd_refused(tbuf_pace_rd_refused),
      .tbuf_pace_rd_valid(tbuf_pace_rd_valid),
      .tbuf_pace_rd_word(tbuf_pace_rd_word),
      .egr_tdata(pace_looh_tdata),
      .egr_tvalid(pace_looh_tvalid),
      .egr_tdest(pace_looh_tdest),
      .egr_tuser(pace_looh_tuser),
      .egr_tready(looh_pace_tready),
      .pace_csr_evt_valid(pace_csr_evt_valid),
      .pace_csr_evt(pace_csr_evt)
  );

  // LO OVERHEAD ENGINE
  // The taps sit on the streams between units: ingress buffer to mapper, demapper to egress
  // buffer on each port, and pacer to the egress port.
  am_looh u_looh (
      .clk                   (clk),
      .rst_n                 (rst_core_n),
      .tbuf_looh_valid       (tbuf_gmx_rd_valid),
      .tbuf_looh_word        (tbuf_gmx_rd_word),
      .tbuf_looh_tx_restart  (tbuf_looh_tx_restart),
      .tbuf_looh_egr_restart (tbuf_looh_egr_restart),
      .looh_gmx_valid        (looh_gmx_rd_valid),
      .looh_gmx_word         (looh_gmx_rd_word),
      .gdm_looh_valid        (gdm_tbuf_valid),
      .gdm_looh_word         (gdm_tbuf_word),
      .gdm_looh_ctx_sf       (copy_ctx_sf),
      .amp_looh_tap_valid    (amp_looh_tap_valid),
      .amp_looh_tap_word     (amp_looh_tap_word),
      .looh_amp_tap_valid    (looh_amp_tap_valid),
      .looh_amp_tap_data     (looh_amp_tap_data),
      .amp_looh_rx_valid     (amp_egr_valid),
      .amp_looh_rx_word      (amp_egr_word),
      .amp_looh_rx_sf        (copy_ctx_sf),
      .pace_looh_tdata       (pace_looh_tdata),
      .pace_looh_tvalid      (pace_looh_tvalid),
      .looh_pace_tready      (looh_pace_tready),
      .pace_looh_tdest       (pace_looh_tdest),
      .pace_looh_tuser       (pace_looh_tuser),
      .egr_tdata             (egr_tdata),
      .egr_tvalid            (egr_tvalid),
      .egr_tready            (egr_tready),
      .egr_tdest             (egr_tdest),
      .egr_tuser             (egr_tuser),
      .snc_looh_sel_port     (snc_sel_port),
      .looh_snc_sf           (looh_snc_sf),
      .pm_tick               (pm_tick),
      .csr_looh_req_valid    (csr_looh_req_valid),
      .csr_looh_req          (csr_looh_req),
      .looh_csr_rsp_valid    (looh_csr_rsp_valid),
      .looh_csr_rsp_rdata    (looh_csr_rsp_rdata),
      .looh_csr_defect_change(looh_csr_defect_change),
      .looh_csr_overflow     (looh_csr_overflow)
  );

endmodule
