// Assertions on the framer output stream, status and events.
module am_lrx_chk
  import am_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           gbx_lrx_valid,
    input logic           lrx_fecd_valid,
    input am_beat_t       lrx_fecd_beat,
    input am_lrx_status_t lrx_csr_status,
    input logic           lrx_csr_evt_valid,
    input am_lrx_evt_t    lrx_csr_evt
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(OTU_BEATS - 1);

  // HISTORY OF THE LAST OUTPUT BEAT
  logic seen_q;
  logic [BEAT_W-1:0] index_q;
  am_align_t align_q;
  logic [2:0] bad_fas_q;

  logic fas_ok;
  assign fas_ok = lrx_fecd_beat.data[WORD_BITS-1-:FAS_BITS] == FAS_PATTERN;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q <= 1'b0;
      index_q <= '0;
      align_q <= '1;
      bad_fas_q <= '0;
    end else if (lrx_fecd_valid) begin
      seen_q  <= 1'b1;
      index_q <= lrx_fecd_beat.index;
      align_q <= lrx_fecd_beat.align;
      if (lrx_fecd_beat.index == '0) begin
        bad_fas_q <= (lrx_fecd_beat.align.oof || fas_ok) ? '0 : bad_fas_q + 1'b1;
      end
    end
  end

  // OUTPUT STREAM
  a_one_out_per_in :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_fecd_valid |-> $past(gbx_lrx_valid));

  a_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_fecd_valid |-> lrx_fecd_beat.index <= LAST_BEAT);

  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && seen_q |->
      lrx_fecd_beat.index == '0 || lrx_fecd_beat.index == index_q + 1'b1);

  a_in_frame_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && seen_q && align_q.oof && !lrx_fecd_beat.align.oof |->
      lrx_fecd_beat.index == '0 && fas_ok);

  a_oof_entry_at_frame_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && seen_q && !align_q.oof && lrx_fecd_beat.align.oof |->
      lrx_fecd_beat.index == '0);

  // In frame, at most four frames in a row may lack the FAS before OOF is declared.
  a_fas_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && !lrx_fecd_beat.align.oof && lrx_fecd_beat.index == '0 |->
      fas_ok || bad_fas_q < 3'd4);

  a_lof_rises_out_of_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && seen_q && !align_q.lof && lrx_fecd_beat.align.lof |->
      lrx_fecd_beat.align.oof);

  a_lom_rises_out_of_multiframe :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_fecd_valid && seen_q && !align_q.lom && lrx_fecd_beat.align.lom |->
      lrx_fecd_beat.align.oom);

  // STATUS AND EVENTS
  a_los_clears :
  assert property (@(posedge clk) disable iff (!rst_n) gbx_lrx_valid |=> !lrx_csr_status.los);

  a_event_valid :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_csr_evt_valid == (|lrx_csr_evt));

  a_event_needs_beat :
  assert property (@(posedge clk) disable iff (!rst_n) lrx_csr_evt_valid |-> $past(gbx_lrx_valid));

  a_oof_entry_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      lrx_csr_evt.oof_entry |-> lrx_csr_evt.fas_error && lrx_csr_status.align.oof);

endmodule
