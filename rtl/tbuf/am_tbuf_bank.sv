// One RAM bank of the tributary buffer with its write staging queue.
module am_tbuf_bank
  import am_pkg::*;
  import am_tbuf_pkg::*;
#(
    parameter  int unsigned CTX_COUNT   = CONTEXTS,
    parameter  int unsigned DATA_BITS   = WORD_BITS,
    parameter  int unsigned DEPTH       = 256,
    parameter  int unsigned QUEUE_DEPTH = 4,
    parameter  int unsigned WRITERS     = 1,
    localparam int unsigned COUNT_W     = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic         [WRITERS-1:0]                enq_valid,
    input am_tbuf_tag_t [WRITERS-1:0]                enq_tag,
    input logic         [WRITERS-1:0]                enq_sof,
    input logic         [WRITERS-1:0][DATA_BITS-1:0] enq_data,

    input logic                                    read_valid,
    input am_tbuf_tag_t                            read_tag,
    input logic         [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen,

    output logic                 fwd_hit,
    output logic [DATA_BITS-1:0] fwd_data,
    output logic                 fwd_sof,
    output logic [DATA_BITS-1:0] ram_data,
    output logic                 ram_sof,
    output logic [  COUNT_W-1:0] queue_count,
    output logic [  COUNT_W-1:0] queue_space   // free entries after this cycle's retirement
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WRITERS_W = $clog2(WRITERS + 1);
  localparam int unsigned INDEX_W = $clog2(QUEUE_DEPTH);

  am_tbuf_tag_t [QUEUE_DEPTH-1:0] tag_q;
  logic [QUEUE_DEPTH-1:0] sof_q;
  logic [QUEUE_DEPTH-1:0][DATA_BITS-1:0] data_q;
  logic [COUNT_W-1:0] count_q;
  logic [WRITERS_W-1:0] fresh_q;  // entries added at the last edge

  // RETIRE
  // A read takes the RAM, so only a stale entry leaves the queue in a read cycle. Stale entries
  // are dropped unwritten because their page may already belong to someone else.
  logic head_stale;
  logic retire;
  logic retire_write;

  always_comb begin
    head_stale = 1'b1;
    if (32'(tag_q[0].ctx) < CTX_COUNT) begin
      head_stale = ctx_gen[tag_q[0].ctx] != tag_q[0].gen;
    end
    retire = count_q != '0 && (head_stale || !read_valid);
    retire_write = retire && !head_stale;
  end

  // QUEUE
  logic [  COUNT_W-1:0] base;
  logic [WRITERS_W-1:0] enq_count;

  // The free entries leave through their own assignment, because the writers' room check feeds
  // the enqueue flags that this block counts.
  assign base = count_q - COUNT_W'(retire);

  always_comb begin
    enq_count = '0;
    for (int unsigned w = 0; w < WRITERS; w++) begin
      enq_count = enq_count + {{(WRITERS_W - 1) {1'b0}}, enq_valid[w]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      fresh_q <= '0;
    end else begin
      count_q <= base + COUNT_W'(enq_count);
      fresh_q <= enq_count;
    end
  end

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] slot;
    if (retire) begin
      for (int unsigned k = 0; k < QUEUE_DEPTH - 1; k++) begin
        tag_q[k]  <= tag_q[k+1];
        sof_q[k]  <= sof_q[k+1];
        data_q[k] <= data_q[k+1];
      end
    end
    slot = base;
    for (int unsigned w = 0; w < WRITERS; w++) begin
      if (enq_valid[w] && 32'(slot) < QUEUE_DEPTH) begin
        tag_q[INDEX_W'(slot)]  <= enq_tag[w];
        sof_q[INDEX_W'(slot)]  <= enq_sof[w];
        data_q[INDEX_W'(slot)] <= enq_data[w];
        slot = slot + 1'b1;
      end
    end
  end

  // FORWARD
  // Entries added at the last edge were stepped after the read, so they may hold a newer word for
  // the same cell and are left out.
  logic [COUNT_W-1:0] visible;

  always_comb begin
    visible  = count_q - COUNT_W'(fresh_q);
    fwd_hit  = 1'b0;
    fwd_data = '0;
    fwd_sof  = 1'b0;
    for (int unsigned k = 0; k < QUEUE_DEPTH; k++) begin
      if (COUNT_W'(k) < visible && tag_q[k].addr == read_tag.addr &&
          tag_q[k].ctx == read_tag.ctx && tag_q[k].gen == read_tag.gen) begin
        fwd_hit  = 1'b1;
        fwd_data = data_q[k];
        fwd_sof  = sof_q[k];
      end
    end
  end

  // RAM
  logic ram_en;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;

  always_comb begin
    ram_en   = read_valid || retire_write;
    ram_we   = !read_valid;
    ram_addr = read_valid ? read_tag.addr[ADDR_W-1:0] : tag_q[0].addr[ADDR_W-1:0];
  end

  am_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_BITS)
  ) u_data (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(data_q[0]),
      .ram_rdata(ram_data)
  );

  am_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(1)
  ) u_sof (
      .clk      (clk),
      .ram_en   (ram_en),
      .ram_we   (ram_we),
      .ram_addr (ram_addr),
      .ram_wdata(sof_q[0]),
      .ram_rdata(ram_sof)
  );

  assign queue_count = count_q;
  assign queue_space = COUNT_W'(QUEUE_DEPTH) - base;

endmodule
