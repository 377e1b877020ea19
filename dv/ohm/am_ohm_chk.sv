// Assertions on the am_ohm ports, bound from the testbench.
module am_ohm_chk
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         fecd_ohm_valid,
    input am_beat_t     fecd_ohm_beat,
    input logic         ohm_gdm_valid,
    input am_odu_word_t ohm_gdm_word,
    input logic         ohm_port_sf,
    input logic         ohm_ltx_back_valid,
    input am_back_t     ohm_ltx_back,
    input logic         ohm_csr_evt_valid,
    input am_ohm_evt_t  ohm_csr_evt
);

  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(OTU_BEATS - 1);
  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);
  localparam logic [WORD_BITS-1:0] AIS_ROW1 = {
    8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, {(WORD_BITS - 56) {1'b1}}
  };

  // FRAME COUNTS
  // Words of a frame leave within a few cycles of its last data beat, well
  // before beat 0 of the next frame, so counting from beat 0 to beat 0 works
  // when both frame starts followed beat 509.
  logic [BEAT_W-1:0] last_beat_q;
  logic beat_in_order;
  logic beats_whole_q;
  logic [9:0] beat_count_q;
  logic [9:0] word_count_q;
  logic frame_start;

  assign beat_in_order = (last_beat_q == LAST_BEAT) ? fecd_ohm_beat.index == '0
                                                     : fecd_ohm_beat.index == last_beat_q + 1'b1;
  assign frame_start = fecd_ohm_valid && fecd_ohm_beat.index == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_beat_q   <= LAST_BEAT;
      beats_whole_q <= 1'b0;
      beat_count_q  <= '0;
      word_count_q  <= '0;
    end else begin
      if (fecd_ohm_valid) begin
        last_beat_q <= fecd_ohm_beat.index;
      end
      if (frame_start) begin
        beats_whole_q <= beat_in_order;
        beat_count_q  <= 10'd1;
        word_count_q  <= '0;
      end else begin
        if (fecd_ohm_valid) begin
          beats_whole_q <= beats_whole_q & beat_in_order;
          beat_count_q  <= beat_count_q + 1'b1;
        end
        if (ohm_gdm_valid) begin
          word_count_q <= word_count_q + 1'b1;
        end
      end
    end
  end

  a_words_per_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
      frame_start && beats_whole_q && beat_count_q == 10'(OTU_BEATS) && beat_in_order
      |-> word_count_q == 10'(ODU_WORDS));

  // INDEX ORDER
  logic [WORD_W-1:0] last_word_q;
  logic input_slip_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_word_q  <= LAST_WORD;
      input_slip_q <= 1'b1;
    end else begin
      if (ohm_gdm_valid) begin
        last_word_q <= ohm_gdm_word.index;
      end
      if (fecd_ohm_valid && !beat_in_order) begin
        input_slip_q <= 1'b1;
      end else if (ohm_gdm_valid && ohm_gdm_word.index == '0) begin
        input_slip_q <= 1'b0;
      end
    end
  end

  a_beat_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      fecd_ohm_valid |-> fecd_ohm_beat.index <= LAST_BEAT);

  a_word_index_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      ohm_gdm_valid |-> ohm_gdm_word.index <= LAST_WORD);

  a_word_index_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      ohm_gdm_valid && !input_slip_q && last_word_q != LAST_WORD
      |-> ohm_gdm_word.index == last_word_q + 1'b1);

  a_word_known :
  assert property (@(posedge clk) disable iff (!rst_n) ohm_gdm_valid |-> !$isunknown(
      {ohm_gdm_word.sf, ohm_gdm_word.index}
  ));

  // A word leaves three cycles after its beat and carries that beat's miss flag
  a_skip_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      ohm_gdm_valid |-> ohm_gdm_word.skip == $past(fecd_ohm_beat.align.miss, 3));

  // SERVER FAILURE
  a_sf_carries_ais :
  assert property (@(posedge clk) disable iff (!rst_n)
      ohm_gdm_valid && ohm_gdm_word.sf
      |-> ohm_gdm_word.data == ((ohm_gdm_word.index == '0) ? AIS_ROW1 : '1));

  a_sf_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ohm_port_sf));

  // COUNTS
  logic [LEVELS:0][3:0] evt_bip;
  logic [LEVELS:0][3:0] back_bei;

  assign evt_bip  = {ohm_csr_evt.sm_bip, ohm_csr_evt.bip};
  assign back_bei = {ohm_ltx_back.sm_bei, ohm_ltx_back.bei};

  for (genvar m = 0; m <= LEVELS; m++) begin : g_count
    a_bip_at_most_8 :
    assert property (@(posedge clk) disable iff (!rst_n) ohm_csr_evt_valid |-> evt_bip[m] <= 4'd8);

    a_back_bei_at_most_8 :
    assert property (@(posedge clk) disable iff (!rst_n)
        ohm_ltx_back_valid |-> back_bei[m] <= 4'd8);
  end

  a_back_with_event :
  assert property (@(posedge clk) disable iff (!rst_n) ohm_csr_evt_valid |-> ohm_ltx_back_valid);

endmodule
