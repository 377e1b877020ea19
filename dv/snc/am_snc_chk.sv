// Invariants of the protection selectors, bound into am_snc by the testbench.
module am_snc_chk
  import am_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic          [   CTX_W-1:0] visit_ctx_q,
    input logic                         s2_valid_q,
    input logic          [   CTX_W-1:0] s2_ctx_q,
    input am_snc_state_t [CONTEXTS-1:0] state_q,
    input am_snc_cmd_e   [CONTEXTS-1:0] command_q,
    input logic          [CONTEXTS-1:0] snc_sel_port,
    input logic                         snc_csr_evt_valid,
    input am_snc_evt_t                  snc_csr_evt
);

  // SWEEP STAYS IN RANGE
  assert property (@(posedge clk) disable iff (!rst_n) visit_ctx_q < CTX_W'(CONTEXTS))
  else $error("visit of context %0d", visit_ctx_q);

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
      s2_valid_q
  ))
  else $error("selector moved without an event");

  // STORED STATE IS LEGAL AND CONSISTENT
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    assert property (@(posedge clk) disable iff (!rst_n) command_q[c] <= SNC_CMD_MS_W)
    else $error("ctx %0d holds command %0d", c, command_q[c]);

    assert property (@(posedge clk) disable iff (!rst_n)
                     state_q[c].req inside {SNC_REQ_LO, SNC_REQ_SF_P, SNC_REQ_MS_W, SNC_REQ_NR}
                     |-> !state_q[c].sel)
    else $error("ctx %0d on protection under request %0d", c, state_q[c].req);

    assert property (@(posedge clk) disable iff (!rst_n)
                     state_q[c].req inside {SNC_REQ_FS, SNC_REQ_SF, SNC_REQ_MS_P, SNC_REQ_WTR,
                                            SNC_REQ_DNR} |-> state_q[c].sel)
    else $error("ctx %0d on working under request %0d", c, state_q[c].req);

    assert property (@(posedge clk) disable iff (!rst_n)
                     state_q[c].sf != '0 |-> (state_q[c].sf & ~state_q[c].defect) == '0)
    else $error("ctx %0d signal fail without a defect", c);

    assert property (@(posedge clk) disable iff (!rst_n)
                     (state_q[c].holdoff_run & state_q[c].sf) == '0)
    else $error("ctx %0d hold-off running on a declared signal fail", c);
  end

endmodule
