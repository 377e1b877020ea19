// Invariants of the protection selectors, bound into am_snc by the testbench.
module am_snc_chk
  import am_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic        [   CTX_W-1:0] visit_ctx_q,
    input logic                       slot_read_q,
    input logic                       visit_slot,
    input logic                       reg_slot,
    input logic                       ram_en,
    input logic                       ram_we,
    input logic                       s0_valid_q,
    input logic        [   CTX_W-1:0] s0_ctx_q,
    input logic                       s2_write_q,
    input logic                       s2_visit_q,
    input logic        [   CTX_W-1:0] s2_ctx_q,
    input am_snc_row_t                s2_row_q,
    input logic                       wr_pending_q,
    input logic                       rd_pending_q,
    input logic                       csr_snc_wr_valid,
    input am_snc_wr_t                 csr_snc_wr,
    input logic                       snc_csr_wr_ready,
    input logic                       csr_snc_rd_valid,
    input logic                       snc_csr_rd_valid,
    input logic        [CONTEXTS-1:0] snc_sel_port,
    input logic                       snc_csr_evt_valid,
    input am_snc_evt_t                snc_csr_evt
);

  // Longest gap between two visits of one context, and longest wait of a register access
  localparam int unsigned ROUND_LIMIT = 214;
  localparam int unsigned REG_WAIT_LIMIT = 16;  // one access of the other kind goes first

  // SWEEP STAYS IN RANGE
  assert property (@(posedge clk) disable iff (!rst_n) visit_ctx_q < CTX_W'(CONTEXTS))
  else $error("visit of context %0d", visit_ctx_q);

  // ONE PORT OF THE RAM
  // Reads start operations in read cycles and write-backs take the cycles between them.
  assert property (@(posedge clk) disable iff (!rst_n) ram_en && ram_we |-> !slot_read_q)
  else $error("RAM write in a read cycle");

  assert property (@(posedge clk) disable iff (!rst_n) s2_write_q |-> !slot_read_q)
  else $error("write-back due in a read cycle");

  assert property (@(posedge clk) disable iff (!rst_n) slot_read_q |-> visit_slot != reg_slot)
  else $error("read cycle without exactly one operation");

  // REGISTER HANDSHAKES
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_snc_wr_valid && !snc_csr_wr_ready |=> csr_snc_wr_valid && $stable(
      csr_snc_wr
  ))
  else $error("register write dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) csr_snc_rd_valid |-> !rd_pending_q)
  else $error("register read while another waits");

  // A read is answered exactly once, so a response needs a request that has not been answered.
  logic rd_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_open_q <= 1'b0;
    else if (csr_snc_rd_valid) rd_open_q <= 1'b1;
    else if (snc_csr_rd_valid) rd_open_q <= 1'b0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) snc_csr_rd_valid |-> rd_open_q)
  else $error("register read answered twice or unasked");

  // WAITS ARE BOUNDED
  int unsigned wr_wait_q;
  int unsigned rd_wait_q;
  int unsigned visit_gap_q[CONTEXTS];
  logic [CONTEXTS-1:0] visited_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wait_q <= 0;
      rd_wait_q <= 0;
      visited_q <= '0;
      foreach (visit_gap_q[c]) visit_gap_q[c] <= 0;
    end else begin
      wr_wait_q <= wr_pending_q ? wr_wait_q + 1 : 0;
      rd_wait_q <= rd_pending_q ? rd_wait_q + 1 : 0;
      foreach (visit_gap_q[c]) begin
        if (visit_slot && visit_ctx_q == CTX_W'(c)) begin
          visit_gap_q[c] <= 1;
          visited_q[c]   <= 1'b1;
        end else begin
          visit_gap_q[c] <= visit_gap_q[c] + 1;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) wr_wait_q <= REG_WAIT_LIMIT)
  else $error("register write waited %0d cycles", wr_wait_q);

  assert property (@(posedge clk) disable iff (!rst_n) rd_wait_q <= REG_WAIT_LIMIT)
  else $error("register read waited %0d cycles", rd_wait_q);

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_gap
    assert property (@(posedge clk) disable iff (!rst_n) visit_gap_q[c] <= ROUND_LIMIT)
    else $error("ctx %0d not visited for %0d cycles", c, visit_gap_q[c]);
  end

  // ONE SELECTOR MOVES AT A TIME, AND ONLY WITH ITS EVENT
  // The history is valid from the second cycle after reset.
  logic history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) history_q <= 1'b0;
    else history_q <= 1'b1;
  end

  assert property (@(posedge clk) disable iff (!rst_n) history_q && snc_sel_port != $past(
      snc_sel_port
  ) |-> $onehot(
      snc_sel_port ^ $past(snc_sel_port)
  ))
  else $error("more than one selector moved in a cycle");

  logic evt_valid_q;
  logic [CTX_W-1:0] evt_ctx_q;
  logic [CONTEXTS-1:0] sel_port_q;

  always_ff @(posedge clk) begin
    evt_valid_q <= snc_csr_evt_valid;
    evt_ctx_q   <= snc_csr_evt.ctx;
    sel_port_q  <= snc_sel_port;
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   history_q && evt_valid_q |-> snc_sel_port[evt_ctx_q] != sel_port_q[evt_ctx_q])
  else $error("switch event without a move");

  assert property (@(posedge clk) disable iff (!rst_n) history_q && snc_sel_port != $past(
      snc_sel_port
  ) |-> $past(
      snc_csr_evt_valid
  ) && $past(
      s2_visit_q
  ))
  else $error("selector moved without an event");

  // WRITTEN ROWS ARE LEGAL AND CONSISTENT
  assert property (@(posedge clk) disable iff (!rst_n) s2_write_q |-> s2_row_q.command <= SNC_CMD_MS_W)
  else $error("ctx %0d written with command %0d", s2_ctx_q, s2_row_q.command);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_write_q && s2_row_q.state.req inside {SNC_REQ_LO, SNC_REQ_SF_P, SNC_REQ_MS_W,
                                                            SNC_REQ_NR} |-> !s2_row_q.state.sel)
  else $error("ctx %0d on protection under request %0d", s2_ctx_q, s2_row_q.state.req);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_write_q && s2_row_q.state.req inside {SNC_REQ_FS, SNC_REQ_SF, SNC_REQ_MS_P,
                                                            SNC_REQ_WTR, SNC_REQ_DNR}
                   |-> s2_row_q.state.sel)
  else $error("ctx %0d on working under request %0d", s2_ctx_q, s2_row_q.state.req);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_write_q |-> (s2_row_q.state.sf & ~s2_row_q.state.defect) == '0)
  else $error("ctx %0d signal fail without a defect", s2_ctx_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_write_q |-> (s2_row_q.state.holdoff_run & s2_row_q.state.sf) == '0)
  else $error("ctx %0d hold-off running on a declared signal fail", s2_ctx_q);

  // The selected port of a context always equals the one in its stored state.
  assert property (@(posedge clk) disable iff (!rst_n)
                   s2_write_q && !s2_visit_q |-> snc_sel_port[s2_ctx_q] == s2_row_q.state.sel)
  else $error("register write changed the selected port of ctx %0d", s2_ctx_q);

  // OPERATIONS THAT MEET
  cov_snc_row_forward :
  cover property (@(posedge clk) disable iff (!rst_n) s0_valid_q && s2_write_q && s0_ctx_q == s2_ctx_q);

endmodule
