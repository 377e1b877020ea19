// Syndrome accumulators for the sixteen interleaved codewords of a row.
module am_fecd_syn
  import am_pkg::*;
  import am_fecd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 in_syn_valid,
    input logic [   BEAT_W-1:0] in_syn_index,
    input logic [WORD_BITS-1:0] in_syn_data,

    output logic     syn_kes_valid,  // in the cycle of the row's last beat
    output row_job_t syn_kes_job
);

  // HORNER CONSTANTS
  typedef gf_matrix_t [RS_PARITY-1:0] root_matrices_t;

  function automatic root_matrices_t root_powers(input int unsigned scale);
    root_matrices_t powers;
    for (int unsigned i = 0; i < RS_PARITY; i++) begin
      powers[i] = gf_matrix(gf_alpha(scale * i));
    end
    return powers;
  endfunction

  localparam root_matrices_t ROOT_STEP = root_powers(1);
  localparam root_matrices_t ROOT_STEP2 = root_powers(2);

  logic [BEAT_W-1:0] prev_index_q;
  logic prev_valid_q;
  logic row_ok_q;
  row_syndromes_t accumulator_q;
  row_syndromes_t accumulator_d;
  row_syndromes_t final_syndromes;
  logic full_start;
  logic full_end;
  logic split_beat;
  logic contiguous;
  logic ending_ok;
  logic row_ok_d;
  logic [BEAT_W-1:0] expected_index;
  logic [ROW_TAG_W-1:0] row_tag_q;

  // BEAT POSITION IN THE ROW
  assign full_start = in_syn_index == FULL_START_BEAT_A || in_syn_index == FULL_START_BEAT_B;
  assign full_end = in_syn_index == FULL_END_BEAT_A || in_syn_index == FULL_END_BEAT_B;
  assign split_beat = in_syn_index == SPLIT_BEAT_A || in_syn_index == SPLIT_BEAT_B;

  assign expected_index = (prev_index_q == FULL_END_BEAT_B) ? '0 : prev_index_q + 1'b1;
  assign contiguous = prev_valid_q && in_syn_index == expected_index;

  // ROW HEALTH
  // A row is decoded only when its first beat was seen and no beat was skipped since.
  assign ending_ok = row_ok_q && contiguous;

  always_comb begin
    if (full_start || split_beat) begin
      row_ok_d = 1'b1;
    end else if (full_end) begin
      row_ok_d = 1'b0;
    end else begin
      row_ok_d = ending_ok;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_index_q <= '0;
      prev_valid_q <= 1'b0;
      row_ok_q <= 1'b0;
    end else if (in_syn_valid) begin
      prev_index_q <= in_syn_index;
      prev_valid_q <= 1'b1;
      row_ok_q <= row_ok_d;
    end
  end

  // ACCUMULATE
  // Byte k of a beat is the earlier symbol of codeword k and byte k+16 the later one.
  for (genvar k = 0; k < FEC_CODEWORDS; k++) begin : g_codeword
    gf_t first;
    gf_t second;

    assign first  = in_syn_data[WORD_BITS-1-SYMBOL_W*k-:SYMBOL_W];
    assign second = in_syn_data[WORD_BITS-1-SYMBOL_W*(k+HALF_BYTES)-:SYMBOL_W];

    for (genvar i = 0; i < RS_PARITY; i++) begin : g_root
      gf_t first_scaled;
      gf_t continued;
      gf_t split_final;

      assign first_scaled = gf_scale(first, ROOT_STEP[i]);
      assign continued = gf_scale(accumulator_q[k][i], ROOT_STEP2[i]) ^ first_scaled ^ second;
      assign split_final = gf_scale(accumulator_q[k][i], ROOT_STEP[i]) ^ first;

      always_comb begin
        if (split_beat) begin
          final_syndromes[k][i] = split_final;
          accumulator_d[k][i]   = second;
        end else if (full_start) begin
          final_syndromes[k][i] = continued;
          accumulator_d[k][i]   = first_scaled ^ second;
        end else begin
          final_syndromes[k][i] = continued;
          accumulator_d[k][i]   = continued;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_syn_valid) begin
      accumulator_q <= accumulator_d;
    end
  end

  // ROW HAND-OFF
  assign syn_kes_valid = in_syn_valid && (split_beat || full_end);
  assign syn_kes_job   = '{skip: !ending_ok, tag: row_tag_q, syndromes: final_syndromes};

  // The correction stage counts row ends on the delayed beats the same way.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_tag_q <= '0;
    end else if (syn_kes_valid) begin
      row_tag_q <= row_tag_q + 1'b1;
    end
  end

endmodule
