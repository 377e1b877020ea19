// Protection selectors of every context between the two receive ports.
module am_snc
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // DEFECTS AND FRAME TICK
    input logic        [PORTS-1:0]               ohm_snc_port_sf,
    input logic        [PORTS-1:0][CONTEXTS-1:0] gdm_snc_ctx_sf,
    input am_looh_sf_t [PORTS-1:0][CONTEXTS-1:0] looh_snc_sf,
    input logic                                  gmx_snc_tick,

    // REGISTERS
    input  logic         csr_snc_wr_valid,
    input  am_snc_wr_t   csr_snc_wr,
    input  am_snc_addr_t csr_snc_rd_addr,
    output am_snc_data_t snc_csr_rd_data,

    // SELECTION
    output logic        [CONTEXTS-1:0] snc_sel_port,
    output logic        [CONTEXTS-1:0] snc_ctx_sf,
    output logic                       snc_csr_evt_valid,
    output am_snc_evt_t                snc_csr_evt
);

  localparam logic [CTX_W-1:0] LAST_CTX = CTX_W'(CONTEXTS - 1);
  localparam int unsigned TCM_LEVELS = LEVELS - 1;

  // Register words inside the window
  localparam logic [1:0] REG_CFG = 2'd0;
  localparam logic [1:0] REG_HOLDOFF = 2'd1;
  localparam logic [1:0] REG_WTR = 2'd2;
  localparam logic [1:0] REG_COMMAND = 2'd3;
  localparam logic [1:0] REG_STATUS = 2'd0;
  localparam logic [1:0] REG_WTR_LEFT = 2'd1;

  // SNC_CFG bit layout
  typedef struct packed {
    logic revertive;
    logic [2:0] tcm;
    logic sncp;
  } cfg_t;

  // REQUEST RANKS
  // MS-P and MS-W share one rank, so either replaces the other.
  function automatic logic [3:0] request_rank(input am_snc_req_e req);
    return req == SNC_REQ_MS_W ? 4'(SNC_REQ_MS_P) : 4'(req);
  endfunction

  function automatic logic [3:0] command_rank(input am_snc_cmd_e command);
    case (command)
      SNC_CMD_LO: return 4'(SNC_REQ_LO);
      SNC_CMD_FS: return 4'(SNC_REQ_FS);
      SNC_CMD_MS_P, SNC_CMD_MS_W: return 4'(SNC_REQ_MS_P);
      SNC_CMD_CLEAR: return 4'(SNC_REQ_NR);
      default: return 4'(SNC_REQ_NR);
    endcase
  endfunction

  // REGISTER FILE
  cfg_t [CONTEXTS-1:0] cfg_q;
  logic [CONTEXTS-1:0][SNC_HOLDOFF_W-1:0] holdoff_q;
  logic [CONTEXTS-1:0][SNC_WTR_W-1:0] wtr_q;
  am_snc_cmd_e [CONTEXTS-1:0] command_q;
  am_snc_state_t [CONTEXTS-1:0] state_q;
  logic [CONTEXTS-1:0][PORTS-1:0][SNC_HOLDOFF_W-1:0] holdoff_left_q;
  logic [CONTEXTS-1:0][SNC_WTR_W-1:0] wtr_left_q;

  logic wr_status_half;
  logic [CTX_W-1:0] wr_ctx;
  logic [1:0] wr_reg;
  logic wr_in_range;
  logic wr_cfg;
  logic wr_holdoff;
  logic wr_wtr;
  logic wr_command;
  am_snc_cmd_e wr_command_value;
  logic wr_command_legal;
  logic wr_command_accept;

  assign {wr_status_half, wr_ctx, wr_reg} = csr_snc_wr.addr;
  assign wr_in_range = csr_snc_wr_valid && !wr_status_half && wr_ctx <= LAST_CTX;
  assign wr_cfg = wr_in_range && wr_reg == REG_CFG;
  assign wr_holdoff = wr_in_range && wr_reg == REG_HOLDOFF;
  assign wr_wtr = wr_in_range && wr_reg == REG_WTR;
  assign wr_command = wr_in_range && wr_reg == REG_COMMAND;
  assign wr_command_value = am_snc_cmd_e'(csr_snc_wr.data[2:0]);
  assign wr_command_legal = csr_snc_wr.data[2:0] <= 3'(SNC_CMD_MS_W);

  // A command ranked below the held command or the active request is refused. Clear always
  // passes.
  always_comb begin
    wr_command_accept = 1'b0;
    if (wr_command && wr_command_legal) begin
      wr_command_accept = wr_command_value == SNC_CMD_CLEAR ||
          (command_rank(wr_command_value) >= request_rank(state_q[wr_ctx].req) &&
           command_rank(wr_command_value) >= command_rank(command_q[wr_ctx]));
    end
  end

  // SWEEP
  // One context per cycle, so a context is visited every CONTEXTS cycles and its write-back
  // lands long before its next read.
  logic [CTX_W-1:0] visit_ctx_q;
  logic tick_seen_q;
  logic round_tick_q;
  logic tick_pending;
  logic visit_tick;

  assign tick_pending = tick_seen_q || gmx_snc_tick;
  assign visit_tick   = visit_ctx_q == '0 ? tick_pending : round_tick_q;

  // Ticks are at least one ODU4 frame apart, far longer than a round, so a round counts at most
  // one and every context counts it in the same round.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visit_ctx_q  <= '0;
      tick_seen_q  <= 1'b0;
      round_tick_q <= 1'b0;
    end else begin
      visit_ctx_q <= visit_ctx_q == LAST_CTX ? '0 : visit_ctx_q + CTX_W'(1'b1);
      if (visit_ctx_q == '0) begin
        round_tick_q <= tick_pending;
        tick_seen_q  <= 1'b0;
      end else begin
        tick_seen_q <= tick_pending;
      end
    end
  end

  // RAW DEFECTS
  logic [PORTS-1:0][CONTEXTS-1:0] defect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defect_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned c = 0; c < CONTEXTS; c++) begin
          logic overhead_fail;
          overhead_fail = looh_snc_sf[p][c].pm_sf;
          if (cfg_q[c].sncp) begin
            overhead_fail = 1'b0;
            for (int unsigned t = 0; t < TCM_LEVELS; t++) begin
              if (cfg_q[c].tcm == 3'(t + 1) && looh_snc_sf[p][c].tcm_tsf[t]) begin
                overhead_fail = 1'b1;
              end
            end
          end
          defect_q[p][c] <= ohm_snc_port_sf[p] || gdm_snc_ctx_sf[p][c] || overhead_fail;
        end
      end
    end
  end

  // READ STAGE
  logic s1_valid_q;
  logic [CTX_W-1:0] s1_ctx_q;
  logic s1_tick_q;
  logic [PORTS-1:0] s1_defect_q;
  am_snc_state_t s1_state_q;
  logic [PORTS-1:0][SNC_HOLDOFF_W-1:0] s1_holdoff_left_q;
  logic [SNC_WTR_W-1:0] s1_wtr_left_q;
  am_snc_cmd_e s1_command_q;
  logic s1_revertive_q;
  logic [SNC_HOLDOFF_W-1:0] s1_holdoff_q;
  logic [SNC_WTR_W-1:0] s1_wtr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_ctx_q <= '0;
      s1_tick_q <= 1'b0;
      s1_defect_q <= '0;
      s1_state_q <= '0;
      s1_holdoff_left_q <= '0;
      s1_wtr_left_q <= '0;
      s1_command_q <= SNC_CMD_CLEAR;
      s1_revertive_q <= 1'b0;
      s1_holdoff_q <= '0;
      s1_wtr_q <= '0;
    end else begin
      s1_valid_q <= 1'b1;
      s1_ctx_q   <= visit_ctx_q;
      s1_tick_q  <= visit_tick;
      for (int unsigned p = 0; p < PORTS; p++) begin
        s1_defect_q[p] <= defect_q[p][visit_ctx_q];
      end
      s1_state_q <= state_q[visit_ctx_q];
      s1_holdoff_left_q <= holdoff_left_q[visit_ctx_q];
      s1_wtr_left_q <= wtr_left_q[visit_ctx_q];
      s1_command_q <= command_q[visit_ctx_q];
      s1_revertive_q <= cfg_q[visit_ctx_q].revertive;
      s1_holdoff_q <= holdoff_q[visit_ctx_q];
      s1_wtr_q <= wtr_q[visit_ctx_q];
    end
  end

  // EVALUATE STAGE
  am_snc_state_t eval_state;
  logic [PORTS-1:0][SNC_HOLDOFF_W-1:0] eval_holdoff_left;
  logic [SNC_WTR_W-1:0] eval_wtr_left;
  logic eval_drop;
  logic eval_switched;

  am_snc_eval u_eval (
      .tick             (s1_tick_q),
      .defect           (s1_defect_q),
      .state            (s1_state_q),
      .holdoff_left     (s1_holdoff_left_q),
      .wtr_left         (s1_wtr_left_q),
      .command          (s1_command_q),
      .revertive        (s1_revertive_q),
      .holdoff          (s1_holdoff_q),
      .wtr              (s1_wtr_q),
      .state_next       (eval_state),
      .holdoff_left_next(eval_holdoff_left),
      .wtr_left_next    (eval_wtr_left),
      .drop             (eval_drop),
      .switched         (eval_switched)
  );

  logic s2_valid_q;
  logic [CTX_W-1:0] s2_ctx_q;
  am_snc_state_t s2_state_q;
  logic [PORTS-1:0][SNC_HOLDOFF_W-1:0] s2_holdoff_left_q;
  logic [SNC_WTR_W-1:0] s2_wtr_left_q;
  logic s2_drop_q;
  am_snc_cmd_e s2_command_q;
  logic s2_switched_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_state_q <= '0;
      s2_holdoff_left_q <= '0;
      s2_wtr_left_q <= '0;
      s2_drop_q <= 1'b0;
      s2_command_q <= SNC_CMD_CLEAR;
      s2_switched_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_ctx_q <= s1_ctx_q;
      s2_state_q <= eval_state;
      s2_holdoff_left_q <= eval_holdoff_left;
      s2_wtr_left_q <= eval_wtr_left;
      s2_drop_q <= s1_valid_q && eval_drop;
      s2_command_q <= s1_command_q;
      s2_switched_q <= s1_valid_q && eval_switched;
    end
  end

  // WRITE-BACK STAGE AND REGISTER WRITES
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    localparam logic [CTX_W-1:0] CTX_ID = CTX_W'(c);
    logic visit_here;
    logic write_here;

    assign visit_here = s2_valid_q && s2_ctx_q == CTX_ID;
    assign write_here = wr_ctx == CTX_ID;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cfg_q[c] <= '0;
        holdoff_q[c] <= '0;
        wtr_q[c] <= SNC_WTR_RESET;
        command_q[c] <= SNC_CMD_CLEAR;
        state_q[c] <= '0;
        holdoff_left_q[c] <= '0;
        wtr_left_q[c] <= '0;
      end else begin
        if (wr_cfg && write_here) begin
          cfg_q[c] <= csr_snc_wr.data[4:0];
        end
        if (wr_holdoff && write_here) begin
          holdoff_q[c] <= csr_snc_wr.data[SNC_HOLDOFF_W-1:0];
        end
        if (wr_wtr && write_here) begin
          wtr_q[c] <= csr_snc_wr.data[SNC_WTR_W-1:0];
        end

        // A drop removes only the command that the visit read.
        if (wr_command_accept && write_here) begin
          command_q[c] <= wr_command_value;
        end else if (visit_here && s2_drop_q && command_q[c] == s2_command_q) begin
          command_q[c] <= SNC_CMD_CLEAR;
        end

        if (visit_here) begin
          state_q[c] <= s2_state_q;
          holdoff_left_q[c] <= s2_holdoff_left_q;
          wtr_left_q[c] <= s2_wtr_left_q;
        end
      end
    end

    assign snc_sel_port[c] = state_q[c].sel;
    assign snc_ctx_sf[c]   = defect_q[state_q[c].sel][c];
  end

  assign snc_csr_evt_valid = s2_switched_q;
  assign snc_csr_evt.ctx   = s2_ctx_q;

  // READ DATA
  // The register block registers this word, so the context multiplexer has a cycle of its own.
  logic rd_status_half;
  logic [CTX_W-1:0] rd_ctx;
  logic [1:0] rd_reg;
  am_snc_state_t rd_state;
  cfg_t rd_cfg;

  assign {rd_status_half, rd_ctx, rd_reg} = csr_snc_rd_addr;
  assign rd_state = state_q[rd_ctx];
  assign rd_cfg = cfg_q[rd_ctx];

  always_comb begin
    snc_csr_rd_data = '0;
    if (rd_ctx <= LAST_CTX) begin
      case ({
        rd_status_half, rd_reg
      })
        {1'b0, REG_CFG} : snc_csr_rd_data = AXIL_DATA_W'(rd_cfg);
        {1'b0, REG_HOLDOFF} : snc_csr_rd_data = AXIL_DATA_W'(holdoff_q[rd_ctx]);
        {1'b0, REG_WTR} : snc_csr_rd_data = AXIL_DATA_W'(wtr_q[rd_ctx]);
        {1'b0, REG_COMMAND} : snc_csr_rd_data = AXIL_DATA_W'(command_q[rd_ctx]);
        {
          1'b1, REG_STATUS
        } : begin
          snc_csr_rd_data = {
            20'd0,
            rd_state.holdoff_run,
            rd_state.defect,
            rd_state.sf,
            rd_state.req == SNC_REQ_WTR,
            rd_state.sel,
            rd_state.req
          };
        end
        {1'b1, REG_WTR_LEFT} : snc_csr_rd_data = AXIL_DATA_W'(wtr_left_q[rd_ctx]);
        default: ;
      endcase
    end
  end

endmodule
