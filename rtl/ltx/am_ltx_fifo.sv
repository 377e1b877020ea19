// Skew FIFO between the transmit bridge and one line port, with the pull request.
module am_ltx_fifo
  import am_pkg::*;
#(
    parameter  int unsigned DEPTH       = 32,
    parameter  int unsigned PULL_WINDOW = 8,
    localparam int unsigned LEVEL_W     = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W       = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic enable,
    input logic pulling,  // gearbox not stalled
    input logic flush,

    // WRITE SIDE
    input  logic         wr_valid,
    input  am_odu_word_t wr_word,
    output logic         overrun,   // offered word dropped on a full FIFO
    output logic         pull_q,
    output logic         in_sync,   // storing since a word with index 0

    // READ SIDE
    input  logic                 rd_pop,
    output logic [          7:0] rd_mfas,
    output logic [WORD_BITS-1:0] rd_data,
    output logic [  LEVEL_W-1:0] level_q
);

  localparam int unsigned HALF = DEPTH / 2;
  localparam int unsigned WINDOW_W = $clog2(PULL_WINDOW + 1);

  typedef struct packed {
    logic [7:0] mfas;
    logic [WORD_BITS-1:0] data;
  } entry_t;

  entry_t [DEPTH-1:0] entries_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_q;
  logic accepting_q;  // a word with index 0 has been taken since the last flush
  logic [PULL_WINDOW-1:0] pull_history_q;

  logic full;
  logic offered;
  logic store;
  logic drop_all;
  logic [WINDOW_W-1:0] in_flight;
  logic pull_d;

  // WRITE ACCEPTANCE
  // After a flush the FIFO waits for the next word with index 0, so a recentered
  // port always resumes on a frame boundary.
  assign full = level_q == LEVEL_W'(DEPTH);
  assign offered = wr_valid && enable && (accepting_q || wr_word.index == '0);
  assign store = offered && !full && !flush;
  assign overrun = offered && full;
  assign drop_all = flush || overrun || !enable;

  // One enable per entry keeps the storage in flops rather than an inferred memory.
  for (genvar e = 0; e < DEPTH; e++) begin : g_entry
    always_ff @(posedge clk) begin
      if (store && wr_ptr_q == PTR_W'($unsigned(e))) begin
        entries_q[e] <= '{mfas: wr_word.mfas, data: wr_word.data};
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      level_q <= '0;
      accepting_q <= 1'b0;
    end else if (drop_all) begin
      rd_ptr_q <= wr_ptr_q;
      level_q <= '0;
      accepting_q <= 1'b0;
    end else begin
      if (store) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
        accepting_q <= 1'b1;
      end
      if (rd_pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (store != rd_pop) begin
        level_q <= store ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  assign in_sync = accepting_q;

  // READ PORT
  assign rd_mfas = entries_q[rd_ptr_q].mfas;
  assign rd_data = entries_q[rd_ptr_q].data;

  // PULL REQUEST
  // Words asked for in the last PULL_WINDOW cycles are counted as already held,
  // because am_gmx answers a pull several cycles later.
  always_comb begin
    in_flight = '0;
    for (int unsigned i = 0; i < PULL_WINDOW; i++) begin
      in_flight = in_flight + WINDOW_W'(pull_history_q[i]);
    end
  end

  assign pull_d = enable && pulling && (level_q + LEVEL_W'(in_flight) < LEVEL_W'(HALF));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pull_history_q <= '0;
    end else begin
      pull_history_q <= {pull_history_q[PULL_WINDOW-2:0], pull_d};
    end
  end

  assign pull_q = pull_history_q[0];

endmodule
