// Decided carrier words of the AMP mux, served to the mapper and the ingress buffer on request.
module am_amp_queue
  import am_pkg::*;
#(
    parameter int unsigned QUEUE    = 8,  // decided carrier words kept per entry
    parameter int unsigned QUEUE_W  = 3,
    parameter int unsigned FILL_LAG = 3   // cycles from a buffer read to the mux's fill
) (
    input logic clk,
    input logic rst_n,

    // TABLES
    input logic [    CONTEXTS-1:0][AMP_CAR_W-1:0] ctx_entry,
    input logic [AMP_CARRIERS-1:0][    CTX_W-1:0] entry_ctx,
    input logic                                   alloc_valid,
    input logic [   AMP_CAR_W-1:0]                alloc_entry,

    // DECISIONS
    input  logic                                       push_valid,
    input  logic         [   AMP_CAR_W-1:0]            push_entry,
    input  am_amp_desc_t                               push_desc,
    input  logic                                       push_leave,    // read of a leaving sub
    input  logic                                       push_bank,     // carrier bank it was decided in
    input  logic                                       tx_bank,       // ODU4 bank, one cycle late
    input  logic         [   AMP_CAR_W-1:0]            query_entry,
    input  logic         [       CTX_W-1:0]            query_sub,
    output logic         [             3:0]            query_reads,   // reads queued for query_sub
    output logic         [AMP_CARRIERS-1:0][QUEUE_W:0] count,
    output logic         [    FILL_LAG-3:0]            issued_valid,
    output logic         [    FILL_LAG-3:0][CTX_W-1:0] issued_sub,

    // MAPPER READS
    input  logic         gmx_amp_rd_valid,
    input  am_amp_rd_t   gmx_amp_rd,
    output am_amp_late_t back,              // a read returning from the buffer this cycle
    output logic         empty,             // a carrier word was taken before it was decided

    // INGRESS BUFFER
    output logic             amp_tbuf_rd_valid,
    output logic [CTX_W-1:0] amp_tbuf_rd_ctx
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];
  localparam int unsigned DELAY = TBUF_RD_LATENCY;

  // A read of a leaving sub-tributary holds only while the ODU4 bank is the one it was decided in
  typedef struct packed {
    logic leave;
    logic bank;
  } leave_t;

  // DESCRIPTOR QUEUES
  logic pop;
  logic rd_known;  // the mapper's context is below CONTEXTS
  logic [CTX_INDEX_W-1:0] rd_at;
  logic [AMP_CAR_W-1:0] pop_entry;
  am_amp_desc_t [AMP_CARRIERS-1:0][QUEUE-1:0] desc_q;
  leave_t [AMP_CARRIERS-1:0][QUEUE-1:0] leave_q;
  logic [AMP_CARRIERS-1:0][QUEUE-1:0] desc_valid_q;
  logic [AMP_CARRIERS-1:0][QUEUE_W-1:0] rd_ptr_q;
  logic [AMP_CARRIERS-1:0][QUEUE_W-1:0] wr_ptr_q;
  logic [AMP_CARRIERS-1:0][QUEUE_W:0] count_q;
  am_amp_desc_t [AMP_CARRIERS-1:0] head_q;
  logic [AMP_CARRIERS-1:0] head_valid_q;
  am_amp_desc_t [AMP_CARRIERS-1:0] behind;  // the descriptor behind the head
  logic [AMP_CARRIERS-1:0] behind_valid;
  leave_t [AMP_CARRIERS-1:0] behind_leave;
  leave_t push_hold;
  am_amp_desc_t head;
  logic head_valid;

  assign rd_known = ctx_valid(gmx_amp_rd.ctx);
  assign rd_at = ctx_index(gmx_amp_rd.ctx);
  assign pop = gmx_amp_rd_valid && gmx_amp_rd.carrier && rd_known;
  assign pop_entry = ctx_entry[rd_at];
  assign head = head_q[pop_entry];
  assign head_valid = head_valid_q[pop_entry];
  assign count = count_q;

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_queue
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);
    logic push_here;
    logic pop_here;
    logic [QUEUE_W-1:0] rd_next;

    assign push_here = push_valid && (push_entry == ENTRY);
    assign pop_here = pop && head_valid && (pop_entry == ENTRY);
    assign rd_next = rd_ptr_q[e] + 1'b1;
    assign behind[e] = desc_q[e][rd_next];
    assign behind_valid[e] = desc_valid_q[e][rd_next];
    assign behind_leave[e] = leave_q[e][rd_next];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_ptr_q[e] <= '0;
        wr_ptr_q[e] <= '0;
        count_q[e] <= '0;
        desc_valid_q[e] <= '0;
      end else if (alloc_valid && (alloc_entry == ENTRY)) begin
        rd_ptr_q[e] <= '0;
        wr_ptr_q[e] <= '0;
        count_q[e] <= '0;
        desc_valid_q[e] <= '0;
      end else begin
        if (push_here) begin
          wr_ptr_q[e] <= wr_ptr_q[e] + 1'b1;
          desc_valid_q[e][wr_ptr_q[e]] <= 1'b1;
        end
        if (pop_here) begin
          rd_ptr_q[e] <= rd_next;
          desc_valid_q[e][rd_ptr_q[e]] <= 1'b0;
        end
        count_q[e] <= count_q[e] + (QUEUE_W + 1)'(push_here) - (QUEUE_W + 1)'(pop_here);
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        desc_q[e][wr_ptr_q[e]]  <= push_desc;
        leave_q[e][wr_ptr_q[e]] <= push_hold;
      end
    end

    // Head register, loaded from behind the head or from the push
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[e] <= 1'b0;
      end else if (alloc_valid && (alloc_entry == ENTRY)) begin
        head_valid_q[e] <= 1'b0;
      end else if (pop_here) begin
        head_valid_q[e] <= behind_valid[e] || push_here;
      end else if (push_here) begin
        head_valid_q[e] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (pop_here && behind_valid[e]) begin
        head_q[e] <= behind[e];
      end else if (push_here && (pop_here || !head_valid_q[e])) begin
        head_q[e] <= push_desc;
      end
    end
  end

  assign empty = pop && !head_valid;

  // Reads already decided for one sub-tributary, queued or being pushed
  always_comb begin
    query_reads = '0;
    for (int unsigned q = 0; q < QUEUE; q++) begin
      if (desc_valid_q[query_entry][q] && desc_q[query_entry][q].read
          && (desc_q[query_entry][q].sub == query_sub)) begin
        query_reads = query_reads + 1'b1;
      end
    end
    if (push_valid && push_desc.read && (push_desc.sub == query_sub)) begin
      query_reads = query_reads + 1'b1;
    end
  end

  // HEAD COPY PER CONTEXT
  // The buffer read must leave in the cycle the mapper asks, so each context keeps the read
  // flag and sub-tributary of its entry's head. A copy is written with the entry's head, by the
  // pop through the requested context and by a push or allocation through the entry's context.
  logic pop_issue;
  logic push_write;
  logic [CTX_W-1:0] push_ctx;
  logic [CTX_W-1:0] alloc_ctx;
  logic [CONTEXTS-1:0] copy_issue_q;  // head valid and read
  logic [CONTEXTS-1:0][CTX_W-1:0] copy_sub_q;
  leave_t [CONTEXTS-1:0] copy_leave_q;
  logic [CONTEXTS-1:0] copy_go;  // the read is made

  assign pop_issue = behind_valid[pop_entry] ? behind[pop_entry].read
      : (push_valid && (push_entry == pop_entry) && push_desc.read);
  assign push_write = push_valid && !head_valid_q[push_entry];
  assign push_hold = '{leave: push_leave, bank: push_bank};
  assign push_ctx = entry_ctx[push_entry];
  assign alloc_ctx = entry_ctx[alloc_entry];

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_copy
    localparam logic [CTX_W-1:0] CTX = CTX_W'(c);
    logic pop_write;

    assign pop_write = pop && head_valid && (gmx_amp_rd.ctx == CTX);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        copy_issue_q[c] <= 1'b0;
        copy_sub_q[c]   <= '0;
        copy_leave_q[c] <= '0;
      end else if (alloc_valid && (alloc_ctx == CTX)) begin
        copy_issue_q[c] <= 1'b0;
      end else if (pop_write) begin
        copy_issue_q[c] <= pop_issue;
        copy_sub_q[c]   <= behind_valid[pop_entry] ? behind[pop_entry].sub : push_desc.sub;
        copy_leave_q[c] <= behind_valid[pop_entry] ? behind_leave[pop_entry] : push_hold;
      end else if (push_write && (push_ctx == CTX)) begin
        copy_issue_q[c] <= push_desc.read;
        copy_sub_q[c]   <= push_desc.sub;
        copy_leave_q[c] <= push_hold;
      end
    end

    assign copy_go[c] = copy_issue_q[c] && !(copy_leave_q[c].leave && (copy_leave_q[c].bank != tx_bank));
  end

  // BUFFER READ
  // The mapper's read goes to the buffer in the cycle it arrives, for a carrier on behalf of the
  // sub-tributary that owns the word, so both kinds of word return after the same delay.
  assign amp_tbuf_rd_valid = gmx_amp_rd_valid
      && (!gmx_amp_rd.carrier || (rd_known && copy_go[rd_at]));
  assign amp_tbuf_rd_ctx = gmx_amp_rd.carrier ? copy_sub_q[rd_at] : gmx_amp_rd.ctx;

  // Carrier word counters on the mapper's side
  logic [AMP_CARRIERS-1:0][WORD_W-1:0] taken_k_q;
  logic [AMP_CARRIERS-1:0][7:0] taken_mfas_q;
  logic [WORD_W-1:0] pop_k;
  logic [7:0] pop_mfas;

  assign pop_k = taken_k_q[pop_entry];
  assign pop_mfas = taken_mfas_q[pop_entry];

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_taken
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_k_q[e] <= '0;
        taken_mfas_q[e] <= '0;
      end else if (alloc_valid && (alloc_entry == ENTRY)) begin
        taken_k_q[e] <= '0;
        taken_mfas_q[e] <= '0;
      end else if (pop && head_valid && (pop_entry == ENTRY)) begin
        taken_k_q[e] <= (pop_k == LAST_WORD) ? '0 : pop_k + 1'b1;
        if (pop_k == LAST_WORD) begin
          taken_mfas_q[e] <= pop_mfas + 1'b1;
        end
      end
    end
  end

  // READ RETURN PIPELINE
  am_amp_late_t [DELAY-1:0] late_q;
  logic [FILL_LAG-2:0] issued_valid_q;
  logic [FILL_LAG-2:0][CTX_W-1:0] issued_sub_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
      issued_valid_q <= '0;
      issued_sub_q <= '0;
    end else begin
      late_q[0].valid <= gmx_amp_rd_valid;
      if (gmx_amp_rd_valid) begin
        late_q[0].carrier <= gmx_amp_rd.carrier;
        late_q[0].ctx <= gmx_amp_rd.ctx;
        late_q[0].entry <= pop_entry;
        late_q[0].k <= pop_k;
        late_q[0].mfas <= pop_mfas;
        late_q[0].f <= pop_mfas[AMP_SLOT_W-1:0] & (head.odu3 ? 4'hF : 4'h3);
        late_q[0].announce <= head.announce;
        late_q[0].consume <= (pop_k != ROW4_WORD);
        late_q[0].kind <= head_valid ? head.kind : KIND_STUFF;
        late_q[0].read <= head_valid && head.read;
        late_q[0].sub <= head.sub;
        late_q[0].lo_word <= head.lo_word;
        late_q[0].lo_mfas <= head.lo_mfas;
      end
      for (int unsigned k = 1; k < DELAY; k++) begin
        late_q[k].valid <= late_q[k-1].valid;
        if (late_q[k-1].valid) begin
          late_q[k] <= late_q[k-1];
        end
      end
      issued_valid_q  <= {issued_valid_q[FILL_LAG-3:0], pop && copy_go[rd_at]};
      issued_sub_q[0] <= head.sub;
      for (int unsigned k = 1; k < FILL_LAG - 1; k++) begin
        issued_sub_q[k] <= issued_sub_q[k-1];
      end
    end
  end

  assign back = late_q[DELAY-1];
  // The read of the last cycle is still in the query count of the mux
  assign issued_valid = issued_valid_q[FILL_LAG-2:1];
  assign issued_sub = issued_sub_q[FILL_LAG-2:1];

endmodule
