// Queue and handshake checks of the SRAM counter banks, bound from the testbench.
module am_cnt_sram_chk #(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic inc_valid,
    input logic pop,
    input logic [COUNT_W-1:0] count_q,
    input logic rd_valid,
    input logic rd_ready,
    input logic rd_snapshot,
    input logic rd_data_valid,
    input logic ram_enable,
    input logic ram_write,
    input logic s2_write_q,
    input logic read_go,
    input logic head_go
);

  // QUEUE
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(inc_valid && count_q == COUNT_W'(QUEUE_DEPTH) && !pop))
  else $error("increment request met a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_W'(QUEUE_DEPTH))
  else $error("queue count above its depth");

  // RAM PORT
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({s2_write_q, read_go, head_go}))
  else $error("two RAM accesses in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_enable)
  else $error("RAM write without enable");

  // READS
  assert property (@(posedge clk) disable iff (!rst_n)
                   rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_snapshot
  ))
  else $error("read request withdrawn before it was served");

  assert property (@(posedge clk) disable iff (!rst_n) rd_ready |-> ##2 rd_data_valid)
  else $error("read data not two cycles after the read was served");

  assert property (@(posedge clk) disable iff (!rst_n) rd_data_valid |-> $past(rd_ready, 2))
  else $error("read data without a served read");

endmodule
