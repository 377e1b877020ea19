// Egress scheduler by projected credit, buffer reads and the egress stream.
module am_pace_sched
  import am_pkg::*;
#(
    parameter int unsigned KEY_W     = 8,
    parameter int unsigned OUT_DEPTH = 8
) (
    input logic clk,
    input logic rst_n,

    // CONTEXT VIEW
    input  logic [CONTEXTS-1:0][KEY_W-1:0] ctx_key,         // priority in quarter words
    input  logic [CONTEXTS-1:0][      1:0] ctx_lag_words,   // whole words of lag, saturated at 3
    input  logic [CONTEXTS-1:0][      1:0] ctx_word_count,  // words held, saturated at 3
    input  logic [CONTEXTS-1:0]            ctx_ais,
    input  logic [  WORD_W-1:0]            pick_ais_index,  // AIS word of the candidate
    input  logic [         7:0]            pick_ais_mfas,
    output logic [   CTX_W-1:0]            pick_ctx,

    // COMMITTED PICK
    output logic             commit_valid,
    output logic [CTX_W-1:0] commit_ctx,
    output logic             commit_ais,

    // EGRESS BUFFER
    output logic                     pace_tbuf_rd_valid,
    output logic         [CTX_W-1:0] pace_tbuf_rd_ctx,
    input  logic                     tbuf_pace_rd_valid,
    input  am_ctx_word_t             tbuf_pace_rd_word,

    // EGRESS STREAM
    output logic [WORD_BITS-1:0] egr_tdata,
    output logic                 egr_tvalid,
    output logic [    CTX_W-1:0] egr_tdest,
    output logic                 egr_tuser,
    input  logic                 egr_tready
);

  // CONSTANTS
  // A build with few contexts keeps two groups, so the candidate always has an alternative
  localparam int unsigned GROUP = CONTEXTS > 8 ? 8 : 4;
  localparam int unsigned GROUPS = (CONTEXTS + GROUP - 1) / GROUP;
  localparam int unsigned OUT_W = $clog2(OUT_DEPTH);
  localparam int unsigned CREDIT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ROUND = GROUPS > 1 ? 2 ** $clog2(GROUPS) : 2;
  localparam logic [KEY_W-1:0] KEY_WORD = KEY_W'(4);
  localparam logic [KEY_W-1:0] KEY_SPARE = KEY_W'(8);
  localparam int unsigned FLIGHT = TBUF_RD_LATENCY + 1;  // request register, then the buffer

  typedef struct packed {
    logic valid;
    logic spare;  // still eligible after one more pick
    logic [KEY_W-1:0] key;
    logic [CTX_W-1:0] ctx;
  } candidate_t;

  typedef struct packed {
    logic ais;
    logic [CTX_W-1:0] ctx;
    logic [WORD_W-1:0] ais_index;
    logic [7:0] ais_mfas;
  } flight_t;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic sof;
    logic [WORD_BITS-1:0] data;
  } out_entry_t;

  // Pairwise maximum; the lower context wins a tie
  function automatic candidate_t better(input candidate_t left, input candidate_t right);
    return right.valid && (!left.valid || right.key > left.key) ? right : left;
  endfunction

  // STAGE C REGISTERS
  logic cand_valid_q;
  logic [CTX_W-1:0] cand_ctx_q;
  logic alt_valid_q;
  logic [CTX_W-1:0] alt_ctx_q;
  logic cand_ok;
  logic alt_ok;
  logic use_alt;
  logic issue;

  // STAGE A: CORRECT FOR THE PICK COMMITTED NOW, THEN GROUP MAXIMA
  // A context enters once its priority reaches a word, so one whose credit grows fast is
  // ready here before its credit is. Stage C checks the credit itself.
  // The maxima are formed three times, corrected for the candidate, for the alternative and
  // for no pick, and the pick selects one at the end. The pick depends on the lag and word count
  // of the two contexts in stage C, which arrive late through wide multiplexers, and correcting
  // the entries after it missed timing.
  localparam int unsigned VIEWS = 3;
  localparam logic [1:0] VIEW_CAND = 2'd0;
  localparam logic [1:0] VIEW_ALT = 2'd1;
  localparam logic [1:0] VIEW_NONE = 2'd2;
  candidate_t [VIEWS-1:0][CONTEXTS-1:0] entry;
  candidate_t [VIEWS-1:0][GROUPS-1:0] group_best;
  candidate_t [GROUPS-1:0] group_best_q;
  logic [1:0] view;

  assign view = !issue ? VIEW_NONE : use_alt ? VIEW_ALT : VIEW_CAND;

  always_comb begin
    for (int unsigned v = 0; v < VIEWS; v++) begin
      for (int unsigned c = 0; c < CONTEXTS; c++) begin
        logic hit;
        logic [KEY_W-1:0] key;
        logic [1:0] word_count;
        hit = v == 32'(VIEW_CAND) ? cand_valid_q && cand_ctx_q == CTX_W'(c) :
            v == 32'(VIEW_ALT) ? alt_valid_q && alt_ctx_q == CTX_W'(c) : 1'b0;
        key = hit && ctx_key[c] >= KEY_WORD ? ctx_key[c] - KEY_WORD : hit ? '0 : ctx_key[c];
        word_count = ctx_ais[c] ? 2'd3 : ctx_word_count[c] - 2'(hit && ctx_word_count[c] != 0);
        entry[v][c].valid = key >= KEY_WORD && word_count != 0;
        entry[v][c].spare = key >= KEY_SPARE && word_count > 2'd1;
        entry[v][c].key = key;
        entry[v][c].ctx = CTX_W'(c);
      end

      for (int unsigned g = 0; g < GROUPS; g++) begin
        candidate_t [GROUP-1:0] level;
        for (int unsigned k = 0; k < GROUP; k++) begin
          level[k] = g * GROUP + k < CONTEXTS ? entry[v][g*GROUP+k] : '0;
        end
        for (int unsigned width = GROUP / 2; width > 0; width /= 2) begin
          for (int unsigned k = 0; k < width; k++) begin
            level[k] = better(level[2*k], level[2*k+1]);
          end
        end
        group_best[v][g] = level[0];
      end
    end
  end

  // STAGE B: CORRECT AGAIN, THEN THE MAXIMA OF EVEN AND ODD GROUPS
  // The winner of the other half is kept as an alternative for a candidate that cannot go.
  candidate_t [ROUND-1:0] corrected;
  candidate_t [1:0][ROUND/2-1:0] half_level;
  logic odd_first;
  logic first_valid;
  logic [CTX_W-1:0] first_ctx;
  logic second_valid;
  logic [CTX_W-1:0] second_ctx;

  always_comb begin
    for (int unsigned g = 0; g < ROUND; g++) begin
      corrected[g] = g < GROUPS ? group_best_q[g] : '0;
      if (cand_valid_q && corrected[g].ctx == cand_ctx_q) begin
        corrected[g].valid = corrected[g].valid && corrected[g].spare;
        corrected[g].key   = corrected[g].key >= KEY_WORD ? corrected[g].key - KEY_WORD : '0;
      end
    end
    for (int unsigned h = 0; h < 2; h++) begin
      for (int unsigned k = 0; k < ROUND / 2; k++) begin
        half_level[h][k] = corrected[2*k+h];
      end
      for (int unsigned width = ROUND / 4; width > 0; width /= 2) begin
        for (int unsigned k = 0; k < width; k++) begin
          half_level[h][k] = better(half_level[h][2*k], half_level[h][2*k+1]);
        end
      end
    end

    // A tie goes to the lower context, as in one tree over all groups
    odd_first = half_level[1][0].valid && (!half_level[0][0].valid ||
        half_level[1][0].key > half_level[0][0].key ||
        (half_level[1][0].key == half_level[0][0].key && half_level[1][0].ctx < half_level[0][0].ctx));
    first_valid = odd_first ? half_level[1][0].valid : half_level[0][0].valid;
    first_ctx = odd_first ? half_level[1][0].ctx : half_level[0][0].ctx;
    second_valid = odd_first ? half_level[0][0].valid : half_level[1][0].valid;
    second_ctx = odd_first ? half_level[0][0].ctx : half_level[1][0].ctx;
  end

  // STAGE C: CHECK AGAINST THE STATE NOW, THEN ISSUE
  // The alternative goes only when the first candidate cannot. It was not corrected for in
  // stage B, so a second pick of it may find no word here and leave the cycle idle.
  // A pick is committed here, and a read that the buffer refuses later is given back.
  // Reads are sent whatever writes the buffer has staged. Holding back a context whose head
  // bank takes writes let a fast one fall two words behind in a run of such cycles.
  logic [CREDIT_W-1:0] out_credit_q;
  logic [CTX_W-1:0] issue_ctx;

  // A context can go when it lags and has a word, or sends AIS
  function automatic logic sendable(input logic valid, input logic [CTX_W-1:0] ctx);
    return valid && ctx_lag_words[ctx_index(ctx)] != 0 &&
        (ctx_ais[ctx_index(ctx)] || ctx_word_count[ctx_index(ctx)] != 0);
  endfunction

  assign cand_ok = sendable(cand_valid_q, cand_ctx_q);
  assign alt_ok = sendable(alt_valid_q, alt_ctx_q);
  assign use_alt = !cand_ok && alt_ok;
  assign issue_ctx = use_alt ? alt_ctx_q : cand_ctx_q;
  assign pick_ctx = issue_ctx;
  assign issue = (cand_ok || alt_ok) && out_credit_q != 0;
  assign commit_valid = issue;
  assign commit_ctx = issue_ctx;
  assign commit_ais = ctx_ais[ctx_index(issue_ctx)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_best_q <= '0;
      cand_valid_q <= 1'b0;
      cand_ctx_q <= '0;
      alt_valid_q <= 1'b0;
      alt_ctx_q <= '0;
      pace_tbuf_rd_valid <= 1'b0;
      pace_tbuf_rd_ctx <= '0;
    end else begin
      group_best_q <= group_best[view];
      cand_valid_q <= first_valid;
      cand_ctx_q <= first_ctx;
      alt_valid_q <= second_valid;
      alt_ctx_q <= second_ctx;
      pace_tbuf_rd_valid <= issue && !commit_ais;
      pace_tbuf_rd_ctx <= issue_ctx;
    end
  end

  // WORDS IN FLIGHT
  // The line matches the read register and the buffer latency, so AIS words keep their place
  // among data words.
  flight_t [FLIGHT-1:0] flight_q;
  logic [FLIGHT-1:0] flight_valid_q;
  flight_t flight_in;

  assign flight_in.ais = commit_ais;
  assign flight_in.ctx = commit_ctx;
  assign flight_in.ais_index = pick_ais_index;
  assign flight_in.ais_mfas = pick_ais_mfas;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      flight_valid_q <= '0;
    end else begin
      flight_q[0] <= flight_in;
      for (int unsigned k = 1; k < FLIGHT; k++) begin
        flight_q[k] <= flight_q[k-1];
      end
      flight_valid_q <= {flight_valid_q[FLIGHT-2:0], commit_valid};
    end
  end

  // AIS WORD
  flight_t flight_out;
  logic [WORD_BITS-1:0] ais_data;

  assign flight_out = flight_q[FLIGHT-1];

  always_comb begin
    ais_data = '1;
    if (flight_out.ais_index == '0) begin
      ais_data[WORD_BITS-1-:LANE_BITS] = {FAS_PATTERN, flight_out.ais_mfas, 24'h000000, AIS_BYTE};
    end
  end

  // OUTPUT QUEUE
  // The head word sits in its own register and the rest in a FIFO behind it, so the egress
  // stream leaves from flops. A word that finds the head free and the FIFO empty goes straight
  // into the head, so the queue keeps the latency of a plain FIFO.
  out_entry_t [OUT_DEPTH-1:0] out_q;
  logic [OUT_W-1:0] out_wr_ptr_q;
  logic [OUT_W-1:0] out_rd_ptr_q;
  logic [CREDIT_W-1:0] fifo_count_q;
  logic head_valid_q;
  out_entry_t head_q;
  logic out_push;
  logic out_drop;
  logic out_pop;
  logic head_load;
  logic head_bypass;
  logic fifo_push;
  logic fifo_pop;
  out_entry_t out_in;

  // A read that the buffer refused or could not serve leaves no word, and its slot goes back to
  // the credit
  assign out_push = flight_valid_q[FLIGHT-1] && (flight_out.ais || tbuf_pace_rd_valid);
  assign out_drop = flight_valid_q[FLIGHT-1] && !out_push;
  assign out_pop = head_valid_q && egr_tready;
  assign out_in.ctx = flight_out.ctx;
  assign out_in.sof = flight_out.ais ? flight_out.ais_index == '0 : tbuf_pace_rd_word.sof;
  assign out_in.data = flight_out.ais ? ais_data : tbuf_pace_rd_word.data;
  assign head_load = !head_valid_q || egr_tready;
  assign fifo_pop = head_load && fifo_count_q != '0;
  assign head_bypass = head_load && fifo_count_q == '0 && out_push;
  assign fifo_push = out_push && !head_bypass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr_ptr_q <= '0;
      out_rd_ptr_q <= '0;
      fifo_count_q <= '0;
      head_valid_q <= 1'b0;
      out_credit_q <= CREDIT_W'(OUT_DEPTH);
    end else begin
      if (fifo_push) begin
        out_wr_ptr_q <= out_wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        out_rd_ptr_q <= out_rd_ptr_q + 1'b1;
      end
      if (head_load) begin
        head_valid_q <= fifo_pop || head_bypass;
      end
      fifo_count_q <= fifo_count_q + CREDIT_W'(fifo_push) - CREDIT_W'(fifo_pop);
      out_credit_q <= out_credit_q - CREDIT_W'(commit_valid) + CREDIT_W'(out_pop)
          + CREDIT_W'(out_drop);
    end
  end

  // Data flops carry no reset
  always_ff @(posedge clk) begin
    if (fifo_push) begin
      out_q[out_wr_ptr_q] <= out_in;
    end
    if (fifo_pop) begin
      head_q <= out_q[out_rd_ptr_q];
    end else if (head_bypass) begin
      head_q <= out_in;
    end
  end

  assign egr_tvalid = head_valid_q;
  assign egr_tdata  = head_q.data;
  assign egr_tdest  = head_q.ctx;
  assign egr_tuser  = head_q.sof;

endmodule
