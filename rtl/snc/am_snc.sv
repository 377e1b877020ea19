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
    output logic         snc_csr_wr_ready,
    input  logic         csr_snc_rd_valid,
    input  am_snc_addr_t csr_snc_rd_addr,
    output logic         snc_csr_rd_valid,
    output am_snc_data_t snc_csr_rd_data,

    // SELECTION
    output logic        [CONTEXTS-1:0] snc_sel_port,
    output logic        [CONTEXTS-1:0] snc_ctx_sf,
    output logic                       snc_csr_evt_valid,
    output am_snc_evt_t                snc_csr_evt
);

  localparam logic [CTX_W-1:0] LAST_CTX = CTX_W'(CONTEXTS - 1);
  localparam int unsigned TCM_LEVELS = LEVELS - 1;
  localparam int unsigned RAM_DEPTH = 256;
  localparam int unsigned RAM_WIDTH = 256;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int unsigned DATA_W = SNC_WTR_W;  // widest register field
  localparam int unsigned SPACING_W = 2;
  localparam logic [SPACING_W-1:0] REG_SPACING = SPACING_W'(3);  // visits between register slots

  // Register words inside the window
  localparam logic [1:0] REG_CFG = 2'd0;
  localparam logic [1:0] REG_HOLDOFF = 2'd1;
  localparam logic [1:0] REG_WTR = 2'd2;
  localparam logic [1:0] REG_COMMAND = 2'd3;
  localparam logic [1:0] REG_STATUS = 2'd0;
  localparam logic [1:0] REG_WTR_LEFT = 2'd1;

  localparam am_snc_row_t ROW_RESET = '{
      revertive: 1'b0,
      holdoff: '0,
      wtr: SNC_WTR_RESET,
      command: SNC_CMD_CLEAR,
      state: '0,
      holdoff_left: '0,
      wtr_left: '0
  };

  // Defect source of a context, the low bits of SNC_CFG
  typedef struct packed {
    logic [2:0] tcm;
    logic sncp;
  } source_t;

  typedef enum logic [1:0] {
    OP_VISIT = 2'd0,
    OP_WRITE = 2'd1,
    OP_READ  = 2'd2
  } op_e;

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

  // REGISTER REQUESTS
  // A write or read waits in its own holding register for a register slot of the sweep.
  logic wr_status_half;
  logic [CTX_W-1:0] wr_ctx;
  logic [1:0] wr_reg;
  logic wr_in_range;
  logic rd_status_half;
  logic [CTX_W-1:0] rd_ctx;
  logic [1:0] rd_reg;
  logic rd_in_range;
  logic rd_blank;

  assign {wr_status_half, wr_ctx, wr_reg} = csr_snc_wr.addr;
  assign wr_in_range = csr_snc_wr_valid && !wr_status_half && wr_ctx <= LAST_CTX;
  assign {rd_status_half, rd_ctx, rd_reg} = csr_snc_rd_addr;
  assign rd_in_range = csr_snc_rd_valid && ctx_valid(rd_ctx);
  assign rd_blank = csr_snc_rd_valid && !ctx_valid(rd_ctx);

  logic wr_take;
  logic wr_pending_q;
  logic [CTX_W-1:0] wr_ctx_q;
  logic [1:0] wr_reg_q;
  logic [DATA_W-1:0] wr_data_q;
  logic rd_pending_q;
  logic [CTX_W-1:0] rd_ctx_q;
  logic [2:0] rd_word_q;
  logic read_first_q;  // the waiting read arrived before the waiting write
  logic reg_slot;
  logic reg_write_slot;

  assign snc_csr_wr_ready = !wr_pending_q;
  assign wr_take = wr_in_range && snc_csr_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pending_q <= 1'b0;
      wr_ctx_q <= '0;
      wr_reg_q <= '0;
      wr_data_q <= '0;
      rd_pending_q <= 1'b0;
      rd_ctx_q <= '0;
      rd_word_q <= '0;
      read_first_q <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_pending_q <= 1'b1;
        wr_ctx_q <= wr_ctx;
        wr_reg_q <= wr_reg;
        wr_data_q <= csr_snc_wr.data[DATA_W-1:0];
      end else if (reg_write_slot) begin
        wr_pending_q <= 1'b0;
      end

      if (rd_in_range) begin
        rd_pending_q <= 1'b1;
        rd_ctx_q <= rd_ctx;
        rd_word_q <= {rd_status_half, rd_reg};
        read_first_q <= !(wr_pending_q && !reg_write_slot) && !wr_take;
      end else if (reg_slot && !reg_write_slot) begin
        rd_pending_q <= 1'b0;
      end else if (reg_write_slot) begin
        read_first_q <= 1'b1;
      end
    end
  end

  // SLOTS
  // The RAM has one port, so the cycles alternate between a read that starts an operation and
  // the write-back of the operation started three cycles earlier. An operation is a visit of the
  // sweep or a register access, and a register access takes a slot only after three visits.
  // A waiting read and write go in the order they arrived, so neither passes the other and
  // neither can hold the other off.
  logic slot_read_q;
  logic [CTX_W-1:0] visit_ctx_q;
  logic [SPACING_W-1:0] visits_since_reg_q;
  logic visit_slot;
  op_e issue_op;
  logic [CTX_W-1:0] issue_ctx;

  assign reg_slot = slot_read_q && (wr_pending_q || rd_pending_q) &&
      visits_since_reg_q == REG_SPACING;
  assign reg_write_slot = reg_slot && wr_pending_q && !(rd_pending_q && read_first_q);
  assign visit_slot = slot_read_q && !reg_slot;

  always_comb begin
    issue_op  = OP_VISIT;
    issue_ctx = visit_ctx_q;
    if (reg_write_slot) begin
      issue_op  = OP_WRITE;
      issue_ctx = wr_ctx_q;
    end else if (reg_slot) begin
      issue_op  = OP_READ;
      issue_ctx = rd_ctx_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_read_q <= 1'b1;
      visit_ctx_q <= '0;
      visits_since_reg_q <= REG_SPACING;
    end else begin
      slot_read_q <= !slot_read_q;
      if (visit_slot) begin
        visit_ctx_q <= visit_ctx_q == LAST_CTX ? '0 : visit_ctx_q + CTX_W'(1'b1);
        if (visits_since_reg_q != REG_SPACING) begin
          visits_since_reg_q <= visits_since_reg_q + SPACING_W'(1'b1);
        end
      end else if (reg_slot) begin
        visits_since_reg_q <= '0;
      end
    end
  end

  // FRAME TICKS
  // Every context holds a tick until its next visit counts it. Ticks are at least 478 cycles
  // apart and a context is visited at least every 214 cycles, so none is lost.
  logic [CONTEXTS-1:0] tick_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_pending_q <= '0;
    end else if (gmx_snc_tick) begin
      tick_pending_q <= '1;
    end else if (visit_slot) begin
      tick_pending_q[ctx_index(visit_ctx_q)] <= 1'b0;
    end
  end

  // RAW DEFECTS
  source_t [CONTEXTS-1:0] source_q;
  logic [PORTS-1:0][CONTEXTS-1:0] defect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defect_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PORTS; p++) begin
        for (int unsigned c = 0; c < CONTEXTS; c++) begin
          logic overhead_fail;
          overhead_fail = looh_snc_sf[p][c].pm_sf;
          if (source_q[c].sncp) begin
            overhead_fail = 1'b0;
            for (int unsigned t = 0; t < TCM_LEVELS; t++) begin
              if (source_q[c].tcm == 3'(t + 1) && looh_snc_sf[p][c].tcm_tsf[t]) begin
                overhead_fail = 1'b1;
              end
            end
          end
          defect_q[p][c] <= ohm_snc_port_sf[p] || gdm_snc_ctx_sf[p][c] || overhead_fail;
        end
      end
    end
  end

  // ROW RAM
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [RAM_WIDTH-1:0] ram_wdata;
  logic [RAM_WIDTH-1:0] ram_rdata;
  logic s2_write_q;
  logic [CTX_W-1:0] s2_ctx_q;
  am_snc_row_t s2_row_q;

  assign ram_en = slot_read_q || s2_write_q;
  assign ram_we = !slot_read_q;
  assign ram_addr = RAM_ADDR_W'(slot_read_q ? issue_ctx : s2_ctx_q);
  assign ram_wdata = RAM_WIDTH'(s2_row_q);

  am_ram_sp #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_rows (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(ram_wdata),
      .ram_rdata(ram_rdata)
  );

  // ISSUE STAGE
  logic s0_valid_q;
  op_e s0_op_q;
  logic [CTX_W-1:0] s0_ctx_q;
  logic s0_tick_q;
  logic [2:0] s0_word_q;
  logic [DATA_W-1:0] s0_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid_q <= 1'b0;
      s0_op_q <= OP_VISIT;
      s0_ctx_q <= '0;
      s0_tick_q <= 1'b0;
      s0_word_q <= '0;
      s0_data_q <= '0;
    end else begin
      s0_valid_q <= slot_read_q;
      if (slot_read_q) begin
        s0_op_q   <= issue_op;
        s0_ctx_q  <= issue_ctx;
        s0_tick_q <= visit_slot && tick_pending_q[ctx_index(visit_ctx_q)];
        s0_word_q <= reg_write_slot ? {1'b0, wr_reg_q} : rd_word_q;
        s0_data_q <= wr_data_q;
      end
    end
  end

  // READ STAGE
  // The row comes from the RAM, from the write-back of the operation just ahead when it names
  // the same context, or as reset values while the context's valid bit is clear.
  logic [CONTEXTS-1:0] row_valid_q;
  am_snc_row_t ram_row;
  logic s1_valid_q;
  op_e s1_op_q;
  logic [CTX_W-1:0] s1_ctx_q;
  logic s1_tick_q;
  logic [2:0] s1_word_q;
  logic [DATA_W-1:0] s1_data_q;
  logic [PORTS-1:0] s1_defect_q;
  am_snc_row_t s1_row_q;

  assign ram_row = am_snc_row_t'(ram_rdata[$bits(am_snc_row_t)-1:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_op_q <= OP_VISIT;
      s1_ctx_q <= '0;
      s1_tick_q <= 1'b0;
      s1_word_q <= '0;
      s1_data_q <= '0;
      s1_defect_q <= '0;
      s1_row_q <= ROW_RESET;
    end else begin
      s1_valid_q <= s0_valid_q;
      if (s0_valid_q) begin
        s1_op_q   <= s0_op_q;
        s1_ctx_q  <= s0_ctx_q;
        s1_tick_q <= s0_tick_q;
        s1_word_q <= s0_word_q;
        s1_data_q <= s0_data_q;
        for (int unsigned p = 0; p < PORTS; p++) begin
          s1_defect_q[p] <= defect_q[p][ctx_index(s0_ctx_q)];
        end
        if (s2_write_q && s2_ctx_q == s0_ctx_q) begin
          s1_row_q <= s2_row_q;
        end else if (row_valid_q[ctx_index(s0_ctx_q)]) begin
          s1_row_q <= ram_row;
        end else begin
          s1_row_q <= ROW_RESET;
        end
      end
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
      .state            (s1_row_q.state),
      .holdoff_left     (s1_row_q.holdoff_left),
      .wtr_left         (s1_row_q.wtr_left),
      .command          (s1_row_q.command),
      .revertive        (s1_row_q.revertive),
      .holdoff          (s1_row_q.holdoff),
      .wtr              (s1_row_q.wtr),
      .state_next       (eval_state),
      .holdoff_left_next(eval_holdoff_left),
      .wtr_left_next    (eval_wtr_left),
      .drop             (eval_drop),
      .switched         (eval_switched)
  );

  am_snc_row_t visit_row;

  always_comb begin
    visit_row = s1_row_q;
    visit_row.state = eval_state;
    visit_row.holdoff_left = eval_holdoff_left;
    visit_row.wtr_left = eval_wtr_left;
    if (eval_drop) begin
      visit_row.command = SNC_CMD_CLEAR;
    end
  end

  // Register write into the row. A command ranked below the held command or the active request
  // is refused. Clear always passes.
  am_snc_cmd_e command_value;
  logic command_legal;
  logic command_accept;
  am_snc_row_t write_row;

  assign command_value = am_snc_cmd_e'(s1_data_q[2:0]);
  assign command_legal = s1_data_q[2:0] <= 3'(SNC_CMD_MS_W);
  assign command_accept = command_legal && (command_value == SNC_CMD_CLEAR || (command_rank(
      command_value
  ) >= request_rank(
      s1_row_q.state.req
  ) && command_rank(
      command_value
  ) >= command_rank(
      s1_row_q.command
  )));

  always_comb begin
    write_row = s1_row_q;
    case (s1_word_q[1:0])
      REG_CFG: write_row.revertive = s1_data_q[4];
      REG_HOLDOFF: write_row.holdoff = s1_data_q[SNC_HOLDOFF_W-1:0];
      REG_WTR: write_row.wtr = s1_data_q[SNC_WTR_W-1:0];
      default: begin
        if (command_accept) begin
          write_row.command = command_value;
        end
      end
    endcase
  end

  // Register read from the row
  am_snc_data_t read_word;

  always_comb begin
    read_word = '0;
    case (s1_word_q)
      {
        1'b0, REG_CFG
      } :
      read_word = AXIL_DATA_W'({s1_row_q.revertive, source_q[ctx_index(s1_ctx_q)]});
      {1'b0, REG_HOLDOFF} : read_word = AXIL_DATA_W'(s1_row_q.holdoff);
      {1'b0, REG_WTR} : read_word = AXIL_DATA_W'(s1_row_q.wtr);
      {1'b0, REG_COMMAND} : read_word = AXIL_DATA_W'(s1_row_q.command);
      {
        1'b1, REG_STATUS
      } : begin
        read_word = {
          20'd0,
          s1_row_q.state.holdoff_run,
          s1_row_q.state.defect,
          s1_row_q.state.sf,
          s1_row_q.state.req == SNC_REQ_WTR,
          s1_row_q.state.sel,
          s1_row_q.state.req
        };
      end
      {1'b1, REG_WTR_LEFT} : read_word = AXIL_DATA_W'(s1_row_q.wtr_left);
      default: ;
    endcase
  end

  // WRITE-BACK STAGE
  logic s1_visit;
  logic s1_write;
  logic s1_read;
  logic s2_visit_q;
  logic s2_switched_q;
  logic rd_valid_q;
  am_snc_data_t rd_data_q;

  assign s1_visit = s1_valid_q && s1_op_q == OP_VISIT;
  assign s1_write = s1_valid_q && s1_op_q == OP_WRITE;
  assign s1_read  = s1_valid_q && s1_op_q == OP_READ;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_write_q <= 1'b0;
      s2_visit_q <= 1'b0;
      s2_ctx_q <= '0;
      s2_row_q <= ROW_RESET;
      s2_switched_q <= 1'b0;
      rd_valid_q <= 1'b0;
      rd_data_q <= '0;
    end else begin
      s2_write_q <= s1_visit || s1_write;
      s2_visit_q <= s1_visit;
      s2_switched_q <= s1_visit && eval_switched;
      if (s1_valid_q) begin
        s2_ctx_q <= s1_ctx_q;
      end
      if (s1_visit) begin
        s2_row_q <= visit_row;
      end else if (s1_write) begin
        s2_row_q <= write_row;
      end

      // A blank read (context 80 to 127) cannot meet a read in the pipeline, because the
      // register block waits for each answer.
      rd_valid_q <= s1_read || rd_blank;
      if (s1_read) begin
        rd_data_q <= read_word;
      end else if (rd_blank) begin
        rd_data_q <= '0;
      end
    end
  end

  assign snc_csr_rd_valid  = rd_valid_q;
  assign snc_csr_rd_data   = rd_data_q;
  assign snc_csr_evt_valid = s2_switched_q;
  assign snc_csr_evt.ctx   = s2_ctx_q;

  // PER-CONTEXT FLOPS
  // The defect source changes when its register write leaves the evaluate stage, so a read
  // behind it sees the new value. The selected port moves with the write-back of its visit.
  logic [CONTEXTS-1:0] sel_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    localparam logic [CTX_W-1:0] CTX_ID = CTX_W'(c);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        source_q[c] <= '0;
        sel_q[c] <= 1'b0;
        row_valid_q[c] <= 1'b0;
      end else begin
        if (s1_write && s1_ctx_q == CTX_ID && s1_word_q[1:0] == REG_CFG) begin
          source_q[c] <= s1_data_q[3:0];
        end
        if (s2_visit_q && s2_ctx_q == CTX_ID) begin
          sel_q[c] <= s2_row_q.state.sel;
        end
        if (s2_write_q && s2_ctx_q == CTX_ID) begin
          row_valid_q[c] <= 1'b1;
        end
      end
    end

    assign snc_sel_port[c] = sel_q[c];
    assign snc_ctx_sf[c]   = defect_q[sel_q[c]][c];
  end

endmodule
