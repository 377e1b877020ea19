// One-port RAM with a one-cycle registered read, mapped to the ASAP7 fakeram.
module am_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_en,
    input  logic              ram_we,
    input  logic [ADDR_W-1:0] ram_addr,
    input  logic [ WIDTH-1:0] ram_wdata,
    output logic [ WIDTH-1:0] ram_rdata
);

  // MACRO OR FLOPS
  // Arrays of 4096 bits or more go to a PDK macro; smaller ones stay in flops.
  if (DEPTH == 256 && WIDTH == 256) begin : g_fakeram_256x256
    fakeram7_256x256 u_macro (
        .clk   (clk),
        .ce_in (ram_en),
        .we_in (ram_we),
        .addr_in(ram_addr),
        .wd_in (ram_wdata),
        .rd_out(ram_rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_fakeram_64x256
    fakeram7_64x256 u_macro (
        .clk   (clk),
        .ce_in (ram_en),
        .we_in (ram_we),
        .addr_in(ram_addr),
        .wd_in (ram_wdata),
        .rd_out(ram_rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk) begin
      if (ram_en && ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en && !ram_we) begin
        ram_rdata <= mem_q[ram_addr];
      end
    end
  end

endmodule
