// Testbench of the AMP inner overhead taps: am_amp and am_looh connected as in the top.
module tb_amp_looh;
  import am_pkg::*;

  localparam int unsigned SUBS = 5;
  localparam int SUB_CTX[SUBS] = '{1, 2, 3, 21, 22};
  localparam int SUB_PARENT[SUBS] = '{0, 0, 0, 20, 20};
  localparam am_odu_kind_e SUB_KIND[SUBS] = '{ODU2, ODU1, ODU1, ODU1, ODU1};
  localparam logic [15:0] SUB_SLOTS[SUBS] = '{16'h000F, 16'h0010, 16'h0020, 16'h0001, 16'h0004};
  localparam int CLIENT_FLIP_CTX = 3;  // errors injected at its client, under the TCM2 BIP-8
  localparam int ODU3_CARRIER = 0;
  localparam int ODU2_CARRIER = 20;
  localparam int MAINT_CARRIER = ODU2_CARRIER;  // sends AIS, OCI and LCK by command in test maint
  localparam int MAINT_SUB = 2;  // sends LCK by command in test maint

  // Level modes: PM both, TCM1 source, TCM2 sink, TCM3 both, TCM4 to TCM6 transparent
  localparam logic [LEVELS-1:0][1:0] MODES = {
    MODE_TRANSPARENT,
    MODE_TRANSPARENT,
    MODE_TRANSPARENT,
    MODE_BOTH,
    MODE_SINK,
    MODE_SOURCE,
    MODE_BOTH
  };
  localparam int PM = 0;
  localparam int TCM1 = 1;
  localparam int TCM2 = 2;
  localparam int TCM3 = 3;

  localparam int R_TTI_SEL = 'h004;
  localparam int R_TTI_DATA = 'h005;
  localparam int R_ERR = 'h001;
  localparam int R_CTX_CFG = 'h100;
  localparam int R_COUNT = 'h400;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;

  always #1.111ns clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // AMP SIGNALS
  logic csr_tbl_wr_valid = 1'b0;
  am_tbl_wr_t csr_tbl_wr = '0;
  logic [1:0][CONTEXTS-1:0] amp_carrier;
  logic gmx_amp_rd_valid = 1'b0;
  am_amp_rd_t gmx_amp_rd = '0;
  logic amp_gmx_rd_valid;
  am_ctx_word_t amp_gmx_rd_word;
  logic amp_tbuf_rd_valid;
  logic [CTX_W-1:0] amp_tbuf_rd_ctx;
  logic tbuf_amp_rd_valid = 1'b0;
  am_ctx_word_t tbuf_amp_rd_word = '0;
  logic [CONTEXTS-1:0][FILL_W-1:0] tbuf_amp_fill = '0;
  logic amp_looh_tap_valid;
  am_ctx_word_t amp_looh_tap_word;
  logic looh_amp_tap_valid;
  logic [WORD_BITS-1:0] looh_amp_tap_data;
  logic [PORTS-1:0] gdm_amp_valid = '0;
  am_ctx_word_t [PORTS-1:0] gdm_amp_word = '0;
  logic [PORTS-1:0] gdm_amp_mf_tick = '0;
  logic [PORTS-1:0] gdm_amp_cm_busy = '0;
  logic [PORTS-1:0] amp_egr_valid;
  am_ctx_word_t [PORTS-1:0] amp_egr_word;
  logic [PORTS-1:0][CONTEXTS-1:0] amp_ctx_sf;
  logic [PORTS-1:0] amp_pace_cm_valid;
  am_cm_evt_t [PORTS-1:0] amp_pace_cm;
  am_amp_car_status_t [CONTEXTS-1:0] amp_csr_carrier;
  logic [CONTEXTS-1:0][5:0] amp_csr_jc;
  am_amp_status_t amp_csr_status;
  logic amp_csr_evt;

  // LO OVERHEAD SIGNALS
  logic looh_gmx_valid;
  am_ctx_word_t looh_gmx_word;
  logic [WORD_BITS-1:0] egr_tdata;
  logic egr_tvalid;
  logic [CTX_W-1:0] egr_tdest;
  logic egr_tuser;
  logic looh_pace_tready;
  am_looh_sf_t [PORTS-1:0][CONTEXTS-1:0] looh_snc_sf;
  logic pm_tick = 1'b0;
  logic csr_looh_req_valid = 1'b0;
  am_looh_reg_req_t csr_looh_req = '0;
  logic looh_csr_rsp_valid;
  logic [31:0] looh_csr_rsp_rdata;
  logic looh_csr_defect_change;
  logic looh_csr_overflow;

  am_amp u_amp (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr_tbl_wr_valid    (csr_tbl_wr_valid),
      .csr_tbl_wr          (csr_tbl_wr),
      .gmx_tx_bank         (1'b0),
      .amp_carrier         (amp_carrier),
      .amp_ing_drop        (),
      .gmx_amp_rd_valid    (gmx_amp_rd_valid),
      .gmx_amp_rd          (gmx_amp_rd),
      .gmx_amp_idle        ('0),
      .amp_gmx_rd_valid    (amp_gmx_rd_valid),
      .amp_gmx_rd_word     (amp_gmx_rd_word),
      .amp_tbuf_rd_valid   (amp_tbuf_rd_valid),
      .amp_tbuf_rd_ctx     (amp_tbuf_rd_ctx),
      .tbuf_amp_rd_valid   (tbuf_amp_rd_valid),
      .tbuf_amp_rd_word    (tbuf_amp_rd_word),
      .tbuf_amp_fill       (tbuf_amp_fill),
      .amp_looh_tap_valid  (amp_looh_tap_valid),
      .amp_looh_tap_word   (amp_looh_tap_word),
      .amp_looh_tap_carrier(),
      .looh_amp_tap_valid  (looh_amp_tap_valid),
      .looh_amp_tap_data   (looh_amp_tap_data),
      .gdm_amp_valid       (gdm_amp_valid),
      .gdm_amp_word        (gdm_amp_word),
      .gdm_amp_bank        ('0),
      .gdm_amp_sf          ('0),
      .gdm_amp_mf_tick     (gdm_amp_mf_tick),
      .gdm_amp_cm_busy     (gdm_amp_cm_busy),
      .amp_egr_valid       (amp_egr_valid),
      .amp_egr_word        (amp_egr_word),
      .amp_pace_cm_valid   (amp_pace_cm_valid),
      .amp_pace_cm         (amp_pace_cm),
      .amp_ctx_sf          (amp_ctx_sf),
      .amp_csr_carrier     (amp_csr_carrier),
      .amp_csr_jc          (amp_csr_jc),
      .amp_csr_status      (amp_csr_status),
      .amp_csr_evt         (amp_csr_evt)
  );

  am_looh u_looh (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .tbuf_looh_valid       (amp_gmx_rd_valid),
      .tbuf_looh_word        (amp_gmx_rd_word),
      .looh_gmx_valid        (looh_gmx_valid),
      .looh_gmx_word         (looh_gmx_word),
      .tbuf_looh_tx_restart  ('0),
      .tbuf_looh_egr_restart ('0),
      .gdm_looh_valid        (gdm_amp_valid),
      .gdm_looh_word         (gdm_amp_word),
      .gdm_looh_ctx_sf       (amp_ctx_sf),
      .amp_looh_tap_valid    (amp_looh_tap_valid),
      .amp_looh_tap_word     (amp_looh_tap_word),
      .looh_amp_tap_valid    (looh_amp_tap_valid),
      .looh_amp_tap_data     (looh_amp_tap_data),
      .amp_looh_rx_valid     (amp_egr_valid),
      .amp_looh_rx_word      (amp_egr_word),
      .amp_looh_rx_sf        (amp_ctx_sf),
      .pace_looh_tdata       ('0),
      .pace_looh_tvalid      (1'b0),
      .looh_pace_tready      (looh_pace_tready),
      .pace_looh_tdest       ('0),
      .pace_looh_tuser       (1'b0),
      .egr_tdata             (egr_tdata),
      .egr_tvalid            (egr_tvalid),
      .egr_tready            (1'b1),
      .egr_tdest             (egr_tdest),
      .egr_tuser             (egr_tuser),
      .snc_looh_sel_port     ('0),
      .looh_snc_sf           (looh_snc_sf),
      .pm_tick               (pm_tick),
      .csr_looh_req_valid    (csr_looh_req_valid),
      .csr_looh_req          (csr_looh_req),
      .looh_csr_rsp_valid    (looh_csr_rsp_valid),
      .looh_csr_rsp_rdata    (looh_csr_rsp_rdata),
      .looh_csr_defect_change(looh_csr_defect_change),
      .looh_csr_overflow     (looh_csr_overflow)
  );

  bind am_amp am_amp_chk u_chk (.*);
  bind am_amp_queue am_amp_mux_chk u_mux_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .pop        (pop),
      .copy_issue (copy_issue_q[gmx_amp_rd.ctx]),
      .copy_sub   (copy_sub_q[gmx_amp_rd.ctx]),
      .head_valid (head_valid),
      .head_read  (head.read),
      .head_sub   (head.sub),
      .queue_valid(desc_valid_q[pop_entry][rd_ptr_q[pop_entry]]),
      .queue_read (desc_q[pop_entry][rd_ptr_q[pop_entry]].read),
      .queue_sub  (desc_q[pop_entry][rd_ptr_q[pop_entry]].sub)
  );

  real sub_need[SUBS] = '{1903.93, 473.98, 473.98, 475.99, 475.99};  // words per multiframe
  real sub_ppm[SUBS] = '{40.0, -60.0, 25.0, 80.0, -35.0};
  int errors = 0;
  int checks = 0;
  string test_name;

  task automatic fail_check(input string msg);
    errors++;
    if (errors <= 100) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  function automatic int sub_index(input int ctx);
    for (int i = 0; i < SUBS; i++) if (SUB_CTX[i] == ctx) return i;
    return -1;
  endfunction

  // OVERHEAD LANES OF A LO FRAME
  function automatic int oh_word(input int row);
    return int'(ODU_ROW_WORD[row]);
  endfunction

  function automatic int oh_lane(input int row);
    return (row % 2 == 1) ? 2 : 0;
  endfunction

  function automatic int oh_bit(input int row, input int byte_index);
    return WORD_BITS - 1 - LANE_BITS * oh_lane(row) - 8 * byte_index;
  endfunction

  // BIP-8 over columns 8 to 3824, so bytes 0 to 6 of each overhead lane are left out
  function automatic logic [7:0] frame_bip(input logic [WORD_BITS-1:0] frame[ODU_WORDS]);
    logic [7:0] bip;
    bip = '0;
    for (int w = 0; w < ODU_WORDS; w++) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        bit overhead;
        overhead = 1'b0;
        for (int r = 0; r < ROWS; r++) begin
          if (w == oh_word(r) && b >= 8 * oh_lane(r) && b < 8 * oh_lane(r) + 7) overhead = 1'b1;
        end
        if (!overhead) bip ^= frame[w][WORD_BITS-1-8*b-:8];
      end
    end
    return bip;
  endfunction

  function automatic logic [7:0] hash8(input int a, input int b, input int c);
    logic [31:0] h;
    h = 32'(a) * 32'h9E3779B1 ^ 32'(b) * 32'h85EBCA6B ^ 32'(c) * 32'hC2B2AE35;
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    return h[23:16] ^ h[7:0];
  endfunction

  function automatic logic [7:0] tti_byte(input int ctx, input int level, input int index);
    return hash8(ctx + 1000, level, index);
  endfunction

  // CLIENT MODEL
  // Each sub-tributary client builds whole LO frames. It writes its own TCM2 BIP-8 and status,
  // leaves the bytes that the transmit tap rewrites as noise, and keeps every frame it sent.
  localparam int HISTORY = 16;  // frames kept per client
  logic [WORD_BITS-1:0] client_frame[SUBS][HISTORY][ODU_WORDS];
  int client_frame_number[SUBS][HISTORY];
  logic [7:0] client_bip[CONTEXTS];  // BIP-8 of the last frame, before any injected error
  int client_frames[CONTEXTS];
  int client_word_index[CONTEXTS];
  bit client_flip_on = 1'b0;
  int client_flips = 0;

  task automatic build_frame(input int ctx);
    int n;
    logic [WORD_BITS-1:0] frame[ODU_WORDS];
    n = client_frames[ctx];
    for (int w = 0; w < ODU_WORDS; w++) begin
      for (int b = 0; b < WORD_BYTES; b++) frame[w][WORD_BITS-1-8*b-:8] = hash8(ctx, n, w * 64 + b);
    end
    frame[0][WORD_BITS-1-:32]  = {FAS_PATTERN, 8'(n)};
    frame[0][WORD_BITS-33-:24] = '0;
    for (int l = 0; l < LEVELS; l++) begin
      if (MODES[l] == MODE_SOURCE || MODES[l] == MODE_BOTH) continue;
      frame[oh_word(1)][oh_bit(1, l)-:8] = tti_byte(ctx, l, n % 64);
      frame[oh_word(2)][oh_bit(2, l)-:8] = client_bip[ctx];
      frame[oh_word(3)][oh_bit(3, l)-:8] = 8'h01;
    end
    client_bip[ctx] = frame_bip(frame);

    // One payload bit flipped after the BIP-8 was taken, so only a level the tap does not
    // source sees it. It is bit 0 of its byte and a line error is bit 7, so the two never cancel.
    if (ctx == CLIENT_FLIP_CTX && client_flip_on && n % 3 == 0) begin
      frame[300][WORD_BITS-8-8*10] ^= 1'b1;
      client_flips++;
    end
    client_frame[sub_index(ctx)][n%HISTORY] = frame;
    client_frame_number[sub_index(ctx)][n%HISTORY] = n;
    client_frames[ctx]++;
  endtask

  // INGRESS BUFFER MODEL
  am_ctx_word_t fifo_data[CONTEXTS][$];
  real client_rate[CONTEXTS];
  real client_acc[CONTEXTS];
  bit client_on[CONTEXTS];
  localparam int unsigned PIPE = TBUF_RD_LATENCY - 1;
  am_ctx_word_t rd_pipe[PIPE];
  bit rd_pipe_valid[PIPE];

  always @(posedge clk) begin
    if (rst_n) begin
      tbuf_amp_rd_valid <= rd_pipe_valid[PIPE-1];
      tbuf_amp_rd_word  <= rd_pipe[PIPE-1];
      for (int i = PIPE - 1; i > 0; i--) begin
        rd_pipe[i] = rd_pipe[i-1];
        rd_pipe_valid[i] = rd_pipe_valid[i-1];
      end
      rd_pipe_valid[0] = 1'b0;
      if (amp_tbuf_rd_valid) begin
        if (fifo_data[amp_tbuf_rd_ctx].size() == 0) begin
          fail_check($sformatf("read of empty buffer, ctx %0d", amp_tbuf_rd_ctx));
          rd_pipe[0] = '0;
        end else begin
          rd_pipe[0] = fifo_data[amp_tbuf_rd_ctx].pop_front();
        end
        rd_pipe_valid[0] = 1'b1;
      end

      for (int c = 0; c < CONTEXTS; c++) begin
        if (client_on[c]) begin
          client_acc[c] += client_rate[c];
          if (client_acc[c] >= 1.0) begin
            int n;
            am_ctx_word_t word;
            client_acc[c] -= 1.0;
            if (client_word_index[c] == 0) build_frame(c);
            n = client_frames[c] - 1;
            word.ctx = CTX_W'(c);
            word.sof = client_word_index[c] == 0;
            word.data = client_frame[sub_index(c)][n%HISTORY][client_word_index[c]];
            fifo_data[c].push_back(word);
            client_word_index[c] = (client_word_index[c] + 1) % ODU_WORDS;
          end
        end
        tbuf_amp_fill[c] <= FILL_W'(fifo_data[c].size());
      end
    end
  end

  // MAPPER MODEL: carrier requests at their rates, one per cycle
  real carrier_rate[CONTEXTS];
  real carrier_acc[CONTEXTS];
  int carrier_pending[CONTEXTS];
  int rr = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      int pick;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (carrier_rate[c] > 0.0) begin
          carrier_acc[c] += carrier_rate[c];
          if (carrier_acc[c] >= 1.0) begin
            carrier_acc[c] -= 1.0;
            carrier_pending[c]++;
          end
        end
      end
      pick = -1;
      for (int i = 0; i < CONTEXTS; i++) begin
        int c;
        c = (rr + i) % CONTEXTS;
        if (pick < 0 && carrier_pending[c] > 0) pick = c;
      end
      gmx_amp_rd_valid <= 1'b0;
      if (pick >= 0) begin
        carrier_pending[pick]--;
        rr = pick + 1;
        gmx_amp_rd_valid <= 1'b1;
        gmx_amp_rd.ctx <= CTX_W'(pick);
        gmx_amp_rd.carrier <= 1'b1;
      end
    end
  end

  // LINE MODEL: carrier words looped to both ports, with bit errors on port 1
  // An error goes into byte 7 of a payload lane of a carrier frame whose multiframe index is
  // not 0, in a word of a chosen sub-tributary's slot. Every position there is data, and byte 7
  // of any lane of a LO frame is inside its BIP-8, so each error costs that frame exactly one
  // bit at every sink level.
  int car_k[CONTEXTS];
  int car_f[CONTEXTS];
  int car_frames[CONTEXTS];
  bit line_flip_on = 1'b0;
  int line_flips[SUBS];
  int last_flip_frame[SUBS];
  int next_sub = 0;
  logic [LANE_BITS-1:0] flip_lane_at[CONTEXTS];  // per carrier: line lane to flip, or none
  int flip_word_at[CONTEXTS];

  function automatic int carrier_slots(input int car);
    return (car == ODU3_CARRIER) ? 16 : 4;
  endfunction

  // Frames of the carrier between two errors of one sub-tributary, so no frame of it gets two
  function automatic int flip_spacing(input int s);
    real per_frame;
    per_frame = 477.0 * real'($countones(SUB_SLOTS[s])) / real'(carrier_slots(SUB_PARENT[s]));
    return int'((real'(ODU_WORDS) + 2.0 * per_frame) / per_frame) + 1;
  endfunction

  // Pick the error of this carrier frame: the payload word, then its lane on the line
  task automatic plan_flip(input int car);
    int slots;
    flip_word_at[car] = -1;
    if (!line_flip_on || car_f[car] == 0) return;
    slots = carrier_slots(car);
    for (int i = 0; i < SUBS; i++) begin
      int s;
      s = (next_sub + i) % SUBS;
      if (SUB_PARENT[s] != car || car_frames[car] - last_flip_frame[s] < flip_spacing(s)) continue;
      for (int w = 200; w < 200 + slots; w++) begin
        int slot;
        slot = (PAYLOAD_WORDS * car_f[car] + w) % slots;
        if (SUB_SLOTS[s][slot]) begin
          int j;
          int lane;
          j = LANES * w + (w % LANES);
          lane = ODU_WORDS * (j / PAYLOAD_WORDS) + 1 + (j % PAYLOAD_WORDS);
          flip_word_at[car] = lane / LANES;
          flip_lane_at[car] = LANE_BITS'(lane % LANES);
          last_flip_frame[s] = car_frames[car];
          line_flips[s]++;
          next_sub = s + 1;
          return;
        end
      end
    end
  endtask

  // LINE CHECK OF THE CARRIER IN MAINTENANCE
  // A frame of the carrier carries the maintenance pattern in every byte but row 1 columns 1 to
  // 7, or in none. A frame whose PM STAT shows no maintenance signal is taken as the receiver
  // takes it: its three JC copies must agree, and each sub-tributary's positions follow the JC
  // read from such a frame one multiframe earlier. A stuff word is zero and a data word is not.
  localparam int MAINT_SLOTS = 4;
  logic [WORD_BITS-1:0] line_frame[ODU_WORDS];
  bit line_check_on = 1'b0;
  bit line_have_last = 1'b0;
  int line_last_mfas;
  bit line_pos_valid = 1'b0;
  int line_pos[CONTEXTS];
  bit [1:0] line_jc_next[CONTEXTS];
  bit line_jc_next_valid[CONTEXTS];
  bit [1:0] line_jc_force[CONTEXTS];
  bit line_jc_force_valid[CONTEXTS];
  int line_clean_frames = 0;
  int line_pattern_frames = 0;
  int line_partial_frames = 0;
  int line_jc_checks = 0;
  int line_position_checks = 0;

  function automatic bit pattern_word(input logic [WORD_BITS-1:0] w, input bit first);
    logic [7:0] b;
    b = w[7:0];
    if (b != AIS_BYTE && b != OCI_BYTE && b != LCK_BYTE) return 1'b0;
    if (first) return w[WORD_BITS-57:0] == {(WORD_BYTES - 7) {b}};
    return w == {WORD_BYTES{b}};
  endfunction

  function automatic int line_owner(input int slot);
    for (int s = 0; s < SUBS; s++) begin
      if (SUB_PARENT[s] == MAINT_CARRIER && SUB_SLOTS[s][slot]) return SUB_CTX[s];
    end
    return -1;
  endfunction

  function automatic int line_first_slot(input int ctx);
    for (int slot = 0; slot < 16; slot++) if (SUB_SLOTS[sub_index(ctx)][slot]) return slot;
    return -1;
  endfunction

  // Payload word w of the frame: lanes in order, past the overhead lane of each row
  function automatic logic [WORD_BITS-1:0] line_payload(input int w);
    logic [WORD_BITS-1:0] pw;
    for (int q = 0; q < LANES; q++) begin
      int j;
      int lane;
      j = LANES * w + q;
      lane = ODU_WORDS * (j / PAYLOAD_WORDS) + 1 + (j % PAYLOAD_WORDS);
      pw[WORD_BITS-1-LANE_BITS*q-:LANE_BITS] = line_frame[lane/LANES][WORD_BITS-1-LANE_BITS*(lane%LANES)-:LANE_BITS];
    end
    return pw;
  endfunction

  task automatic line_forget();
    line_have_last = 1'b0;
    line_pos_valid = 1'b0;
    for (int c = 0; c < CONTEXTS; c++) begin
      line_jc_next_valid[c]  = 1'b0;
      line_jc_force_valid[c] = 1'b0;
    end
  endtask

  task automatic check_line_frame();
    int patterns;
    int mfas;
    int f;
    int starting;
    logic [7:0] jc_byte[3];
    logic [2:0] pm_stat;
    patterns = 0;
    for (int k = 0; k < ODU_WORDS; k++) patterns += int'(pattern_word(line_frame[k], k == 0));
    if (patterns == ODU_WORDS) line_pattern_frames++;
    else if (patterns == 0) line_clean_frames++;
    else begin
      line_partial_frames++;
      fail_check($sformatf(
                 "carrier %0d frame %0d: %0d of %0d words carry a maintenance pattern",
                 MAINT_CARRIER,
                 car_frames[MAINT_CARRIER],
                 patterns,
                 ODU_WORDS
                 ));
    end

    // A frame in maintenance tells the receiver nothing
    pm_stat = line_frame[oh_word(3)][oh_bit(3, 0)-5-:3];
    if (pm_stat == 3'b111 || pm_stat == 3'b110 || pm_stat == 3'b101) begin
      line_forget();
      return;
    end
    mfas = int'(line_frame[0][WORD_BITS-1-8*OH_MFAS-:8]);
    f = mfas % MAINT_SLOTS;
    if (line_have_last && mfas != (line_last_mfas + 1) % 256) line_forget();
    line_have_last = 1'b1;
    line_last_mfas = mfas;
    if (f == 0) begin
      line_pos_valid = 1'b1;
      for (int c = 0; c < CONTEXTS; c++) begin
        line_jc_force[c] = line_jc_next[c];
        line_jc_force_valid[c] = line_jc_next_valid[c];
        line_jc_next_valid[c] = 1'b0;
        line_pos[c] = 0;
      end
    end

    // JC copies
    for (int r = 0; r < 3; r++) jc_byte[r] = line_frame[oh_word(r)][oh_bit(r, 7)-:8];
    starting = -1;
    for (int s = 0; s < SUBS; s++) begin
      if (SUB_PARENT[s] == MAINT_CARRIER && line_first_slot(SUB_CTX[s]) == f) starting = SUB_CTX[s];
    end
    line_jc_checks++;
    if (jc_byte[0] != jc_byte[1] || jc_byte[0] != jc_byte[2] || jc_byte[0][7:2] != 0
        || jc_byte[0][1:0] == JC_UNUSED || (starting < 0 && jc_byte[0] != 0)) begin
      fail_check($sformatf(
                 "carrier %0d frame %0d: JC bytes %h %h %h",
                 MAINT_CARRIER,
                 f,
                 jc_byte[0],
                 jc_byte[1],
                 jc_byte[2]
                 ));
    end
    if (starting >= 0) begin
      line_jc_next[starting] = jc_byte[0][1:0];
      line_jc_next_valid[starting] = 1'b1;
    end

    // Positions of each sub-tributary, fixed stuff F = 0, NJO at 0 and PJO at 1
    if (!line_pos_valid) return;
    for (int w = 0; w < PAYLOAD_WORDS; w++) begin
      int c;
      int p;
      bit data;
      logic [WORD_BITS-1:0] pw;
      pw = line_payload(w);
      c  = line_owner((PAYLOAD_WORDS * f + w) % MAINT_SLOTS);
      if (c < 0) begin
        if (pw != '0) fail_check($sformatf("carrier %0d: unused slot not zero", MAINT_CARRIER));
        continue;
      end
      p = line_pos[c];
      line_pos[c]++;
      if (!line_jc_force_valid[c]) continue;
      data = (p >= 2) || (p == 0 && line_jc_force[c] == JC_NJO_DATA)
          || (p == 1 && line_jc_force[c] != JC_PJO_STUFF);
      line_position_checks++;
      if (data ? (pw == '0) : (pw != '0)) begin
        fail_check($sformatf(
                   "carrier %0d ctx %0d: %s word at position %0d under JC %02b",
                   MAINT_CARRIER,
                   c,
                   data ? "stuff" : "data",
                   p,
                   line_jc_force[c]
                   ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      gdm_amp_valid <= '0;
      if (looh_gmx_valid) begin
        int car;
        logic [WORD_BITS-1:0] line;
        car = int'(looh_gmx_word.ctx);
        if (looh_gmx_word.sof != (car_k[car] == 0)) begin
          fail_check($sformatf("carrier %0d: frame start at word %0d", car, car_k[car]));
        end
        if (car_k[car] == 0) begin
          car_f[car] = int'(looh_gmx_word.data[WORD_BITS-1-8*OH_MFAS-:8]) % carrier_slots(car);
          plan_flip(car);
        end
        line = looh_gmx_word.data;
        if (car_k[car] == flip_word_at[car]) begin
          line[WORD_BITS-1-LANE_BITS*int'(flip_lane_at[car])-56] ^= 1'b1;
        end
        gdm_amp_valid   <= '1;
        gdm_amp_word[0] <= looh_gmx_word;
        gdm_amp_word[1] <= '{ctx: looh_gmx_word.ctx, sof: looh_gmx_word.sof, data: line};
        if (car == MAINT_CARRIER) line_frame[car_k[car]] = looh_gmx_word.data;
        car_k[car]++;
        if (car_k[car] == ODU_WORDS) begin
          car_k[car] = 0;
          car_frames[car]++;
          if (car == MAINT_CARRIER && line_check_on) check_line_frame();
        end
      end
    end
  end

  // DEMUX OUTPUT MONITOR
  // Each port's sub-tributary frames are compared with the client's, and the BIP-8 carried by
  // every source level is compared with the one recomputed over the frame before.
  logic [WORD_BITS-1:0] rx_frame[PORTS][CONTEXTS][ODU_WORDS];
  int rx_k[PORTS][CONTEXTS];
  int rx_frames[PORTS][CONTEXTS];
  int rx_mfas[PORTS][CONTEXTS];
  logic [7:0] rx_prev_bip[PORTS][CONTEXTS];
  bit rx_prev_ok[PORTS][CONTEXTS];
  int rx_diff_bits[PORTS][CONTEXTS];
  int bip_checked[PORTS][CONTEXTS];
  bit check_port1_bip = 1'b1;
  localparam int WARM_FRAMES = 6;
  bit rx_hold[CONTEXTS];  // words ignored while the context's carrier is in maintenance
  bit maint_test = 1'b0;
  int rx_pattern_frames[PORTS][CONTEXTS];

  function automatic bit rewritten(input int w, input int b);
    for (int r = 1; r < ROWS; r++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (MODES[l] != MODE_SOURCE && MODES[l] != MODE_BOTH) continue;
        if (w == oh_word(r) && b == 8 * oh_lane(r) + l) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic frame_done(input int p, input int ctx);
    int n;
    int s;
    logic [WORD_BITS-1:0] sent[ODU_WORDS];
    logic [7:0] bip;
    n = rx_mfas[p][ctx];
    s = sub_index(ctx);
    rx_frames[p][ctx]++;

    // A sub-tributary in maintenance sends whole frames of the pattern, which carry its BIP-8
    begin
      int patterns;
      patterns = 0;
      for (int k = 0; k < ODU_WORDS; k++)
      patterns += int'(pattern_word(rx_frame[p][ctx][k], k == 0));
      if (patterns == ODU_WORDS) begin
        rx_pattern_frames[p][ctx]++;
        rx_prev_bip[p][ctx] = frame_bip(rx_frame[p][ctx]);
        rx_prev_ok[p][ctx]  = 1'b1;
        return;
      end
      if (patterns != 0) begin
        fail_check(
            $sformatf(
            "port %0d ctx %0d frame %0d: %0d words carry a maintenance pattern", p, ctx, n, patterns
            ));
        rx_prev_ok[p][ctx] = 1'b0;
        return;
      end
    end

    // Content against the client frame with the same frame number
    if (client_frame_number[s][n%HISTORY] != n) begin
      fail_check($sformatf("port %0d ctx %0d: frame %0d was never sent", p, ctx, n));
      rx_prev_ok[p][ctx] = 1'b0;
      return;
    end
    sent = client_frame[s][n%HISTORY];
    for (int w = 0; w < ODU_WORDS; w++) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        logic [7:0] diff;
        if (rewritten(w, b)) continue;
        diff = rx_frame[p][ctx][w][WORD_BITS-1-8*b-:8] ^ sent[w][WORD_BITS-1-8*b-:8];
        rx_diff_bits[p][ctx] += $countones(diff);
      end
    end

    // Source levels: TTI and status as prepared, BIP-8 of the frame before
    if (rx_frames[p][ctx] > WARM_FRAMES) begin
      for (int l = 0; l < LEVELS; l++) begin
        logic [7:0] tti;
        logic [7:0] status;
        logic [7:0] carried;
        if (MODES[l] != MODE_SOURCE && MODES[l] != MODE_BOTH) continue;
        tti = rx_frame[p][ctx][oh_word(1)][oh_bit(1, l)-:8];
        status = rx_frame[p][ctx][oh_word(3)][oh_bit(3, l)-:8];
        carried = rx_frame[p][ctx][oh_word(2)][oh_bit(2, l)-:8];
        checks++;
        if (tti != tti_byte(ctx, l, n % 64)) begin
          fail_check($sformatf(
                     "port %0d ctx %0d level %0d frame %0d: TTI %h, expected %h",
                     p,
                     ctx,
                     l,
                     n,
                     tti,
                     tti_byte(
                         ctx, l, n % 64
                     )
                     ));
        end
        if ((maint_test ? status[2:0] != 3'b001 : status != 8'h01)) begin
          fail_check($sformatf(
                     "port %0d ctx %0d level %0d frame %0d: status %h", p, ctx, l, n, status));
        end
        if (rx_prev_ok[p][ctx] && (p == 0 || check_port1_bip)) begin
          bip_checked[p][ctx]++;
          if (carried != rx_prev_bip[p][ctx]) begin
            fail_check($sformatf(
                       "port %0d ctx %0d level %0d frame %0d: BIP-8 carried %h, recomputed %h",
                       p,
                       ctx,
                       l,
                       n,
                       carried,
                       rx_prev_bip[p][ctx]
                       ));
          end
        end
      end
    end
    bip = frame_bip(rx_frame[p][ctx]);
    rx_prev_bip[p][ctx] = bip;
    rx_prev_ok[p][ctx] = 1'b1;
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        if (amp_egr_valid[p]) begin
          int ctx;
          ctx = int'(amp_egr_word[p].ctx);
          if (sub_index(ctx) < 0) begin
            fail_check($sformatf("port %0d: word for ctx %0d", p, ctx));
          end else if (rx_hold[ctx]) begin
            rx_k[p][ctx] = -1;
            rx_prev_ok[p][ctx] = 1'b0;
          end else begin
            if (amp_egr_word[p].sof) begin
              if (rx_k[p][ctx] > 0 && rx_frames[p][ctx] > 0) begin
                fail_check($sformatf("port %0d ctx %0d: frame of %0d words", p, ctx, rx_k[p][ctx]));
                rx_prev_ok[p][ctx] = 1'b0;
              end
              rx_k[p][ctx] = 0;
              rx_mfas[p][ctx] = int'(amp_egr_word[p].data[WORD_BITS-1-8*OH_MFAS-:8]);
              // Client frame numbers run past 255, so take the one nearest to the last frame sent
              while (client_frames[ctx] - 1 - rx_mfas[p][ctx] >= 256) rx_mfas[p][ctx] += 256;
            end
            if (rx_k[p][ctx] >= 0) begin
              rx_frame[p][ctx][rx_k[p][ctx]] = amp_egr_word[p].data;
              rx_k[p][ctx]++;
              if (rx_k[p][ctx] == ODU_WORDS) begin
                frame_done(p, ctx);
                rx_k[p][ctx] = 0;
              end
            end
          end
        end
      end
    end
  end

  // Pacer ticks and Cm bursts of the demapper
  always @(posedge clk) begin
    if (rst_n) begin
      gdm_amp_mf_tick <= (cycle % 20000 == 0) ? 2'b11 : 2'b00;
      gdm_amp_cm_busy <= {2{(cycle % 20000) > 10 && (cycle % 20000) < 40}};
    end
  end

  // REGISTER ACCESS
  task automatic reg_access(input bit write, input int addr, input logic [31:0] wdata,
                            output logic [31:0] rdata);
    int wait_cycles;
    wait_cycles = 0;
    @(posedge clk);
    csr_looh_req_valid <= 1'b1;
    csr_looh_req <= '{write: write, addr: LOOH_ADDR_W'(addr), wdata: wdata};
    @(posedge clk);
    csr_looh_req_valid <= 1'b0;
    while (!looh_csr_rsp_valid) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 1000) begin
        fail_check($sformatf("register access to %h never answered", addr));
        break;
      end
    end
    rdata = looh_csr_rsp_rdata;
  endtask

  task automatic reg_write(input int addr, input logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_read(input int addr, output logic [31:0] data);
    reg_access(1'b0, addr, '0, data);
  endtask

  task automatic pulse_tick();
    @(posedge clk);
    pm_tick <= 1'b1;
    @(posedge clk);
    pm_tick <= 1'b0;
  endtask

  // CONFIGURATION
  task automatic write_ctx(input int ctx, input bit sub, input am_odu_kind_e kind, input int parent,
                           input logic [15:0] slots);
    for (int b = 0; b < 2; b++) begin
      int first;
      first = 0;
      for (int s = 15; s >= 0; s--) if (slots[s]) first = s;
      @(posedge clk);
      csr_tbl_wr_valid <= 1'b1;
      csr_tbl_wr <= '0;
      csr_tbl_wr.bank <= 1'(b);
      csr_tbl_wr.is_ctx <= 1'b1;
      csr_tbl_wr.index <= CTX_W'(ctx);
      csr_tbl_wr.cfg.enable <= 1'b1;
      csr_tbl_wr.cfg.kind <= kind;
      csr_tbl_wr.cfg.sub <= sub;
      csr_tbl_wr.cfg.parent <= CTX_W'(parent);
      csr_tbl_wr.cfg.carrier_slots <= slots;
      csr_tbl_wr.cfg.slot_count <= SLOT_W'($countones(slots));
      csr_tbl_wr.cfg.first_slot <= SLOT_W'(first);
      @(posedge clk);
      csr_tbl_wr_valid <= 1'b0;
    end
  endtask

  task automatic configure_looh(input int ctx);
    logic [31:0] cfg;
    for (int l = 0; l < LEVELS; l++) begin
      if (MODES[l] != MODE_SOURCE && MODES[l] != MODE_BOTH) continue;
      reg_write(R_TTI_SEL, {12'd0, 4'd0, 3'd0, 1'b0, 1'b0, 3'(l), 1'b0, 7'(ctx)});
      for (int w = 0; w < 16; w++) begin
        reg_write(R_TTI_DATA, {
                  tti_byte(ctx, l, 4 * w),
                  tti_byte(ctx, l, 4 * w + 1),
                  tti_byte(ctx, l, 4 * w + 2),
                  tti_byte(ctx, l, 4 * w + 3)
                  });
      end
    end
    reg_write(R_CTX_CFG + ctx, sub_cfg(MAINT_NONE));
  endtask

  function automatic logic [31:0] sub_cfg(input am_maint_e maint);
    logic [31:0] cfg;
    cfg = '0;
    cfg[0] = 1'b1;
    for (int l = 0; l < LEVELS; l++) cfg[2+2*l+:2] = MODES[l];
    cfg[25:24] = maint;
    return cfg;
  endfunction

  // MAINTENANCE SIGNALS BY COMMAND
  // Each write lands at a random point of a frame. The carrier's levels are all transparent, so
  // the outer tap changes only what the command asks for.
  task automatic carrier_maintenance(input am_maint_e maint);
    int earlier;
    for (int s = 0; s < SUBS; s++) if (SUB_PARENT[s] == MAINT_CARRIER) rx_hold[SUB_CTX[s]] = 1'b1;
    earlier = line_pattern_frames;
    repeat ($urandom_range(3000)) @(posedge clk);
    reg_write(R_CTX_CFG + MAINT_CARRIER, 32'h1 | (32'(maint) << 24));
    run_carrier_frames(MAINT_CARRIER, 6);
    repeat ($urandom_range(3000)) @(posedge clk);
    reg_write(R_CTX_CFG + MAINT_CARRIER, 32'h1);

    // Back in force after 3 good frames and a multiframe start, then a margin for the pacing of
    // the sub-tributary frames
    run_carrier_frames(MAINT_CARRIER, 4 * MAINT_SLOTS);
    for (int s = 0; s < SUBS; s++) if (SUB_PARENT[s] == MAINT_CARRIER) rx_hold[SUB_CTX[s]] = 1'b0;
    $display("RESULT carrier %0d sent %s in %0d whole frames", MAINT_CARRIER, maint.name(),
             line_pattern_frames - earlier);
    if (line_pattern_frames - earlier < 5) begin
      fail_check($sformatf(
                 "carrier %0d: %0d frames in %s",
                 MAINT_CARRIER,
                 line_pattern_frames - earlier,
                 maint.name()
                 ));
    end
  endtask

  task automatic sub_maintenance(input am_maint_e maint);
    int earlier[PORTS];
    for (int p = 0; p < PORTS; p++) earlier[p] = rx_pattern_frames[p][MAINT_SUB];
    repeat ($urandom_range(3000)) @(posedge clk);
    reg_write(R_CTX_CFG + MAINT_SUB, sub_cfg(maint));
    run_sub_frames(3);
    repeat ($urandom_range(3000)) @(posedge clk);
    reg_write(R_CTX_CFG + MAINT_SUB, sub_cfg(MAINT_NONE));
    run_sub_frames(2);
    for (int p = 0; p < PORTS; p++) begin
      $display("RESULT port %0d ctx %0d: %0d whole frames of %s", p, MAINT_SUB,
               rx_pattern_frames[p][MAINT_SUB] - earlier[p], maint.name());
      if (rx_pattern_frames[p][MAINT_SUB] - earlier[p] < 2) begin
        fail_check($sformatf(
                   "port %0d ctx %0d: %0d frames of %s",
                   p,
                   MAINT_SUB,
                   rx_pattern_frames[p][MAINT_SUB] - earlier[p],
                   maint.name()
                   ));
      end
    end
  endtask

  task automatic run_carrier_frames(input int car, input int frames);
    int target;
    target = car_frames[car] + frames;
    while (car_frames[car] < target) @(posedge clk);
  endtask

  // RESULTS
  // Expected counts per sub-tributary, port and level, from the injections alone
  longint expect_bip[SUBS][PORTS][LEVELS];

  task automatic check_counters();
    logic [31:0] v;
    for (int s = 0; s < SUBS; s++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int j = 0; j < 2 * LEVELS; j++) begin
          int l;
          bit bei;
          longint want;
          l = j % LEVELS;
          bei = j >= LEVELS;
          want = bei ? 0 : expect_bip[s][p][l];
          reg_read(R_COUNT + 32 * SUB_CTX[s] + 16 * p + 8 * int'(bei) + l, v);
          checks++;
          if (longint'(v) != want) begin
            fail_check($sformatf(
                       "ctx %0d port %0d level %0d %s count %0d, expected %0d",
                       SUB_CTX[s],
                       p,
                       l,
                       bei ? "BEI" : "BIP-8",
                       v,
                       want
                       ));
          end
        end
        $display(
            "RESULT ctx %0d port %0d: BIP-8 counts PM %0d TCM2 %0d TCM3 %0d, %0d frames, %0d checked",
            SUB_CTX[s], p, expect_bip[s][p][PM], expect_bip[s][p][TCM2], expect_bip[s][p][TCM3],
            rx_frames[p][SUB_CTX[s]], bip_checked[p][SUB_CTX[s]]);
      end
    end
    reg_read(R_ERR, v);
    checks++;
    if (v != 0) fail_check($sformatf("job queue overflow %h", v));
  endtask

  // Wait until every sub-tributary has delivered the given number of further frames on both ports
  task automatic run_sub_frames(input int frames);
    int target[PORTS][SUBS];
    bit done;
    for (int p = 0; p < PORTS; p++)
      for (int s = 0; s < SUBS; s++) target[p][s] = rx_frames[p][SUB_CTX[s]] + frames;
    do begin
      @(posedge clk);
      done = 1'b1;
      for (int p = 0; p < PORTS; p++)
      for (int s = 0; s < SUBS; s++) if (rx_frames[p][SUB_CTX[s]] < target[p][s]) done = 1'b0;
    end while (!done);
  endtask

  initial begin
    bit with_errors;
    if (!$value$plusargs("test=%s", test_name)) test_name = "clean";
    with_errors = test_name == "errors";
    maint_test  = test_name == "maint";
    if (test_name != "clean" && test_name != "errors" && !maint_test) begin
      $fatal(1, "unknown test %s", test_name);
    end
    for (int p = 0; p < PORTS; p++) for (int c = 0; c < CONTEXTS; c++) rx_k[p][c] = -1;
    for (int c = 0; c < CONTEXTS; c++) flip_word_at[c] = -1;
    for (int s = 0; s < SUBS; s++) last_flip_frame[s] = -1000;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // Carriers and sub-tributaries in both banks, then the overhead of every sub-tributary
    write_ctx(ODU3_CARRIER, 1'b0, ODU3, 0, '0);
    write_ctx(ODU2_CARRIER, 1'b0, ODU2, 0, '0);
    for (int s = 0; s < SUBS; s++)
    write_ctx(SUB_CTX[s], 1'b1, SUB_KIND[s], SUB_PARENT[s], SUB_SLOTS[s]);
    for (int s = 0; s < SUBS; s++) configure_looh(SUB_CTX[s]);
    if (maint_test) reg_write(R_CTX_CFG + MAINT_CARRIER, 32'h1);
    repeat (200) @(posedge clk);

    carrier_rate[ODU3_CARRIER] = 0.72;
    carrier_rate[ODU2_CARRIER] = 0.72 * 3662.65 / 14712.68;
    for (int s = 0; s < SUBS; s++) begin
      int c;
      c = SUB_CTX[s];
      client_rate[c] = carrier_rate[SUB_PARENT[s]] * sub_need[s] /
          real'(ODU_WORDS * carrier_slots(SUB_PARENT[s])) * (1.0 + sub_ppm[s] * 1e-6);
      client_on[c] = 1'b1;
    end

    // Settle until every sub-tributary is delineated and monitored on both ports
    run_sub_frames(WARM_FRAMES + 2);

    // Counted interval: errors only inside it, and two whole frames of margin after the last
    pulse_tick();
    if (with_errors) begin
      check_port1_bip = 1'b0;
      client_flip_on = 1'b1;
      line_flip_on = 1'b1;
      run_sub_frames(12);
      client_flip_on = 1'b0;
      line_flip_on   = 1'b0;
      run_sub_frames(3);
      repeat (2000) @(posedge clk);
    end else if (maint_test) begin
      line_check_on = 1'b1;
      carrier_maintenance(MAINT_LCK);
      carrier_maintenance(MAINT_AIS);
      carrier_maintenance(MAINT_OCI);
      sub_maintenance(MAINT_LCK);
      run_sub_frames(12);
      $display("RESULT carrier %0d line: %0d clean frames, %0d in maintenance, %0d partly",
               MAINT_CARRIER, line_clean_frames, line_pattern_frames, line_partial_frames);
      $display("RESULT carrier %0d line: %0d JC checks, %0d position checks", MAINT_CARRIER,
               line_jc_checks, line_position_checks);
      if (line_position_checks == 0) fail_check("no sub-tributary position was checked");
      checks += line_jc_checks + line_position_checks;
    end else begin
      run_sub_frames(15);
    end
    pulse_tick();

    // A line error costs one bit at every sink level of that port, and a client error one bit
    // at the sink level that the tap does not source, on both ports
    for (int s = 0; s < SUBS; s++) begin
      for (int l = 0; l < LEVELS; l++) begin
        if (MODES[l] != MODE_SINK && MODES[l] != MODE_BOTH) continue;
        expect_bip[s][1][l] += line_flips[s];
        if (SUB_CTX[s] == CLIENT_FLIP_CTX && MODES[l] == MODE_SINK) begin
          expect_bip[s][0][l] += client_flips;
          expect_bip[s][1][l] += client_flips;
        end
      end
    end
    if (!maint_test) check_counters();

    // Every line error reached its sub-tributary, and no other word changed
    for (int s = 0; s < SUBS; s++) begin
      int c;
      c = SUB_CTX[s];
      checks++;
      if (rx_diff_bits[0][c] != 0 || rx_diff_bits[1][c] != line_flips[s]) begin
        fail_check($sformatf(
                   "ctx %0d: %0d and %0d bits changed on ports 0 and 1, %0d line errors",
                   c,
                   rx_diff_bits[0][c],
                   rx_diff_bits[1][c],
                   line_flips[s]
                   ));
      end
      if (bip_checked[0][c] < 10)
        fail_check($sformatf("ctx %0d: BIP-8 checked in %0d frames", c, bip_checked[0][c]));
      $display("RESULT ctx %0d: %0d line errors on port 1", c, line_flips[s]);
    end
    if (with_errors) begin
      $display("RESULT client errors on ctx %0d: %0d", CLIENT_FLIP_CTX, client_flips);
      if (client_flips == 0) fail_check("no client error was injected");
      for (int s = 0; s < SUBS; s++)
      if (line_flips[s] == 0) fail_check("a sub-tributary got no line error");
    end
    $display("RESULT %0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end

endmodule
