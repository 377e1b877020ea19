// Live and snapshot event counters of the ports and of every context.
module am_csr_counters
  import am_pkg::*;
#(
    parameter int unsigned PORT_COUNTERS = 24,
    parameter int unsigned CTX_COUNTERS = 4,
    parameter int unsigned INC_W = 9,
    parameter int unsigned PENDING_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic pm_tick_q,

    // PORT EVENTS
    input logic [PORTS-1:0][PORT_COUNTERS-1:0][INC_W-1:0] port_inc_q,

    // CONTEXT EVENTS, TWO SOURCES PER COUNTER
    input logic [CTX_COUNTERS-1:0] ctx_evt_a_valid_q,
    input logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_a_ctx_q,
    input logic [CTX_COUNTERS-1:0] ctx_evt_b_valid_q,
    input logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_b_ctx_q,

    // PORT COUNTER VALUES
    output logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_live,
    output logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_snap,

    // CONTEXT COUNTER READ
    input  logic                            ctx_rd_start,
    input  logic [               CTX_W-1:0] ctx_rd_ctx,
    input  logic [$clog2(CTX_COUNTERS)-1:0] ctx_rd_counter,
    input  logic                            ctx_rd_snapshot,
    output logic                            ctx_rd_done,
    output logic [         AXIL_DATA_W-1:0] ctx_rd_data
);

  // PORT COUNTERS
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar k = 0; k < PORT_COUNTERS; k++) begin : g_counter
      logic [AXIL_DATA_W-1:0] base;

      assign base = pm_tick_q ? '0 : port_live[p][k];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_live[p][k] <= '0;
          port_snap[p][k] <= '0;
        end else begin
          if (pm_tick_q || port_inc_q[p][k] != '0) begin
            port_live[p][k] <= base + AXIL_DATA_W'(port_inc_q[p][k]);
          end
          if (pm_tick_q) begin
            port_snap[p][k] <= port_live[p][k];
          end
        end
      end
    end
  end

  // CONTEXT COUNTER LAYOUT
  localparam int unsigned RAM_BITS = 256;
  localparam int unsigned CTX_PER_ROW = RAM_BITS / (CTX_COUNTERS * AXIL_DATA_W);
  localparam int unsigned PER_ROW_SHIFT = $clog2(CTX_PER_ROW);
  localparam int unsigned ROW_COUNTERS = CTX_PER_ROW * CTX_COUNTERS;
  localparam int unsigned CTX_ROWS = CONTEXTS / CTX_PER_ROW;
  localparam int unsigned ROW_W = $clog2(CTX_ROWS);
  localparam int unsigned COUNTER_W = $clog2(CTX_COUNTERS);

  if (CTX_PER_ROW == 0 || (1 << PER_ROW_SHIFT) != CTX_PER_ROW) begin : g_bad_layout
    $error("am_csr_counters: a RAM row must hold a power-of-two number of contexts");
  end

  typedef logic [CTX_COUNTERS-1:0][PENDING_W-1:0] ctx_pending_t;

  // BANK ROLES
  // Pending sets are named by absolute bank. At a tick the set of the bank that becomes live is
  // dropped, because its interval ends with the snapshot being replaced.
  logic live_bank;
  logic live_next;
  logic cleared_set;

  assign live_next   = live_bank ^ pm_tick_q;
  assign cleared_set = !live_bank;

  // PENDING EVENTS
  // Events wait here until the drain writes their row into the RAM. A count must stay below
  // 2^PENDING_W between two visits of the drain.
  ctx_pending_t [1:0][CONTEXTS-1:0] pending_q;
  logic [CONTEXTS-1:0][CTX_COUNTERS-1:0][1:0] step;
  logic pick_valid;
  logic pick_set;
  logic [ROW_W-1:0] pick_row;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_step
    localparam logic [CTX_W-1:0] CTX_ID = CTX_W'(c);
    for (genvar k = 0; k < CTX_COUNTERS; k++) begin : g_counter
      logic hit_a;
      logic hit_b;

      assign hit_a = ctx_evt_a_valid_q[k] && ctx_evt_a_ctx_q[k] == CTX_ID;
      assign hit_b = ctx_evt_b_valid_q[k] && ctx_evt_b_ctx_q[k] == CTX_ID;
      assign step[c][k] = {1'b0, hit_a} + {1'b0, hit_b};
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_set
    localparam logic SET_ID = 1'(b);
    for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
      localparam logic [ROW_W-1:0] ROW_ID = ROW_W'(c / CTX_PER_ROW);
      logic taken;
      logic dropped;
      logic counting;

      assign taken = pick_valid && pick_set == SET_ID && pick_row == ROW_ID;
      assign dropped = pm_tick_q && cleared_set == SET_ID;
      assign counting = live_next == SET_ID;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pending_q[b][c] <= '0;
        end else begin
          for (int unsigned k = 0; k < CTX_COUNTERS; k++) begin
            pending_q[b][c][k] <= (taken || dropped ? '0 : pending_q[b][c][k])
                + (counting ? PENDING_W'(step[c][k]) : '0);
          end
        end
      end
    end
  end

  // DRAIN
  // Rows of the snapshot set go first. Nothing is picked while a read waits, so the RAM queue
  // empties and the read is served.
  logic [1:0][CTX_ROWS-1:0] candidate;
  logic [CTX_ROWS-1:0] chosen_rows;
  logic [ROW_W-1:0] next_row_q;
  logic read_hold;
  logic ram_inc_space;
  logic inc_valid_q;
  logic inc_set_q;
  logic [ROW_W-1:0] inc_row_q;
  logic [ROW_COUNTERS-1:0][PENDING_W-1:0] inc_amount_q;
  logic [ROW_COUNTERS-1:0][PENDING_W-1:0] pick_amount;
  logic snapshot_set;

  assign snapshot_set = !live_next;

  always_comb begin
    for (int unsigned b = 0; b < 2; b++) begin
      for (int unsigned r = 0; r < CTX_ROWS; r++) begin
        candidate[b][r] = 1'b0;
        for (int unsigned i = 0; i < CTX_PER_ROW; i++) begin
          candidate[b][r] |= pending_q[b][r*CTX_PER_ROW+i] != '0;
        end
      end
    end
    // The set being dropped in a tick cycle is never drained.
    if (pm_tick_q) begin
      candidate[cleared_set] = '0;
    end
  end

  always_comb begin
    pick_set = candidate[snapshot_set] != '0 ? snapshot_set : live_next;
    chosen_rows = candidate[pick_set];
    pick_valid = 1'b0;
    pick_row = '0;
    if (!read_hold && ram_inc_space) begin
      for (int unsigned r = 0; r < CTX_ROWS; r++) begin
        if (chosen_rows[r] && ROW_W'(r) >= next_row_q && !pick_valid) begin
          pick_valid = 1'b1;
          pick_row   = ROW_W'(r);
        end
      end
      for (int unsigned r = 0; r < CTX_ROWS; r++) begin
        if (chosen_rows[r] && !pick_valid) begin
          pick_valid = 1'b1;
          pick_row   = ROW_W'(r);
        end
      end
    end
    for (int unsigned i = 0; i < CTX_PER_ROW; i++) begin
      for (int unsigned k = 0; k < CTX_COUNTERS; k++) begin
        pick_amount[i*CTX_COUNTERS+k] = pending_q[pick_set][CTX_PER_ROW*pick_row+i][k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_row_q <= '0;
      inc_valid_q <= 1'b0;
      inc_set_q <= 1'b0;
      inc_row_q <= '0;
      inc_amount_q <= '0;
    end else begin
      inc_valid_q <= pick_valid;
      if (pick_valid) begin
        next_row_q <= pick_row == ROW_W'(CTX_ROWS - 1) ? '0 : pick_row + 1'b1;
        inc_set_q <= pick_set;
        inc_row_q <= pick_row;
        inc_amount_q <= pick_amount;
      end
    end
  end

  // A request of the dropped set that is still in flight at the tick is dropped with it.
  logic ram_inc_valid;
  logic ram_inc_snapshot;

  assign ram_inc_valid = inc_valid_q && !(pm_tick_q && inc_set_q == cleared_set);
  assign ram_inc_snapshot = inc_set_q != live_next;

  // READ
  // A read returns the RAM row plus what is still pending for it, both taken in the cycle that
  // the RAM serves the read.
  logic rd_waiting_q;
  logic [CTX_W-1:0] rd_ctx_q;
  logic [COUNTER_W-1:0] rd_counter_q;
  logic rd_snapshot_q;
  logic [PENDING_W-1:0] rd_pending_q;
  logic ram_rd_ready;
  logic ram_rd_data_valid;
  logic [ROW_COUNTERS-1:0][AXIL_DATA_W-1:0] ram_rd_data;
  logic rd_set;
  logic [PENDING_W-1:0] rd_pending;

  assign read_hold = ctx_rd_start || rd_waiting_q;
  assign rd_set = live_next ^ rd_snapshot_q;
  assign rd_pending = pm_tick_q && rd_set == cleared_set ? '0 :
      pending_q[rd_set][ctx_index(rd_ctx_q)][rd_counter_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_waiting_q <= 1'b0;
      rd_ctx_q <= '0;
      rd_counter_q <= '0;
      rd_snapshot_q <= 1'b0;
      rd_pending_q <= '0;
    end else begin
      if (ctx_rd_start) begin
        rd_waiting_q <= 1'b1;
        rd_ctx_q <= ctx_rd_ctx;
        rd_counter_q <= ctx_rd_counter;
        rd_snapshot_q <= ctx_rd_snapshot;
      end else if (ram_rd_ready) begin
        rd_waiting_q <= 1'b0;
      end
      if (ram_rd_ready) begin
        rd_pending_q <= rd_pending;
      end
    end
  end

  assign ctx_rd_done = ram_rd_data_valid;
  // A row holds a power-of-two number of contexts, so row and column are a shift and a mask.
  logic [CTX_INDEX_W-1:0] rd_ctx_row;
  logic [ROW_W-1:0] rd_row;
  logic [$clog2(ROW_COUNTERS)-1:0] rd_column;

  assign rd_ctx_row = ctx_index(rd_ctx_q) >> PER_ROW_SHIFT;
  assign rd_row = rd_ctx_row[ROW_W-1:0];
  assign rd_column = $clog2(ROW_COUNTERS)'(
      (rd_ctx_q & CTX_W'(CTX_PER_ROW - 1)) * CTX_W'(CTX_COUNTERS) + CTX_W'(rd_counter_q));
  assign ctx_rd_data = ram_rd_data[rd_column] + AXIL_DATA_W'(rd_pending_q);

  am_cnt_sram #(
      .ROWS       (CTX_ROWS),
      .COUNTERS   (ROW_COUNTERS),
      .WIDTH      (AXIL_DATA_W),
      .INC_W      (PENDING_W),
      .QUEUE_DEPTH(4)
  ) u_banks (
      .clk          (clk),
      .rst_n        (rst_n),
      .flip         (pm_tick_q),
      .live_bank    (live_bank),
      .inc_valid    (ram_inc_valid),
      .inc_snapshot (ram_inc_snapshot),
      .inc_row      (inc_row_q),
      .inc_amount   (inc_amount_q),
      .inc_space    (ram_inc_space),
      .rd_valid     (rd_waiting_q),
      .rd_ready     (ram_rd_ready),
      .rd_snapshot  (rd_snapshot_q),
      .rd_row       (rd_row),
      .rd_data_valid(ram_rd_data_valid),
      .rd_data      (ram_rd_data)
  );

endmodule
