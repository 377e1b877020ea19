// Assertions on beat order, fixed delay, solver occupancy and correction timing of am_fecd.
module am_fecd_chk
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         lrx_fecd_valid,
    input am_beat_t     lrx_fecd_beat,
    input logic         fecd_ohm_valid,
    input am_beat_t     fecd_ohm_beat,
    input logic         fecd_csr_evt_valid,
    input am_fecd_evt_t fecd_csr_evt,

    input logic syn_kes_valid,
    input logic syn_kes_skip,
    input logic kes_queue_busy,
    input logic kes_load,
    input logic kes_recirculate,
    input logic kes_apply_refused,

    input logic       [CHIEN_ENGINES-1:0] chien_take,
    input logic       [CHIEN_ENGINES-1:0] chien_sweep_valid,
    input logic       [CHIEN_ENGINES-1:0] chien_sweep_last,
    input logic       [CHIEN_ENGINES-1:0] chien_list_done,
    input logic       [CHIEN_ENGINES-1:0] chien_forney_active,
    input logic       [CHIEN_ENGINES-1:0] chien_apply_valid,
    input fix_write_t [CHIEN_ENGINES-1:0] chien_apply_write,

    input logic                      locate_valid_q,
    input logic [1:0][ROW_TAG_W-1:0] locate_tag_q,

    input logic                    delay_access,
    input logic [DELAY_BANK_W-1:0] delay_write_bank,
    input logic [DELAY_BANK_W-1:0] delay_read_bank
);

  localparam int unsigned LATENCY_CYCLES = 6;
  localparam int unsigned HISTORY = 512;
  localparam int unsigned QUIET_BEATS = 2 * OTU_BEATS;

  // SHADOW OF THE INPUT STREAM
  int unsigned in_count;
  int unsigned out_count;
  int unsigned quiet_beats;
  logic [BEAT_W-1:0] last_index;
  logic [SIDEBAND_W-1:0] history[HISTORY];
  logic [LATENCY_CYCLES-1:0] expect_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= 0;
      out_count <= 0;
      quiet_beats <= 0;
      expect_valid <= '0;
      last_index <= '0;
    end else begin
      expect_valid <= {expect_valid[LATENCY_CYCLES-2:0], lrx_fecd_valid && in_count >= DELAY_BEATS};
      if (lrx_fecd_valid) begin
        history[in_count%HISTORY] <= {lrx_fecd_beat.align, lrx_fecd_beat.index};
        in_count <= in_count + 1;
        last_index <= lrx_fecd_beat.index;
        if (in_count != 0 && lrx_fecd_beat.index == (last_index == BEAT_W'(OTU_BEATS - 1) ?
            '0 : last_index + 1'b1)) begin
          quiet_beats <= quiet_beats + 1;
        end else begin
          quiet_beats <= 0;
        end
      end
      if (fecd_ohm_valid) begin
        out_count <= out_count + 1;
      end
    end
  end

  // BEAT ORDER AND DELAY
  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lrx_fecd_valid |-> lrx_fecd_beat.index < BEAT_W'(OTU_BEATS));

  a_fixed_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
    fecd_ohm_valid == expect_valid[LATENCY_CYCLES-1]);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fecd_ohm_valid |-> {fecd_ohm_beat.align, fecd_ohm_beat.index} == history[out_count%HISTORY]);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fecd_ohm_valid, fecd_csr_evt_valid}
  ));

  // ONE-PORT BANKS
  a_bank_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    delay_access |-> delay_write_bank != delay_read_bank);

  // SOLVER OCCUPANCY
  a_clean_row_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_kes_valid && !syn_kes_skip |-> !kes_queue_busy);

  a_ring_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(kes_load && kes_recirculate));

  for (genvar e = 0; e < CHIEN_ENGINES; e++) begin : g_engine
    a_sweep_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      chien_take[e] |-> !chien_sweep_valid[e] || chien_sweep_last[e]);

    a_forney_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      chien_list_done[e] |-> !chien_forney_active[e]);
  end

  // CORRECTIONS READY BEFORE THE ROW LEAVES
  // After two frames without a jump, no row buffer is written while the output reads it.
  logic [1:0] write_parity;

  always_comb begin
    write_parity = '0;
    for (int unsigned e = 0; e < CHIEN_ENGINES; e++) begin
      if (chien_apply_valid[e]) begin
        write_parity[chien_apply_write[e].tag[0]] = 1'b1;
      end
    end
  end

  a_fix_before_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    locate_valid_q && quiet_beats >= QUIET_BEATS |->
      !write_parity[locate_tag_q[0][0]] && !write_parity[locate_tag_q[1][0]]);

  // EVENT RANGE
  a_event_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    fecd_csr_evt_valid |-> fecd_csr_evt.bytes <= 6'(WORD_BYTES) &&
      fecd_csr_evt.uncorrectable <= 5'(CHIEN_ENGINES + FEC_CODEWORDS));

  // SOLVER LATENCY AND REFUSED ROWS
  // Latency counts cycles from the row hand-off to the last correction write of that row.
  int unsigned job_age;
  int unsigned max_fix_latency;
  int unsigned refused_rows;
  logic job_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_age <= 0;
      job_open <= 1'b0;
      max_fix_latency <= 0;
      refused_rows <= 0;
    end else begin
      if (kes_apply_refused) begin
        refused_rows <= refused_rows + 1;
      end
      if (syn_kes_valid && !syn_kes_skip && !kes_apply_refused) begin
        job_age  <= 1;
        job_open <= 1'b1;
      end else if (job_open) begin
        job_age <= job_age + 1;
      end
      if (job_open && chien_apply_valid[CHIEN_ENGINES-1] &&
          chien_apply_write[CHIEN_ENGINES-1].codeword == CODEWORD_W'(FEC_CODEWORDS - 1) &&
          chien_apply_write[CHIEN_ENGINES-1].entry == ENTRY_W'(FIX_ENTRIES - 1)) begin
        job_open <= 1'b0;
        if (job_age > max_fix_latency) begin
          max_fix_latency <= job_age;
        end
      end
    end
  end

endmodule
