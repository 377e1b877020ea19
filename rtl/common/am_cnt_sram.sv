// Two banks of PM counters in one-port RAM, flipped on the PM-interval strobe.
module am_cnt_sram #(
    parameter  int unsigned ROWS        = 40,
    parameter  int unsigned COUNTERS    = 8,
    parameter  int unsigned WIDTH       = 32,
    parameter  int unsigned INC_W       = 4,
    parameter  int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned ROW_W       = ROWS > 1 ? $clog2(ROWS) : 1
) (
    input logic clk,
    input logic rst_n,

    // INTERVAL
    input  logic flip,
    output logic live_bank,

    // INCREMENTS
    input  logic                           inc_valid,
    input  logic                           inc_snapshot,
    input  logic [   ROW_W-1:0]            inc_row,
    input  logic [COUNTERS-1:0][INC_W-1:0] inc_amount,
    output logic                           inc_space,

    // READS
    input  logic                           rd_valid,
    output logic                           rd_ready,
    input  logic                           rd_snapshot,
    input  logic [   ROW_W-1:0]            rd_row,
    output logic                           rd_data_valid,
    output logic [COUNTERS-1:0][WIDTH-1:0] rd_data
);

  // GEOMETRY
  localparam int unsigned RAM_WIDTH = 256;
  localparam int unsigned ROW_BITS = COUNTERS * WIDTH;
  localparam int unsigned MACRO_DEPTH = 2 * ROWS <= 64 ? 64 : 256;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned MACROS = (2 * ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned SELECT_W = MACROS > 1 ? $clog2(MACROS) : 1;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POINTER_W = QUEUE_DEPTH > 1 ? $clog2(QUEUE_DEPTH) : 1;

  if (ROW_BITS > RAM_WIDTH) begin : g_row_too_wide
    $error("am_cnt_sram: COUNTERS x WIDTH exceeds the RAM width");
  end
  if (INC_W > WIDTH || QUEUE_DEPTH < 2) begin : g_bad_parameters
    $error("am_cnt_sram: INC_W above WIDTH or QUEUE_DEPTH below 2");
  end

  typedef logic [COUNTERS-1:0][INC_W-1:0] amount_t;
  typedef logic [COUNTERS-1:0][WIDTH-1:0] row_data_t;

  typedef struct packed {
    logic dead;  // dropped by a flip, passes without a RAM access
    logic bank;
    logic [ROW_W-1:0] row;
    amount_t amount;
  } entry_t;

  // BANK ROLES
  logic live_bank_q;
  logic live_next;
  logic cleared_bank;

  assign live_next = live_bank_q ^ flip;
  assign cleared_bank = !live_bank_q;
  assign live_bank = live_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_bank_q <= 1'b0;
    end else if (flip) begin
      live_bank_q <= !live_bank_q;
    end
  end

  // REQUEST QUEUE
  entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [POINTER_W-1:0] head_q;
  logic [POINTER_W-1:0] tail_q;
  logic [COUNT_W-1:0] count_q;
  logic queue_empty;
  logic queue_full;
  logic push;
  logic pop;
  entry_t head;
  entry_t incoming;

  assign queue_empty = count_q == '0;
  assign queue_full = count_q == COUNT_W'(QUEUE_DEPTH);
  assign inc_space = count_q <= COUNT_W'(QUEUE_DEPTH - 2);
  assign head = queue_q[head_q];
  assign push = inc_valid && (!queue_full || pop);

  always_comb begin
    incoming.dead = 1'b0;
    incoming.bank = live_next ^ inc_snapshot;
    incoming.row = inc_row;
    incoming.amount = inc_amount;
  end

  function automatic logic [POINTER_W-1:0] pointer_next(input logic [POINTER_W-1:0] pointer);
    return pointer == POINTER_W'(QUEUE_DEPTH - 1) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      // Queued requests of the cleared bank belong to an interval that is no longer visible.
      if (flip) begin
        for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
          if (queue_q[i].bank == cleared_bank) begin
            queue_q[i].dead <= 1'b1;
          end
        end
      end
      if (push) begin
        queue_q[tail_q] <= incoming;
        tail_q <= pointer_next(tail_q);
      end
      if (pop) begin
        head_q <= pointer_next(head_q);
      end
      if (push != pop) begin
        count_q <= pop ? count_q - 1'b1 : count_q + 1'b1;
      end
    end
  end

  // RAM SCHEDULE
  // Write-back first, then a read that may go, then the head of the queue.
  logic s2_write_q;
  logic s2_read_q;
  logic s2_bank_q;
  logic [ROW_W-1:0] s2_row_q;
  row_data_t s2_data_q;
  logic read_go;
  logic head_go;
  logic ram_enable;
  logic ram_write;
  logic access_bank;
  logic [ROW_W-1:0] access_row;
  logic [ROWS-1:0] valid_q[2];
  logic access_valid;

  assign read_go = rd_valid && !s2_write_q && queue_empty && !inc_valid;
  assign pop = !s2_write_q && !read_go && !queue_empty;
  assign head_go = pop && !head.dead && !(flip && head.bank == cleared_bank);
  assign rd_ready = read_go;
  assign ram_write = s2_write_q;
  assign ram_enable = s2_write_q || read_go || head_go;

  always_comb begin
    if (s2_write_q) begin
      access_bank = s2_bank_q;
      access_row  = s2_row_q;
    end else if (read_go) begin
      access_bank = live_next ^ rd_snapshot;
      access_row  = rd_row;
    end else begin
      access_bank = head.bank;
      access_row  = head.row;
    end
  end

  // The bank cleared in this cycle already reads as zero.
  assign access_valid = valid_q[access_bank][access_row] && !(flip && access_bank == cleared_bank);

  // RAM MACROS
  logic [MACROS-1:0][RAM_WIDTH-1:0] ram_rdata;
  logic [RAM_WIDTH-1:0] ram_wdata;
  logic [SELECT_W-1:0] access_macro;
  logic [MACRO_ADDR_W-1:0] access_address;

  logic [SELECT_W+MACRO_ADDR_W-1:0] access_word;

  assign ram_wdata = RAM_WIDTH'(s2_data_q);
  assign access_word = (SELECT_W + MACRO_ADDR_W)'({access_row, access_bank});
  assign access_macro = access_word[MACRO_ADDR_W+:SELECT_W];
  assign access_address = access_word[MACRO_ADDR_W-1:0];

  for (genvar m = 0; m < MACROS; m++) begin : g_macro
    localparam logic [SELECT_W-1:0] MACRO_ID = SELECT_W'(m);

    am_ram_sp #(
        .DEPTH(MACRO_DEPTH),
        .WIDTH(RAM_WIDTH)
    ) u_ram (
        .clk      (clk),
        .ram_en   (ram_enable && access_macro == MACRO_ID),
        .ram_we   (ram_write),
        .ram_addr (access_address),
        .ram_wdata(ram_wdata),
        .ram_rdata(ram_rdata[m])
    );
  end

  // STAGE 1, READ DATA
  logic s1_valid_q;
  logic s1_read_q;
  logic s1_bank_q;
  logic [ROW_W-1:0] s1_row_q;
  logic [SELECT_W-1:0] s1_macro_q;
  logic s1_row_valid_q;
  amount_t s1_amount_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_read_q <= 1'b0;
      s1_bank_q <= 1'b0;
      s1_row_q <= '0;
      s1_macro_q <= '0;
      s1_row_valid_q <= 1'b0;
      s1_amount_q <= '0;
    end else begin
      s1_valid_q <= read_go || head_go;
      if (read_go || head_go) begin
        s1_read_q <= read_go;
        s1_bank_q <= access_bank;
        s1_row_q <= access_row;
        s1_macro_q <= access_macro;
        s1_row_valid_q <= access_valid;
        s1_amount_q <= read_go ? amount_t'('0) : head.amount;
      end
    end
  end

  // Add, with the row still in stage 2 forwarded
  logic forward;
  row_data_t ram_row;
  row_data_t base;
  row_data_t sum;

  assign forward = s2_write_q && s2_bank_q == s1_bank_q && s2_row_q == s1_row_q;
  assign ram_row = row_data_t'(ram_rdata[s1_macro_q][ROW_BITS-1:0]);

  always_comb begin
    if (forward) begin
      base = s2_data_q;
    end else if (s1_row_valid_q) begin
      base = ram_row;
    end else begin
      base = '0;
    end
    for (int unsigned k = 0; k < COUNTERS; k++) begin
      sum[k] = base[k] + WIDTH'(s1_amount_q[k]);
    end
  end

  // STAGE 2, WRITE-BACK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_write_q <= 1'b0;
      s2_read_q  <= 1'b0;
      s2_bank_q  <= 1'b0;
      s2_row_q   <= '0;
      s2_data_q  <= '0;
    end else begin
      s2_read_q  <= s1_valid_q && s1_read_q;
      s2_write_q <= s1_valid_q && !s1_read_q && !(flip && s1_bank_q == cleared_bank);
      if (s1_valid_q) begin
        s2_bank_q <= s1_bank_q;
        s2_row_q  <= s1_row_q;
        s2_data_q <= sum;
      end
    end
  end

  assign rd_data_valid = s2_read_q;
  assign rd_data = s2_data_q;

  // VALID BITMAP
  for (genvar b = 0; b < 2; b++) begin : g_valid
    localparam logic BANK_ID = 1'(b);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[b] <= '0;
      end else if (flip && cleared_bank == BANK_ID) begin
        valid_q[b] <= '0;
      end else if (s2_write_q && s2_bank_q == BANK_ID) begin
        valid_q[b][s2_row_q] <= 1'b1;
      end
    end
  end

endmodule
