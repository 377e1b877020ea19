// Assertions for am_ltx, bound into the design from the testbench.
module am_ltx_chk
  import am_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 32,
    localparam int unsigned LEVEL_W = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic                        enable,
    input logic                        ltx_gmx_pull,
    input logic        [WORD_BITS-1:0] ltx_gbx_data,
    input logic                        ltx_gbx_valid,
    input logic                        gbx_ltx_ready,
    input logic                        ltx_csr_evt_valid,
    input am_ltx_evt_t                 ltx_csr_evt,

    input logic               fifo_store,
    input logic               fifo_pop,
    input logic               fifo_overrun,
    input logic [LEVEL_W-1:0] fifo_level,
    input logic               underrun,
    input logic               produce,
    input logic [ BEAT_W-1:0] beat_index,
    input logic [ BEAT_W-1:0] beat_count
);

  // GEARBOX HANDSHAKE
  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    ltx_gbx_valid && !gbx_ltx_ready |=> ltx_gbx_valid && $stable(
      ltx_gbx_data
  ));

  always @(posedge clk) begin
    if (!rst_n) begin
      a_no_valid_in_reset : assert (!ltx_gbx_valid);
    end
  end

  // SKEW FIFO
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level <= LEVEL_W'(FIFO_DEPTH));

  a_no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_level != '0);

  a_no_store_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_store |-> fifo_level != LEVEL_W'(FIFO_DEPTH));

  a_overrun_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_overrun |-> fifo_level == LEVEL_W'(FIFO_DEPTH));

  a_underrun_only_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) underrun |-> fifo_level == '0);

  a_no_pull_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> !ltx_gmx_pull);

  // A port whose gearbox holds ready low for more than 64 cycles stops pulling
  logic [6:0] ready_low_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_low_cycles <= '0;
    end else if (gbx_ltx_ready) begin
      ready_low_cycles <= '0;
    end else if (ready_low_cycles != '1) begin
      ready_low_cycles <= ready_low_cycles + 1'b1;
    end
  end

  a_no_pull_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) ready_low_cycles > 7'd65 |-> !ltx_gmx_pull);

  // EVENTS
  a_overrun_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_overrun |=> ltx_csr_evt_valid && ltx_csr_evt.overrun);

  a_disable_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    $fell(enable) |=> ltx_csr_evt_valid && ltx_csr_evt.overrun);

  a_underrun_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    underrun |=> ltx_csr_evt_valid && ltx_csr_evt.underrun);

  a_event_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    ltx_csr_evt_valid |-> ltx_csr_evt.overrun || ltx_csr_evt.underrun);

  // BEAT SEQUENCE
  // A new beat either follows the last one or starts a frame.
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    produce |-> beat_index == '0
        || beat_index == (beat_count == BEAT_W'(OTU_BEATS - 1) ? '0 : beat_count + 1'b1));

endmodule
