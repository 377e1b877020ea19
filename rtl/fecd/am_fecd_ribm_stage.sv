// One reformulated inversionless Berlekamp-Massey iteration, registered.
module am_fecd_ribm_stage
  import am_fecd_pkg::*;
#(
    parameter int unsigned STAGE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic        in_valid,
    input ribm_state_t in_state,

    output logic        out_valid_q,
    output ribm_state_t out_state_q
);

  logic [PASS_W+STAGE_W-1:0] iteration;
  ribm_terms_t shifted;
  gf_t discrepancy;
  logic update;
  ribm_state_t state_d;

  assign iteration = {in_state.pass, STAGE_W'(STAGE)};
  assign discrepancy = in_state.delta[0];
  assign shifted = ribm_terms_t'({SYMBOL_W'(0), in_state.delta[RIBM_TERMS-1:1]});

  // Length change when the discrepancy is nonzero and 2L <= r
  assign update = (discrepancy != '0) && ({in_state.length, 1'b0} <= (LENGTH_W + 1)'(iteration));

  always_comb begin
    state_d = in_state;
    for (int unsigned i = 0; i < RIBM_TERMS; i++) begin
      state_d.delta[i] = gf_mul(in_state.gamma, shifted[i]) ^
          gf_mul(discrepancy, in_state.theta[i]);
    end
    if (update) begin
      state_d.theta  = shifted;
      state_d.gamma  = discrepancy;
      state_d.length = LENGTH_W'(iteration) + 1'b1 - in_state.length;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      out_state_q <= state_d;
    end
  end

endmodule
