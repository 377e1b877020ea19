// Job queue of one tap: a RAM FIFO with a two-entry prefetch in front of the engine.
module am_looh_queue
  import am_pkg::*;
  import am_looh_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         tap_job_valid,
    input am_looh_job_t tap_job,

    output logic         queue_head_valid,
    output am_looh_job_t queue_head,
    input  logic         engine_pop,

    output logic queue_overflow
);

  localparam int unsigned JOB_W = $bits(am_looh_job_t);

  // RAM POINTERS
  logic [QUEUE_W-1:0] write_ptr_q;
  logic [QUEUE_W-1:0] read_ptr_q;
  logic [QUEUE_W:0] ram_count_q;
  logic read_inflight_q;

  // PREFETCH
  am_looh_job_t [1:0] prefetch_q;
  logic [1:0] prefetch_count_q;
  logic [1:0] prefetch_after_pop;

  assign queue_head_valid = prefetch_count_q != '0;
  assign queue_head = prefetch_q[0];
  assign prefetch_after_pop = prefetch_count_q - 2'(engine_pop && queue_head_valid);

  // A job goes straight to the prefetch when nothing older is in the RAM or on its way.
  logic direct;
  logic ram_push;
  logic ram_read;
  logic ram_full;

  assign direct = tap_job_valid && ram_count_q == '0 && !read_inflight_q
      && prefetch_after_pop < 2'd2;
  assign ram_full = ram_count_q == (QUEUE_W + 1)'(QUEUE_DEPTH);
  assign ram_push = tap_job_valid && !direct && !ram_full;
  assign ram_read = !tap_job_valid && ram_count_q != '0
      && (prefetch_count_q + 2'(read_inflight_q)) < 2'd2;
  assign queue_overflow = tap_job_valid && !direct && ram_full;

  logic [JOB_W-1:0] ram_rdata;

  am_looh_mem #(
      .BANKS(1),
      .WIDTH(JOB_W)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .mem_en   (ram_push || ram_read),
      .mem_we   (ram_push),
      .mem_addr (ram_push ? write_ptr_q : read_ptr_q),
      .mem_wdata(tap_job),
      .mem_rdata(ram_rdata)
  );

  // POINTERS AND PREFETCH UPDATE
  am_looh_job_t arrival;
  logic arrival_valid;

  assign arrival_valid = direct || read_inflight_q;
  assign arrival = direct ? tap_job : am_looh_job_t'(ram_rdata);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      read_inflight_q <= 1'b0;
      prefetch_q <= '0;
      prefetch_count_q <= '0;
    end else begin
      read_inflight_q <= ram_read;
      if (ram_push) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ram_read) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      ram_count_q <= ram_count_q + (QUEUE_W + 1)'(ram_push) - (QUEUE_W + 1)'(ram_read);

      // Shift out the popped head, then append the arrival
      if (engine_pop && queue_head_valid) begin
        prefetch_q[0] <= prefetch_q[1];
      end
      if (arrival_valid) begin
        prefetch_q[prefetch_after_pop[0]] <= arrival;
      end
      prefetch_count_q <= prefetch_after_pop + 2'(arrival_valid);
    end
  end

endmodule
