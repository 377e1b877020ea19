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
    input logic         [WRITERS-1:0][DATA_BITS-1:0] enq_data,

    input logic                                    read_valid,
    input am_tbuf_tag_t                            read_tag,
    input logic         [CTX_COUNT-1:0][GEN_W-1:0] ctx_gen,
    input logic         [          1:0]            keep_valid,
    input am_tbuf_tag_t [          1:0]            keep_tag,

    output logic                 fwd_hit,
    output logic [DATA_BITS-1:0] fwd_data,
    output logic                 fwd_sof,
    output logic [DATA_BITS-1:0] ram_data,
    output logic                 ram_sof,
    output logic [  COUNT_W-1:0] queue_count
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  am_tbuf_tag_t [QUEUE_DEPTH-1:0] tag_q;
  logic [QUEUE_DEPTH-1:0][DATA_BITS-1:0] data_q;
  logic [COUNT_W-1:0] count_q;

  // RETIRE
  // A stale entry still wanted by a read accepted before its flush is written, since a newer
  // write to the same address always sits behind it in this queue.
  logic head_stale;
  logic head_kept;
  logic retire;
  logic retire_write;

  always_comb begin
    head_kept = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (keep_valid[k] && keep_tag[k].ctx == tag_q[0].ctx && keep_tag[k].gen == tag_q[0].gen) begin
        head_kept = 1'b1;
      end
    end
    head_stale = 1'b1;
    if (32'(tag_q[0].ctx) < CTX_COUNT) begin
      head_stale = ctx_gen[tag_q[0].ctx] != tag_q[0].gen;
    end
    head_stale = head_stale && !head_kept;
    retire = count_q != '0 && (head_stale || !read_valid);
    retire_write = retire && !head_stale;
  end

  // QUEUE
  logic [COUNT_W-1:0] base;

  always_comb begin
    base = count_q - COUNT_W'(retire);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= base + COUNT_W'($countones(enq_valid));
    end
  end

  always_ff @(posedge clk) begin
    logic [COUNT_W-1:0] slot;
    if (retire) begin
      for (int k = 0; k < QUEUE_DEPTH - 1; k++) begin
        tag_q[k]  <= tag_q[k+1];
        data_q[k] <= data_q[k+1];
      end
    end
    slot = base;
    for (int w = 0; w < WRITERS; w++) begin
      if (enq_valid[w] && 32'(slot) < QUEUE_DEPTH) begin
        tag_q[slot]  <= enq_tag[w];
        data_q[slot] <= enq_data[w];
        slot = slot + 1'b1;
      end
    end
  end

  // FORWARD
  always_comb begin
    fwd_hit  = 1'b0;
    fwd_data = '0;
    fwd_sof  = 1'b0;
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      if (COUNT_W'(k) < count_q && tag_q[k].addr == read_tag.addr && tag_q[k].ctx == read_tag.ctx &&
          tag_q[k].gen == read_tag.gen) begin
        fwd_hit  = 1'b1;
        fwd_data = data_q[k];
        fwd_sof  = tag_q[k].sof;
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
      .ram_wdata(tag_q[0].sof),
      .ram_rdata(ram_sof)
  );

  assign queue_count = count_q;

endmodule
