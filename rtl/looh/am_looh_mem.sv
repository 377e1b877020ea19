// One-port memory of one or more 256 x 256 macros, one row per access.
module am_looh_mem
  import am_looh_pkg::*;
#(
    parameter  int unsigned BANKS  = 1,
    parameter  int unsigned WIDTH  = RAM_BITS,
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 0,
    localparam int unsigned ADDR_W = 8 + BANK_W
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              mem_en,
    input  logic              mem_we,
    input  logic [ADDR_W-1:0] mem_addr,
    input  logic [ WIDTH-1:0] mem_wdata,
    output logic [ WIDTH-1:0] mem_rdata
);

  logic [BANKS-1:0][RAM_BITS-1:0] bank_rdata;

  if (BANKS > 1) begin : g_banks
    logic [BANK_W-1:0] bank_sel;
    logic [BANK_W-1:0] read_bank_q;

    assign bank_sel = mem_addr[ADDR_W-1-:BANK_W];

    for (genvar b = 0; b < BANKS; b++) begin : g_bank
      localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(b);

      am_ram_sp #(
          .DEPTH(RAM_ROWS),
          .WIDTH(RAM_BITS)
      ) u_ram (
          .clk      (clk),
          .ram_en   (mem_en && bank_sel == BANK_ID),
          .ram_we   (mem_we),
          .ram_addr (mem_addr[7:0]),
          .ram_wdata(RAM_BITS'(mem_wdata)),
          .ram_rdata(bank_rdata[b])
      );
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_bank_q <= '0;
      end else if (mem_en && !mem_we) begin
        read_bank_q <= bank_sel;
      end
    end

    assign mem_rdata = WIDTH'(bank_rdata[read_bank_q]);
  end else begin : g_single
    am_ram_sp #(
        .DEPTH(RAM_ROWS),
        .WIDTH(RAM_BITS)
    ) u_ram (
        .clk      (clk),
        .ram_en   (mem_en),
        .ram_we   (mem_we),
        .ram_addr (mem_addr[7:0]),
        .ram_wdata(RAM_BITS'(mem_wdata)),
        .ram_rdata(bank_rdata[0])
    );

    assign mem_rdata = WIDTH'(bank_rdata[0]);
  end

endmodule
