// Pending-count and read checks of the context counters, bound from the testbench.
module am_csr_counters_chk
  import am_pkg::*;
#(
    parameter int unsigned CTX_COUNTERS = 4,
    parameter int unsigned PENDING_W = 4,
    parameter int unsigned ROW_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic pm_tick_q,
    input logic live_next,
    input logic pick_valid,
    input logic pick_set,
    input logic [ROW_W-1:0] pick_row,
    input logic [1:0][CONTEXTS-1:0][CTX_COUNTERS-1:0][PENDING_W-1:0] pending_q,
    input logic [CONTEXTS-1:0][CTX_COUNTERS-1:0][1:0] step,
    input logic ctx_rd_start,
    input logic rd_waiting_q,
    input logic ctx_rd_done
);

  // PENDING COUNTS
  // In a tick cycle the counting set starts from zero.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        for (int unsigned k = 0; k < CTX_COUNTERS; k++) begin
          logic taken;
          int unsigned base;
          taken = pick_valid && pick_set == live_next && int'(pick_row) == c / 2;
          base  = taken || pm_tick_q ? 0 : int'(pending_q[live_next][c][k]);
          assert (base + int'(step[c][k]) < (1 << PENDING_W))
          else $error("pending count of context %0d counter %0d overflows", c, k);
        end
      end
    end
  end

  // READS
  assert property (@(posedge clk) disable iff (!rst_n) ctx_rd_start |-> !rd_waiting_q)
  else $error("counter read started while another waits");

  assert property (@(posedge clk) disable iff (!rst_n) ctx_rd_start |-> ##[3:40] ctx_rd_done)
  else $error("counter read not answered within 40 cycles");

endmodule
