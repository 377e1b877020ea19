// Receive overhead monitor of one line port.
module am_ohm
  import am_pkg::*;
#(
    parameter bit PORT = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic           fecd_ohm_valid,
    input am_beat_t       fecd_ohm_beat,
    input am_lrx_status_t lrx_ohm_status,

    input am_ohm_cfg_t csr_ohm_cfg,
    input logic        csr_ohm_tti_valid,
    input am_tti_wr_t  csr_ohm_tti,

    output logic         ohm_gdm_valid,
    output am_odu_word_t ohm_gdm_word,
    output logic         ohm_port_sf,

    output logic     ohm_ltx_back_valid,
    output am_back_t ohm_ltx_back,

    output am_ohm_status_t ohm_csr_status,
    output logic           ohm_csr_evt_valid,
    output am_ohm_evt_t    ohm_csr_evt
);

  localparam int unsigned MONITORS = LEVELS + 1;  // SM, PM, TCM1-6
  localparam int unsigned MON_SM = 0;
  localparam int unsigned OH_LANE_BYTES = LANE_BITS / 8;
  localparam logic [WORD_W-1:0] ROW1_WORD = ODU_ROW_WORD[0];
  localparam logic [WORD_W-1:0] ROW2_WORD = ODU_ROW_WORD[1];
  localparam logic [WORD_W-1:0] ROW3_WORD = ODU_ROW_WORD[2];
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);

  // Overhead bytes left out of BIP-8 and cleared after termination
  localparam logic [LANE_BITS-1:0] ROW_OH_MASK = {{(OH_LANE_BYTES - 1) {8'hFF}}, 8'h00};
  localparam logic [WORD_BITS-1:0] ROW1_BIP_MASK = ~{ROW_OH_MASK, {(3 * LANE_BITS) {1'b0}}};
  localparam logic [WORD_BITS-1:0] ROW2_BIP_MASK = ~{{(2 * LANE_BITS) {1'b0}}, ROW_OH_MASK,
                                                      {LANE_BITS{1'b0}}};
  localparam logic [WORD_BITS-1:0] ODU_AIS_ROW1 = ROW1_BIP_MASK;

  // CONFIGURATION
  logic [  LEVELS-1:0] level_sink;
  logic [MONITORS-1:0] monitor_sink;
  logic [MONITORS-1:0] monitor_tim_enable;

  always_comb begin
    for (int unsigned l = 0; l < LEVELS; l++) begin
      level_sink[l] = csr_ohm_cfg.mode[l] == MODE_SINK || csr_ohm_cfg.mode[l] == MODE_BOTH;
      monitor_tim_enable[l+1] = csr_ohm_cfg.tim_enable[l];
    end
    monitor_tim_enable[MON_SM] = csr_ohm_cfg.tim_enable[LEVELS];
  end

  assign monitor_sink = {level_sink, 1'b1};

  // FEC STRIP
  logic strip_valid_s1;
  logic [WORD_W-1:0] strip_index_s1;
  logic [WORD_BITS-1:0] strip_data_s1;
  logic strip_lost_s1;
  logic strip_unsafe_s1;
  logic strip_miss_s1;
  logic strip_fec_fail_s1;
  logic line_fail;

  am_ohm_strip u_strip (
      .clk                  (clk),
      .rst_n                (rst_n),
      .fecd_ohm_valid       (fecd_ohm_valid),
      .fecd_ohm_beat        (fecd_ohm_beat),
      .lrx_ohm_los          (lrx_ohm_status.los),
      .strip_ohm_valid_s1   (strip_valid_s1),
      .strip_ohm_index_s1   (strip_index_s1),
      .strip_ohm_data_s1    (strip_data_s1),
      .strip_ohm_lost_s1    (strip_lost_s1),
      .strip_ohm_unsafe_s1  (strip_unsafe_s1),
      .strip_ohm_miss_s1    (strip_miss_s1),
      .strip_ohm_fec_fail_s1(strip_fec_fail_s1),
      .strip_ohm_line_fail  (line_fail)
  );

  // ROW START WORDS
  logic word_row1;
  logic word_row2;
  logic word_row3;
  logic word_row4;
  logic word_last;
  logic [LANE_BITS-1:0] lane0_s1;
  logic [LANE_BITS-1:0] lane2_s1;

  assign word_row1 = strip_valid_s1 && strip_index_s1 == ROW1_WORD;
  assign word_row2 = strip_valid_s1 && strip_index_s1 == ROW2_WORD;
  assign word_row3 = strip_valid_s1 && strip_index_s1 == ROW3_WORD;
  assign word_row4 = strip_valid_s1 && strip_index_s1 == ROW4_WORD;
  assign word_last = strip_valid_s1 && strip_index_s1 == LAST_WORD;
  assign lane0_s1  = word_lane(strip_data_s1, 0);
  assign lane2_s1  = word_lane(strip_data_s1, 2);

  // OVERHEAD CAPTURE
  // Rows 2 to 4 hold PM in byte 0 and TCMi in byte i of the overhead lane.
  logic [7:0] mfas_q;
  logic [MONITORS-1:0][7:0] tti_byte_q;
  logic [MONITORS-1:0][7:0] bip_byte_q;
  logic [MONITORS-1:0][7:0] status_byte_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mfas_q        <= '0;
      tti_byte_q    <= '0;
      bip_byte_q    <= '0;
      status_byte_q <= '0;
    end else begin
      if (word_row1) begin
        mfas_q                <= lane0_s1[LANE_BITS-1-8*OH_MFAS-:8];
        tti_byte_q[MON_SM]    <= lane0_s1[LANE_BITS-1-8*OH_SM_TTI-:8];
        bip_byte_q[MON_SM]    <= lane0_s1[LANE_BITS-1-8*OH_SM_BIP-:8];
        status_byte_q[MON_SM] <= lane0_s1[LANE_BITS-1-8*OH_SM_STAT-:8];
      end
      for (int unsigned l = 0; l < LEVELS; l++) begin
        if (word_row2) begin
          tti_byte_q[l+1] <= lane2_s1[LANE_BITS-1-8*l-:8];
        end
        if (word_row3) begin
          bip_byte_q[l+1] <= lane0_s1[LANE_BITS-1-8*l-:8];
        end
        if (word_row4) begin
          status_byte_q[l+1] <= lane2_s1[LANE_BITS-1-8*l-:8];
        end
      end
    end
  end

  // BIP-8 OVER COLUMNS 8 TO 3824
  logic [WORD_BITS-1:0] bip_mask;
  logic [WORD_BITS-1:0] bip_masked;
  logic [7:0] bip_word;
  logic [7:0] bip_sum;
  logic [7:0] bip_acc_q;
  logic [7:0] bip_last_q;

  always_comb begin
    if (word_row1 || word_row3) begin
      bip_mask = ROW1_BIP_MASK;
    end else if (word_row2 || word_row4) begin
      bip_mask = ROW2_BIP_MASK;
    end else begin
      bip_mask = '1;
    end
  end

  assign bip_masked = strip_data_s1 & bip_mask;

  always_comb begin
    bip_word = '0;
    for (int unsigned k = 0; k < WORD_BYTES; k++) begin
      bip_word = bip_word ^ bip_masked[WORD_BITS-1-8*k-:8];
    end
  end

  assign bip_sum = (word_row1 ? 8'h00 : bip_acc_q) ^ bip_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_acc_q <= '0;
    end else if (strip_valid_s1) begin
      bip_acc_q <= bip_sum;
    end
  end

  // FRAME TRACKING
  // A frame is monitored only when its words 0 to 477 arrived in order with no
  // alignment flag, slip or LOS. Its BIP-8 is judged only when the frame
  // before it was monitored too.
  logic [WORD_W-1:0] last_word_q;
  logic frame_ok_q;
  logic frame_ok_next;
  logic last_frame_ok_q;
  logic bip_ok_q;
  logic word_in_order;

  assign word_in_order = strip_index_s1 == last_word_q + 1'b1;

  always_comb begin
    if (word_row1) begin
      frame_ok_next = !strip_unsafe_s1 && !strip_lost_s1;
    end else begin
      frame_ok_next = frame_ok_q && word_in_order && !strip_unsafe_s1 && !strip_lost_s1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q     <= LAST_WORD;
      frame_ok_q      <= 1'b0;
      last_frame_ok_q <= 1'b0;
      bip_ok_q        <= 1'b0;
      bip_last_q      <= '0;
    end else if (strip_valid_s1) begin
      last_word_q <= strip_index_s1;
      frame_ok_q  <= frame_ok_next;
      if (word_row1) begin
        bip_ok_q <= last_frame_ok_q;
      end
      if (word_last) begin
        last_frame_ok_q <= frame_ok_next;
        bip_last_q      <= bip_sum;
      end
    end
  end

  // FRAME END, FIRST STAGE
  logic frame_valid_f1;
  logic frame_ok_f1;
  logic frame_bip_ok_f1;
  logic [MONITORS-1:0][7:0] frame_bip_diff_f1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_f1    <= 1'b0;
      frame_ok_f1       <= 1'b0;
      frame_bip_ok_f1   <= 1'b0;
      frame_bip_diff_f1 <= '0;
    end else begin
      frame_valid_f1 <= word_last;
      if (word_last) begin
        frame_ok_f1     <= frame_ok_next;
        frame_bip_ok_f1 <= bip_ok_q;
        for (int unsigned m = 0; m < MONITORS; m++) begin
          frame_bip_diff_f1[m] <= bip_byte_q[m] ^ bip_last_q;
        end
      end
    end
  end

  // TTI
  logic tti_done_f2;
  logic [MONITORS-1:0] tti_differs_f2;

  am_ohm_tti #(
      .PORT(PORT)
  ) u_tti (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_ohm_tti_valid   (csr_ohm_tti_valid),
      .csr_ohm_tti         (csr_ohm_tti),
      .frame_tti_valid_f1  (frame_valid_f1),
      .frame_tti_ok_f1     (frame_ok_f1),
      .frame_tti_mfas_f1   (mfas_q),
      .frame_tti_byte_f1   (tti_byte_q),
      .tti_level_done_f2   (tti_done_f2),
      .tti_level_differs_f2(tti_differs_f2)
  );

  // FRAME END, SECOND STAGE
  logic frame_valid_f2;
  logic frame_ok_f2;
  logic frame_bip_ok_f2;
  logic [MONITORS-1:0][7:0] frame_bip_diff_f2;
  logic [MONITORS-1:0][7:0] frame_status_f2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_valid_f2    <= 1'b0;
      frame_ok_f2       <= 1'b0;
      frame_bip_ok_f2   <= 1'b0;
      frame_bip_diff_f2 <= '0;
      frame_status_f2   <= '0;
    end else begin
      frame_valid_f2 <= frame_valid_f1;
      if (frame_valid_f1) begin
        frame_ok_f2       <= frame_ok_f1;
        frame_bip_ok_f2   <= frame_bip_ok_f1;
        frame_bip_diff_f2 <= frame_bip_diff_f1;
        frame_status_f2   <= status_byte_q;
      end
    end
  end

  // MONITORED LEVELS
  am_defects_t [MONITORS-1:0] monitor_defects;
  logic [MONITORS-1:0][3:0] monitor_bip_errors;
  logic [MONITORS-1:0][3:0] monitor_bei;
  logic [MONITORS-1:0] monitor_tsf;
  logic [MONITORS-1:0] monitor_maint;
  logic [MONITORS-1:0] monitor_back_bdi;

  for (genvar m = 0; m < MONITORS; m++) begin : g_monitor
    am_ohm_level #(
        .SECTION(m == MON_SM),
        .TANDEM (m > LEVEL_PM + 1)
    ) u_level (
        .clk               (clk),
        .rst_n             (rst_n),
        .frame_valid_f2    (frame_valid_f2),
        .frame_ok_f2       (frame_ok_f2),
        .frame_bip_ok_f2   (frame_bip_ok_f2),
        .frame_bip_diff_f2 (frame_bip_diff_f2[m]),
        .frame_status_f2   (frame_status_f2[m]),
        .tti_done_f2       (tti_done_f2),
        .tti_differs_f2    (tti_differs_f2[m]),
        .cfg_sink          (monitor_sink[m]),
        .cfg_tim_enable    (monitor_tim_enable[m]),
        .cfg_persist_frames(csr_ohm_cfg.persist_frames),
        .line_fail         (line_fail),
        .level_defects     (monitor_defects[m]),
        .level_bip_errors  (monitor_bip_errors[m]),
        .level_bei         (monitor_bei[m]),
        .level_tsf         (monitor_tsf[m]),
        .level_maint       (monitor_maint[m]),
        .level_back_bdi    (monitor_back_bdi[m])
    );
  end

  // SERVER FAILURE
  // ODU4 AIS, OCI and LCK in PM fail the port even with PM transparent,
  // because the demultiplexer cannot use a maintenance signal.
  logic odu_fail;

  assign odu_fail    = monitor_maint[LEVEL_PM+1] | (|monitor_tsf);
  assign ohm_port_sf = line_fail | odu_fail;

  // TERMINATION AND AIS
  logic [WORD_BITS-1:0] clear_mask;
  logic [LANE_BITS-1:0] level_clear_lane;

  always_comb begin
    level_clear_lane = '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      if (level_sink[l]) begin
        level_clear_lane[LANE_BITS-1-8*l-:8] = 8'hFF;
      end
    end
  end

  always_comb begin
    clear_mask = '0;
    if (word_row1) begin
      clear_mask = ~ROW1_BIP_MASK;
    end else if (word_row3) begin
      clear_mask = {level_clear_lane, {(3 * LANE_BITS) {1'b0}}};
    end else if (word_row2 || word_row4) begin
      clear_mask = {{(2 * LANE_BITS) {1'b0}}, level_clear_lane, {LANE_BITS{1'b0}}};
    end
  end

  logic word_valid_s2;
  logic [WORD_W-1:0] word_index_s2;
  logic [WORD_BITS-1:0] word_data_s2;
  logic word_lost_s2;
  logic word_unsafe_s2;
  logic word_miss_s2;
  logic word_fec_fail_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_valid_s2 <= 1'b0;
      word_index_s2 <= '0;
      word_lost_s2 <= 1'b0;
      word_unsafe_s2 <= 1'b0;
      word_miss_s2 <= 1'b0;
      word_fec_fail_s2 <= 1'b0;
    end else begin
      word_valid_s2 <= strip_valid_s1;
      if (strip_valid_s1) begin
        word_index_s2 <= strip_index_s1;
        word_lost_s2 <= strip_lost_s1;
        word_unsafe_s2 <= strip_unsafe_s1;
        word_miss_s2 <= strip_miss_s1;
        word_fec_fail_s2 <= strip_fec_fail_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (strip_valid_s1) begin
      word_data_s2 <= strip_data_s1 & ~clear_mask;
    end
  end

  // WORD OUTPUT
  logic word_sf;
  logic out_sf_q;
  logic out_fec_fail_q;
  logic out_skip_q;
  logic out_unaligned_q;
  logic [7:0] out_mfas_q;
  logic [WORD_W-1:0] out_index_q;
  logic [WORD_BITS-1:0] out_data_q;

  assign word_sf = word_lost_s2 | odu_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ohm_gdm_valid   <= 1'b0;
      out_sf_q        <= 1'b0;
      out_fec_fail_q  <= 1'b0;
      out_skip_q      <= 1'b0;
      out_unaligned_q <= 1'b0;
      out_mfas_q      <= '0;
      out_index_q     <= '0;
    end else begin
      ohm_gdm_valid <= word_valid_s2;
      if (word_valid_s2) begin
        out_sf_q        <= word_sf;
        out_fec_fail_q  <= word_fec_fail_s2;
        out_skip_q      <= word_miss_s2;
        out_unaligned_q <= word_unsafe_s2;
        out_mfas_q      <= mfas_q;
        out_index_q     <= word_index_s2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_s2) begin
      if (!word_sf) begin
        out_data_q <= word_data_s2;
      end else if (word_index_s2 == ROW1_WORD) begin
        out_data_q <= ODU_AIS_ROW1;
      end else begin
        out_data_q <= '1;
      end
    end
  end

  assign ohm_gdm_word.fec_fail = out_fec_fail_q;
  assign ohm_gdm_word.sf    = out_sf_q;
  assign ohm_gdm_word.skip  = out_skip_q;
  assign ohm_gdm_word.unaligned = out_unaligned_q;
  assign ohm_gdm_word.mfas  = out_mfas_q;
  assign ohm_gdm_word.index = out_index_q;
  assign ohm_gdm_word.data  = out_data_q;

  // FRAME EVENTS AND BACKWARD VALUES
  // An extra backward update is sent when the line state changes, because
  // no frame ends while LOS holds the beats back.
  logic line_fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_fail_q        <= 1'b0;
      ohm_csr_evt_valid  <= 1'b0;
      ohm_ltx_back_valid <= 1'b0;
    end else begin
      line_fail_q        <= line_fail;
      ohm_csr_evt_valid  <= frame_valid_f2;
      ohm_ltx_back_valid <= frame_valid_f2 | (line_fail != line_fail_q);
    end
  end

  always_comb begin
    ohm_csr_evt.sm_bip = monitor_bip_errors[MON_SM];
    ohm_csr_evt.sm_bei = monitor_bei[MON_SM];
    for (int unsigned l = 0; l < LEVELS; l++) begin
      ohm_csr_evt.bip[l] = monitor_bip_errors[l+1];
      ohm_csr_evt.bei[l] = monitor_bei[l+1];
    end
  end

  always_comb begin
    ohm_ltx_back.sm_bdi  = line_fail | monitor_defects[MON_SM].tim;
    ohm_ltx_back.sm_biae = monitor_defects[MON_SM].iae;
    ohm_ltx_back.sm_bei  = ohm_csr_evt_valid ? monitor_bip_errors[MON_SM] : '0;
    for (int unsigned l = 0; l < LEVELS; l++) begin
      ohm_ltx_back.bdi[l] = monitor_back_bdi[l+1];
      ohm_ltx_back.bei[l] = ohm_csr_evt_valid ? monitor_bip_errors[l+1] : '0;
    end
  end

  // STATUS
  always_comb begin
    ohm_csr_status.server_fail = ohm_port_sf;
    ohm_csr_status.sm = monitor_defects[MON_SM];
    for (int unsigned l = 0; l < LEVELS; l++) begin
      ohm_csr_status.level_active[l] = level_sink[l];
      ohm_csr_status.level[l] = monitor_defects[l+1];
    end
  end

endmodule
