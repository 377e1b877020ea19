// Beat delay line of 255 valid beats in four one-port RAM banks.
module am_fecd_delay
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     in_delay_valid,
    input am_beat_t in_delay_beat,

    output logic     delay_apply_valid_q,
    output am_beat_t delay_apply_beat_q
);

  localparam int unsigned BANK_ADDR_W = $clog2(DELAY_DEPTH);

  logic [DELAY_PTR_W-1:0] write_ptr_q;
  logic [DELAY_PTR_W-1:0] read_ptr;
  logic [DELAY_PTR_W-1:0] fill_q;
  logic primed;
  logic read_valid_q;
  logic [DELAY_BANK_W-1:0] read_bank_q;
  logic [DELAY_BANKS-1:0][WORD_BITS-1:0] bank_data;
  logic [DELAY_BANKS-1:0][SIDEBAND_W-1:0] bank_sideband;

  // POINTERS
  // The read slot is the one written 255 beats ago, which always sits in another bank than the
  // write because 255 is not a multiple of the bank count.
  assign read_ptr = write_ptr_q - DELAY_PTR_W'(DELAY_BEATS);

  // Nothing leaves until 255 beats have entered since reset, so stale RAM words never reach
  // the output.
  assign primed   = fill_q == DELAY_PTR_W'(DELAY_BEATS);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      fill_q <= '0;
      read_valid_q <= 1'b0;
      read_bank_q <= '0;
    end else begin
      read_valid_q <= in_delay_valid && primed;
      if (in_delay_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
        read_bank_q <= read_ptr[DELAY_BANK_W-1:0];
        if (!primed) begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  // BANKS
  for (genvar b = 0; b < DELAY_BANKS; b++) begin : g_bank
    localparam logic [DELAY_BANK_W-1:0] BANK = DELAY_BANK_W'(unsigned'(b));
    logic bank_write;
    logic bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;

    assign bank_write = in_delay_valid && write_ptr_q[DELAY_BANK_W-1:0] == BANK;
    assign bank_read = in_delay_valid && primed && read_ptr[DELAY_BANK_W-1:0] == BANK;
    assign bank_addr = bank_write ? write_ptr_q[DELAY_PTR_W-1:DELAY_BANK_W] :
        read_ptr[DELAY_PTR_W-1:DELAY_BANK_W];

    am_ram_sp #(
        .DEPTH(DELAY_DEPTH),
        .WIDTH(WORD_BITS)
    ) u_data (
        .clk      (clk),
        .ram_en   (bank_write || bank_read),
        .ram_we   (bank_write),
        .ram_addr (bank_addr),
        .ram_wdata(in_delay_beat.data),
        .ram_rdata(bank_data[b])
    );

    am_ram_sp #(
        .DEPTH(DELAY_DEPTH),
        .WIDTH(SIDEBAND_W)
    ) u_sideband (
        .clk      (clk),
        .ram_en   (bank_write || bank_read),
        .ram_we   (bank_write),
        .ram_addr (bank_addr),
        .ram_wdata({in_delay_beat.align, in_delay_beat.index}),
        .ram_rdata(bank_sideband[b])
    );
  end

  // READ CAPTURE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_apply_valid_q <= 1'b0;
    end else begin
      delay_apply_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      delay_apply_beat_q <= '{
          fec_fail: 1'b0,
          align: bank_sideband[read_bank_q][SIDEBAND_W-1-:$bits(am_align_t)],
          index: bank_sideband[read_bank_q][BEAT_W-1:0],
          data: bank_data[read_bank_q]
      };
    end
  end

endmodule
