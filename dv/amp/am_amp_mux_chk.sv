// Assertions that the AMP mux head registers and per-context copies match its queues.
module am_amp_mux_chk
  import am_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             pop,
    input logic             copy_issue,
    input logic [CTX_W-1:0] copy_sub,
    input logic             head_valid,
    input logic             head_read,
    input logic [CTX_W-1:0] head_sub,
    input logic             queue_valid,
    input logic             queue_read,
    input logic [CTX_W-1:0] queue_sub
);

  // ENTRY HEAD
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (head_valid == queue_valid));

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && queue_valid |-> (head_read == queue_read) && (head_sub == queue_sub));

  // CONTEXT COPY
  a_copy_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop |-> (copy_issue == (queue_valid && queue_read)));

  a_copy_sub :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop && queue_valid && queue_read |-> (copy_sub == queue_sub));

endmodule
