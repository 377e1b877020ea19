// Assertions on the demapper's bank, scan and output rules.
module am_gdm_chk
  import am_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              fail,
    input logic              pay_fail,
    input logic              scan_active_q,
    input logic              in_valid_q,
    input logic [WORD_W-1:0] idx,
    input logic              delay_dec_valid_q,
    input logic              pay_mf_start,
    input logic              pay_deliver,
    input logic              bank_rx_q,
    input logic              gmx_gdm_bank,
    input logic              gdm_tbuf_valid,
    input logic              gdm_pace_cm_valid,
    input logic              gdm_csr_evt_valid
);

  // Cm copy at a multiframe start must not meet the JC scan
  a_scan_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      delay_dec_valid_q && pay_mf_start |-> !scan_active_q);

  // A bank flips only at the multiframe byte of a frame, or while failed
  a_bank_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_rx_q != $past(
      bank_rx_q
  )) |-> $past(
      fail
  ) || ($past(
      in_valid_q
  ) && ($past(
      idx
  ) == ODU_ROW_WORD[3])));

  a_follow_when_failed :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      fail
  ) |-> (bank_rx_q == $past(
      gmx_gdm_bank
  )));

  // Nothing written under a failure, and nothing of a held frame, leaves the port
  a_no_words_held :
  assert property (@(posedge clk) disable iff (!rst_n) gdm_tbuf_valid |-> !$past(
      pay_fail, 4
  ) && $past(
      pay_deliver, 4
  ));

  a_no_events_failed :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gdm_pace_cm_valid || gdm_csr_evt_valid) |-> !$past(
      fail
  ));

endmodule
