// Key-equation solver shared by the sixteen codewords of a row.
module am_fecd_kes
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     in_kes_valid,
    input logic     syn_kes_valid,
    input row_job_t syn_kes_job,

    output logic        kes_chien_valid,
    output kes_result_t kes_chien_result,
    output logic        kes_apply_refused  // a whole row left uncorrected
);

  row_syndromes_t queue_q;
  logic [QUEUE_W-1:0] queue_count_q;
  logic [ROW_TAG_W-1:0] queue_tag_q;
  logic [CODEWORD_W-1:0] head_codeword;
  logic job_accept;
  logic kes_queue_busy;
  logic [STAGE_W-1:0] phase_q;
  logic [FIX_BANKS-1:0][HOLD_W-1:0] bank_hold_q;
  logic bank_free;
  logic job_bank;

  logic [RIBM_STAGES-1:0] ring_valid_q;
  ribm_state_t [RIBM_STAGES-1:0] ring_state_q;
  logic recirculate;
  logic load;
  logic entry_valid;
  ribm_state_t entry_state;
  ribm_state_t fresh_state;

  // CORRECTION BANK HOLD
  // A bank serves one decoded row until that row's last beat has left the delay line, which is
  // DELAY_BEATS beats after the row ended. A count of 1 means this beat reads it out.
  assign job_bank  = syn_kes_job.tag[0];
  assign bank_free = bank_hold_q[job_bank] <= HOLD_W'(1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_hold_q <= '0;
    end else begin
      for (int unsigned b = 0; b < FIX_BANKS; b++) begin
        if (job_accept && job_bank == b[0]) begin
          bank_hold_q[b] <= HOLD_W'(DELAY_BEATS);
        end else if (in_kes_valid && bank_hold_q[b] != '0) begin
          bank_hold_q[b] <= bank_hold_q[b] - 1'b1;
        end
      end
    end
  end

  // ROW QUEUE
  // Only whole rows are decoded. A whole row that finds the solver busy or its bank held, which
  // only an index jump can cause, passes unchanged and counts as uncorrectable.
  assign kes_queue_busy = queue_count_q != '0;
  assign job_accept = syn_kes_valid && !syn_kes_job.skip && !kes_queue_busy && bank_free;
  assign kes_apply_refused = syn_kes_valid && !syn_kes_job.skip && !job_accept;
  assign head_codeword = CODEWORD_W'(FEC_CODEWORDS - queue_count_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count_q <= '0;
    end else if (job_accept) begin
      queue_count_q <= QUEUE_W'(FEC_CODEWORDS);
    end else if (load) begin
      queue_count_q <= queue_count_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_accept) begin
      queue_q <= syn_kes_job.syndromes;
      queue_tag_q <= syn_kes_job.tag;
    end else if (load) begin
      queue_q <= row_syndromes_t'({syndromes_t'(0), queue_q[FEC_CODEWORDS-1:1]});
    end
  end

  // RING PHASE
  // Codeword k always enters ring slot k mod 4, so each Chien engine serves a fixed set.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
    end
  end

  assign recirculate = ring_valid_q[RIBM_STAGES-1] &&
      ring_state_q[RIBM_STAGES-1].pass != PASS_W'(LAST_PASS);
  assign load = kes_queue_busy && !recirculate && phase_q == head_codeword[STAGE_W-1:0];

  // RING ENTRY
  always_comb begin
    fresh_state = '0;
    fresh_state.tag = queue_tag_q;
    fresh_state.codeword = head_codeword;
    fresh_state.gamma = 8'h01;
    for (int unsigned i = 0; i < RS_PARITY; i++) begin
      fresh_state.delta[i] = queue_q[0][i];
    end
    fresh_state.delta[RIBM_TERMS-1] = 8'h01;
    fresh_state.theta = fresh_state.delta;
  end

  always_comb begin
    entry_state = ring_state_q[RIBM_STAGES-1];
    entry_state.pass = entry_state.pass + 1'b1;
    if (load) begin
      entry_state = fresh_state;
    end
  end

  assign entry_valid = load || recirculate;

  // ITERATION STAGES
  for (genvar s = 0; s < RIBM_STAGES; s++) begin : g_stage
    logic stage_valid;
    ribm_state_t stage_state;

    if (s == 0) begin : g_entry
      assign stage_valid = entry_valid;
      assign stage_state = entry_state;
    end else begin : g_chain
      assign stage_valid = ring_valid_q[s-1];
      assign stage_state = ring_state_q[s-1];
    end

    am_fecd_ribm_stage #(
        .STAGE(s)
    ) u_stage (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (stage_valid),
        .in_state   (stage_state),
        .out_valid_q(ring_valid_q[s]),
        .out_state_q(ring_state_q[s])
    );
  end

  // SOLVED CODEWORD
  // Locator is delta[8..16] and the evaluator is delta[0..7] after sixteen iterations.
  assign kes_chien_valid = ring_valid_q[RIBM_STAGES-1] && !recirculate;

  always_comb begin
    kes_chien_result.tag = ring_state_q[RIBM_STAGES-1].tag;
    kes_chien_result.codeword = ring_state_q[RIBM_STAGES-1].codeword;
    kes_chien_result.length = ring_state_q[RIBM_STAGES-1].length;
    for (int unsigned j = 0; j < LOCATOR_TERMS; j++) begin
      kes_chien_result.locator[j] = ring_state_q[RIBM_STAGES-1].delta[RS_T+j];
    end
    for (int unsigned i = 0; i < EVALUATOR_TERMS; i++) begin
      kes_chien_result.evaluator[i] = ring_state_q[RIBM_STAGES-1].delta[i];
    end
  end

endmodule
