// AMP second stage: the transmit mux and one receive demux per port.
module am_amp
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TABLES
    input  logic                           csr_tbl_wr_valid,
    input  am_tbl_wr_t                     csr_tbl_wr,
    input  logic                           gmx_tx_bank,
    output logic       [1:0][CONTEXTS-1:0] amp_carrier,
    output logic       [1:0][CONTEXTS-1:0] amp_ing_drop,      // by ODU4 bank

    // MAPPER READS
    input  logic                        gmx_amp_rd_valid,
    input  am_amp_rd_t                  gmx_amp_rd,
    input  logic         [CONTEXTS-1:0] gmx_amp_idle,
    output logic                        amp_gmx_rd_valid,
    output am_ctx_word_t                amp_gmx_rd_word,

    // INGRESS BUFFER
    output logic                                    amp_tbuf_rd_valid,
    output logic         [   CTX_W-1:0]             amp_tbuf_rd_ctx,
    input  logic                                    tbuf_amp_rd_valid,
    input  am_ctx_word_t                            tbuf_amp_rd_word,
    input  logic         [CONTEXTS-1:0][FILL_W-1:0] tbuf_amp_fill,

    // TRANSMIT INNER TAP
    output logic                         amp_looh_tap_valid,
    output am_ctx_word_t                 amp_looh_tap_word,
    output logic         [    CTX_W-1:0] amp_looh_tap_carrier,
    input  logic                         looh_amp_tap_valid,
    input  logic         [WORD_BITS-1:0] looh_amp_tap_data,

    // RECEIVE PORTS
    input  logic         [PORTS-1:0]               gdm_amp_valid,
    input  am_ctx_word_t [PORTS-1:0]               gdm_amp_word,
    input  logic         [PORTS-1:0]               gdm_amp_bank,
    input  logic         [PORTS-1:0][CONTEXTS-1:0] gdm_amp_sf,
    input  logic         [PORTS-1:0]               gdm_amp_mf_tick,
    input  logic         [PORTS-1:0]               gdm_amp_cm_busy,
    output logic         [PORTS-1:0]               amp_egr_valid,
    output am_ctx_word_t [PORTS-1:0]               amp_egr_word,
    output logic         [PORTS-1:0]               amp_pace_cm_valid,
    output am_cm_evt_t   [PORTS-1:0]               amp_pace_cm,
    output logic         [PORTS-1:0][CONTEXTS-1:0] amp_ctx_sf,

    // STATUS AND EVENTS
    output am_amp_car_status_t [CONTEXTS-1:0]      amp_csr_carrier,
    output logic               [CONTEXTS-1:0][5:0] amp_csr_jc,
    output am_amp_status_t                         amp_csr_status,
    output logic                                   amp_csr_evt
);

  // TABLE COPY
  am_amp_ctx_t [1:0][CONTEXTS-1:0] tbl_ctx;
  logic [CONTEXTS-1:0] ctx_has_entry;
  logic [CONTEXTS-1:0][AMP_CAR_W-1:0] ctx_entry;
  logic [AMP_CARRIERS-1:0][CTX_W-1:0] entry_ctx;
  logic [AMP_CARRIERS-1:0] entry_used;
  logic alloc_valid;
  logic [AMP_CAR_W-1:0] alloc_entry;
  logic full_rise;
  logic [AMP_CARRIERS-1:0] mux_bank;
  logic [1:0][CONTEXTS-1:0] leave;

  am_amp_tbl u_tbl (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_tbl_wr_valid(csr_tbl_wr_valid),
      .csr_tbl_wr      (csr_tbl_wr),
      .car_bank        (mux_bank),
      .tbl_ctx         (tbl_ctx),
      .tbl_carrier     (amp_carrier),
      .ctx_has_entry   (ctx_has_entry),
      .ctx_entry       (ctx_entry),
      .entry_ctx       (entry_ctx),
      .entry_used      (entry_used),
      .alloc_valid     (alloc_valid),
      .alloc_entry     (alloc_entry),
      .tbl_status      (amp_csr_status),
      .tbl_full_rise   (full_rise),
      .tbl_drop        (amp_ing_drop),
      .tbl_leave       (leave)
  );

  // TRANSMIT MUX
  logic [AMP_CARRIERS-1:0] mux_announce;
  logic [CONTEXTS-1:0][1:0] mux_jc;
  logic mux_empty;

  am_amp_mux u_mux (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tbl_ctx             (tbl_ctx),
      .tbl_leave           (leave),
      .ctx_entry           (ctx_entry),
      .entry_ctx           (entry_ctx),
      .entry_used          (entry_used),
      .alloc_valid         (alloc_valid),
      .alloc_entry         (alloc_entry),
      .gmx_tx_bank         (gmx_tx_bank),
      .gmx_amp_rd_valid    (gmx_amp_rd_valid),
      .gmx_amp_rd          (gmx_amp_rd),
      .gmx_amp_idle        (gmx_amp_idle),
      .amp_gmx_rd_valid    (amp_gmx_rd_valid),
      .amp_gmx_rd_word     (amp_gmx_rd_word),
      .amp_tbuf_rd_valid   (amp_tbuf_rd_valid),
      .amp_tbuf_rd_ctx     (amp_tbuf_rd_ctx),
      .tbuf_amp_rd_valid   (tbuf_amp_rd_valid),
      .tbuf_amp_rd_word    (tbuf_amp_rd_word),
      .tbuf_amp_fill       (tbuf_amp_fill),
      .amp_looh_tap_valid  (amp_looh_tap_valid),
      .amp_looh_tap_word   (amp_looh_tap_word),
      .amp_looh_tap_carrier(amp_looh_tap_carrier),
      .looh_amp_tap_valid  (looh_amp_tap_valid),
      .looh_amp_tap_data   (looh_amp_tap_data),
      .mux_bank            (mux_bank),
      .mux_announce        (mux_announce),
      .mux_jc              (mux_jc),
      .mux_empty           (mux_empty)
  );

  // RECEIVE DEMUX PER PORT
  am_amp_rx_status_t [PORTS-1:0][AMP_CARRIERS-1:0] dmx_status;
  logic [PORTS-1:0][CONTEXTS-1:0][1:0] dmx_jc;
  logic [PORTS-1:0] dmx_evt;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    am_amp_dmx u_dmx (
        .clk            (clk),
        .rst_n          (rst_n),
        .tbl_ctx        (tbl_ctx),
        .tbl_leave      (leave),
        .ctx_entry      (ctx_entry),
        .entry_ctx      (entry_ctx),
        .entry_used     (entry_used),
        .alloc_valid    (alloc_valid),
        .alloc_entry    (alloc_entry),
        .gdm_amp_valid  (gdm_amp_valid[p]),
        .gdm_amp_word   (gdm_amp_word[p]),
        .gdm_amp_bank   (gdm_amp_bank[p]),
        .gdm_amp_sf     (gdm_amp_sf[p]),
        .gdm_amp_mf_tick(gdm_amp_mf_tick[p]),
        .gdm_amp_cm_busy(gdm_amp_cm_busy[p]),
        .dmx_valid      (amp_egr_valid[p]),
        .dmx_word       (amp_egr_word[p]),
        .dmx_cm_valid   (amp_pace_cm_valid[p]),
        .dmx_cm         (amp_pace_cm[p]),
        .dmx_ctx_sf     (amp_ctx_sf[p]),
        .dmx_status     (dmx_status[p]),
        .dmx_jc         (dmx_jc[p]),
        .dmx_evt        (dmx_evt[p])
    );
  end

  // STATUS BY CONTEXT
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_status
    logic [AMP_CAR_W-1:0] entry;

    assign entry = ctx_entry[c];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        amp_csr_carrier[c] <= '0;
        amp_csr_jc[c] <= '0;
      end else begin
        amp_csr_carrier[c] <= '0;
        if (ctx_has_entry[c]) begin
          amp_csr_carrier[c].carrier <= 1'b1;
          amp_csr_carrier[c].tx_bank <= mux_bank[entry];
          amp_csr_carrier[c].tx_announce <= mux_announce[entry];
          amp_csr_carrier[c].rx[0] <= dmx_status[0][entry];
          amp_csr_carrier[c].rx[1] <= dmx_status[1][entry];
        end
        amp_csr_jc[c] <= {dmx_jc[1][c], dmx_jc[0][c], mux_jc[c]};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      amp_csr_evt <= 1'b0;
    end else begin
      amp_csr_evt <= full_rise || mux_empty || (|dmx_evt);
    end
  end

endmodule
