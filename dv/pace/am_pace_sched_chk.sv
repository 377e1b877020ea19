// Output FIFO bound inside the scheduler.
module am_pace_sched_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] fifo_count_q,
    input logic head_valid_q,
    input logic [3:0] out_credit_q
);

  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_count_q + 4'(head_valid_q) + out_credit_q <= 4'd8)
  else $error("egress queue credit lost");

endmodule
