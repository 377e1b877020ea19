// One ingress staging queue behind the writer's room check, for the queue depth proof.
module am_tbuf_queue_formal
  import am_pkg::*;
  import am_tbuf_pkg::*;
(
    input logic clk,

    input logic                          free_rst_n,
    input logic                          free_accept,     // writer offers a word
    input logic                          free_this_bank,
    input logic                          free_read,       // mapper read of this bank, never refused
    input am_tbuf_tag_t                  free_tag,
    input logic         [3:0][GEN_W-1:0] free_gen
);

  localparam int unsigned CTX_COUNT = 4;
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) assume (!free_rst_n);
  end

  // WRITER
  // A word is taken only while this queue holds 2 or fewer entries. It is staged in the next cycle
  // and shows in the count one cycle after that, as in the ingress buffer. The real writer also
  // checks the other banks.
  logic [COUNT_W-1:0] queue_count;
  logic accept;
  logic stage_q;

  assign accept = free_accept && free_this_bank && 32'(queue_count) + 2 <= QUEUE_DEPTH;

  always_ff @(posedge clk or negedge free_rst_n) begin
    if (!free_rst_n) begin
      stage_q <= 1'b0;
    end else begin
      stage_q <= accept;
    end
  end

  am_tbuf_bank #(
      .CTX_COUNT  (CTX_COUNT),
      .DATA_BITS  (8),
      .DEPTH      (4),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .WRITERS    (1)
  ) u_bank (
      .clk        (clk),
      .rst_n      (free_rst_n),
      .enq_valid  (stage_q),
      .enq_tag    (free_tag),
      .enq_sof    (1'b0),
      .enq_data   (8'h5A),
      .read_valid (free_read),
      .read_tag   (free_tag),
      .ctx_gen    (free_gen),
      .fwd_hit    (),
      .fwd_data   (),
      .fwd_sof    (),
      .ram_data   (),
      .ram_sof    (),
      .queue_count(queue_count),
      .queue_space()
  );

  // DEPTH
  always_comb begin
    if (free_rst_n) assert (32'(queue_count) <= QUEUE_DEPTH);
  end

endmodule
