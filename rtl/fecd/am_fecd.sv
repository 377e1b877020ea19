// RS(255,239) decoder for the 16-way interleaved OTU4 FEC of one line port.
module am_fecd
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         lrx_fecd_valid,
    input am_beat_t     lrx_fecd_beat,
    input am_fecd_cfg_t csr_fecd_cfg,

    output logic         fecd_ohm_valid,
    output am_beat_t     fecd_ohm_beat,
    output logic         fecd_csr_evt_valid,
    output am_fecd_evt_t fecd_csr_evt
);

  // INPUT REGISTER
  logic in_valid_q;
  am_beat_t in_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= lrx_fecd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (lrx_fecd_valid) begin
      in_beat_q <= lrx_fecd_beat;
    end
  end

  // SYNDROMES
  logic syn_kes_valid;
  row_job_t syn_kes_job;

  am_fecd_syn u_syn (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_syn_valid (in_valid_q),
      .in_syn_index (in_beat_q.index),
      .in_syn_data  (in_beat_q.data),
      .syn_kes_valid(syn_kes_valid),
      .syn_kes_job  (syn_kes_job)
  );

  // KEY EQUATION
  logic kes_chien_valid;
  kes_result_t kes_chien_result;
  logic kes_apply_refused;

  am_fecd_kes u_kes (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_kes_valid     (in_valid_q),
      .syn_kes_valid    (syn_kes_valid),
      .syn_kes_job      (syn_kes_job),
      .kes_chien_valid  (kes_chien_valid),
      .kes_chien_result (kes_chien_result),
      .kes_apply_refused(kes_apply_refused)
  );

  // CHIEN AND FORNEY
  logic [CHIEN_ENGINES-1:0] chien_apply_valid;
  fix_write_t [CHIEN_ENGINES-1:0] chien_apply_write;
  logic [CHIEN_ENGINES-1:0] chien_apply_uncorrectable_q;

  for (genvar e = 0; e < CHIEN_ENGINES; e++) begin : g_chien
    am_fecd_chien #(
        .ENGINE(e)
    ) u_chien (
        .clk                        (clk),
        .rst_n                      (rst_n),
        .kes_chien_valid            (kes_chien_valid),
        .kes_chien_result           (kes_chien_result),
        .chien_apply_valid          (chien_apply_valid[e]),
        .chien_apply_write          (chien_apply_write[e]),
        .chien_apply_uncorrectable_q(chien_apply_uncorrectable_q[e])
    );
  end

  // DELAY LINE
  logic delay_apply_valid_q;
  am_beat_t delay_apply_beat_q;

  am_fecd_delay u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_delay_valid     (in_valid_q),
      .in_delay_beat      (in_beat_q),
      .delay_apply_valid_q(delay_apply_valid_q),
      .delay_apply_beat_q (delay_apply_beat_q)
  );

  // CORRECTION
  am_fecd_apply u_apply (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .csr_fecd_cfg               (csr_fecd_cfg),
      .delay_apply_valid_q        (delay_apply_valid_q),
      .delay_apply_beat_q         (delay_apply_beat_q),
      .chien_apply_valid          (chien_apply_valid),
      .chien_apply_write          (chien_apply_write),
      .chien_apply_uncorrectable_q(chien_apply_uncorrectable_q),
      .kes_apply_refused          (kes_apply_refused),
      .fecd_ohm_valid             (fecd_ohm_valid),
      .fecd_ohm_beat              (fecd_ohm_beat),
      .fecd_csr_evt_valid         (fecd_csr_evt_valid),
      .fecd_csr_evt               (fecd_csr_evt)
  );

endmodule
