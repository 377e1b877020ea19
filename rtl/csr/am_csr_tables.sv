// Slot and context tables of the register block, both banks, with the table broadcast.
module am_csr_tables
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write path
    input logic                   wbank,
    input logic                   write_table,
    input logic                   write_slot,
    input logic                   write_ctx,
    input logic                   ctx_rmw_read,
    input logic [      CTX_W-1:0] write_index,
    input logic [            1:0] write_word,
    input logic [AXIL_DATA_W-1:0] write_data,

    // Read path
    input  logic                       read_s1,
    input  logic           [CTX_W-1:0] read_index_s1,
    input  logic           [CTX_W-1:0] read_index_s2,
    output am_slot_entry_t             read_slot_entry,
    output am_ctx_cfg_t                read_ctx_entry,

    // Broadcast
    output logic       csr_tbl_wr_valid,
    output am_tbl_wr_t csr_tbl_wr
);

  localparam int unsigned CTX_RAM_DEPTH = 256;
  localparam int unsigned CTX_RAM_WIDTH = 256;
  localparam int unsigned CTX_RAM_ADDR_W = $clog2(CTX_RAM_DEPTH);

  am_slot_entry_t [1:0][SLOTS-1:0] slot_table_q;
  logic [1:0][CONTEXTS-1:0] ctx_valid_q;
  logic write_known;  // the entry is below CONTEXTS and has been written
  logic read_known;
  logic [CTX_INDEX_W-1:0] read_at;
  am_ctx_cfg_t ctx_entry_old;
  am_ctx_cfg_t ctx_entry_new;
  am_ctx_cfg_t ctx_ram_entry;
  logic tbl_wr_valid_q;
  am_tbl_wr_t tbl_wr_q;
  logic read_bank_q;
  logic ctx_ram_en;
  logic ctx_ram_we;
  logic [CTX_RAM_ADDR_W-1:0] ctx_ram_addr;
  logic [CTX_RAM_WIDTH-1:0] ctx_ram_wdata;
  logic [CTX_RAM_WIDTH-1:0] ctx_ram_rdata;

  assign ctx_ram_entry = am_ctx_cfg_t'(ctx_ram_rdata[$bits(am_ctx_cfg_t)-1:0]);
  assign write_known   = ctx_valid(write_index) && ctx_valid_q[wbank][ctx_index(write_index)];
  assign ctx_entry_old = write_known ? ctx_ram_entry : '0;

  // CONTEXT TABLE RAM
  // The write path reads in ctx_rmw_read and writes in the next cycle, and a register read
  // reads in stage 1. The register block holds the read handshake off in ctx_rmw_read, so
  // the two never meet.
  always_comb begin
    ctx_ram_en = 1'b0;
    ctx_ram_we = 1'b0;
    ctx_ram_addr = {wbank, read_index_s1};
    ctx_ram_wdata = CTX_RAM_WIDTH'(ctx_entry_new);
    if (ctx_rmw_read) begin
      ctx_ram_en   = 1'b1;
      ctx_ram_addr = {wbank, write_index};
    end else if (write_table && write_ctx) begin
      ctx_ram_en   = 1'b1;
      ctx_ram_we   = 1'b1;
      ctx_ram_addr = {wbank, write_index};
    end else if (read_s1) begin
      ctx_ram_en = 1'b1;
    end
  end

  am_ram_sp #(
      .DEPTH(CTX_RAM_DEPTH),
      .WIDTH(CTX_RAM_WIDTH)
  ) u_ctx_ram (
      .clk      (clk),
      .ram_en   (ctx_ram_en),
      .ram_we   (ctx_ram_we),
      .ram_addr (ctx_ram_addr),
      .ram_wdata(ctx_ram_wdata),
      .ram_rdata(ctx_ram_rdata)
  );

  // ENTRY UPDATE
  always_comb begin
    ctx_entry_new = ctx_entry_old;
    case (write_word)
      2'd0: begin
        ctx_entry_new.enable = write_data[0];
        ctx_entry_new.kind = am_odu_kind_e'(write_data[3:1]);
        ctx_entry_new.sub = write_data[4];
        ctx_entry_new.parent = write_data[14:8];
        ctx_entry_new.slot_count = write_data[22:16];
        ctx_entry_new.first_slot = write_data[30:24];
      end
      2'd1: ctx_entry_new.carrier_slots = write_data[CARRIER_SLOTS_MAX-1:0];
      default: ctx_entry_new.cm_nominal = write_data;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_table_q <= '0;
      ctx_valid_q <= '0;
      read_bank_q <= 1'b0;
      tbl_wr_valid_q <= 1'b0;
      tbl_wr_q <= '0;
    end else begin
      if (read_s1) begin
        read_bank_q <= wbank;
      end
      tbl_wr_valid_q <= write_table;
      if (write_table) begin
        tbl_wr_q.bank <= wbank;
        tbl_wr_q.is_ctx <= write_ctx;
        tbl_wr_q.index <= write_index;
        tbl_wr_q.slot <= write_ctx ? '0 : am_slot_entry_t'(write_data[7:0]);
        tbl_wr_q.cfg <= write_ctx ? ctx_entry_new : '0;
      end
      if (write_table && write_slot) begin
        slot_table_q[wbank][write_index] <= am_slot_entry_t'(write_data[7:0]);
      end
      if (write_table && write_ctx) begin
        ctx_valid_q[wbank][ctx_index(write_index)] <= 1'b1;
      end
    end
  end

  assign csr_tbl_wr_valid = tbl_wr_valid_q;
  assign csr_tbl_wr = tbl_wr_q;

  // READBACK
  assign read_at = ctx_index(read_index_s2);
  assign read_slot_entry = slot_table_q[wbank][read_index_s2];
  assign read_known = ctx_valid(read_index_s2) && ctx_valid_q[read_bank_q][read_at];
  assign read_ctx_entry = read_known ? ctx_ram_entry : '0;

endmodule
