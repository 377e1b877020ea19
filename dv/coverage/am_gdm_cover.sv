module am_gdm_cover
  import am_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        gdm_pace_cm_valid,
    input am_cm_evt_t  gdm_pace_cm,
    input logic        gdm_csr_evt_valid,
    input am_gdm_evt_t gdm_csr_evt
);

  // Positions of a context on 40 slots
  localparam int unsigned HALF_POSITIONS = 477 * 40;

  cov_gdm_cm_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      gdm_pace_cm_valid && 32'(gdm_pace_cm.cm) >= HALF_POSITIONS);
  cov_gdm_jc_error :
  cover property (@(posedge clk) disable iff (!rst_n) gdm_csr_evt_valid && gdm_csr_evt.jc_error);
  cov_gdm_jc_corrected :
  cover property (@(posedge clk) disable iff (!rst_n)
      gdm_csr_evt_valid && gdm_csr_evt.jc_corrected);

endmodule

bind am_gdm am_gdm_cover u_gdm_cover (.*);
