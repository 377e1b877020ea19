// RS(255,239) parity of the sixteen interleaved codewords, two symbols per codeword a cycle.
module am_ltx_rsenc
  import am_pkg::*;
(
    input logic clk,

    input logic                          step,
    input logic                          start,         // first pair of a row
    input logic                          finish,        // last pair of a row
    input logic [FEC_CODEWORDS-1:0][7:0] first_symbol,
    input logic [FEC_CODEWORDS-1:0][7:0] second_symbol,

    output logic [RS_PARITY-1:0][FEC_CODEWORDS-1:0][7:0] parity_q  // [k][c]: k-th sent symbol of codeword c
);

  typedef logic [RS_PARITY-1:0][7:0] coef_t;
  typedef logic [7:0][7:0] gf_matrix_t;  // [k] is the product with bit k

  // GF(2^8) CONSTANTS
  function automatic logic [7:0] gf_mul(input logic [7:0] a, input logic [7:0] b);
    logic [7:0] product;
    logic [7:0] shifted;
    product = '0;
    shifted = a;
    for (int unsigned k = 0; k < 8; k++) begin
      if (b[k]) begin
        product = product ^ shifted;
      end
      shifted = shifted[7] ? (shifted << 1) ^ GF_POLY[7:0] : shifted << 1;
    end
    return product;
  endfunction

  // Generator with roots alpha^0..alpha^15, x^16 term implied
  function automatic coef_t rs_generator();
    logic [RS_PARITY:0][7:0] poly;
    logic [7:0] root;
    poly = '0;
    poly[0] = 8'd1;
    root = 8'd1;
    for (int unsigned i = 0; i < RS_PARITY; i++) begin
      for (int unsigned j = RS_PARITY; j > 0; j--) begin
        poly[j] = poly[j-1] ^ gf_mul(poly[j], root);
      end
      poly[0] = gf_mul(poly[0], root);
      root = gf_mul(root, 8'd2);
    end
    return poly[RS_PARITY-1:0];
  endfunction

  function automatic gf_matrix_t gf_matrix(input logic [7:0] constant);
    gf_matrix_t matrix;
    for (int unsigned k = 0; k < 8; k++) begin
      matrix[k] = gf_mul(constant, 8'b1 << k);
    end
    return matrix;
  endfunction

  // Two-step coefficients: r'[i] = r[i-2] + C1[i](m0 + r[15]) + C0[i](m1 + r[14])
  function automatic logic [RS_PARITY-1:0][7:0][7:0] lookahead_matrices(input bit second);
    coef_t generator;
    logic [RS_PARITY-1:0][7:0][7:0] matrices;
    logic [7:0] coefficient;
    generator = rs_generator();
    for (int unsigned i = 0; i < RS_PARITY; i++) begin
      if (second) begin
        coefficient = generator[i];
      end else begin
        coefficient = gf_mul(generator[i], generator[RS_PARITY-1]);
        if (i > 0) begin
          coefficient = coefficient ^ generator[i-1];
        end
      end
      matrices[i] = gf_matrix(coefficient);
    end
    return matrices;
  endfunction

  localparam logic [RS_PARITY-1:0][7:0][7:0] C1_MATRIX = lookahead_matrices(1'b0);
  localparam logic [RS_PARITY-1:0][7:0][7:0] C0_MATRIX = lookahead_matrices(1'b1);

  function automatic logic [7:0] gf_apply(input gf_matrix_t matrix, input logic [7:0] value);
    logic [7:0] product;
    product = '0;
    for (int unsigned k = 0; k < 8; k++) begin
      if (value[k]) begin
        product = product ^ matrix[k];
      end
    end
    return product;
  endfunction

  // LOOK-AHEAD UPDATE
  coef_t [FEC_CODEWORDS-1:0] state_q;
  coef_t [FEC_CODEWORDS-1:0] state_d;

  for (genvar c = 0; c < FEC_CODEWORDS; c++) begin : g_codeword
    coef_t current;
    logic [7:0] feedback_first;
    logic [7:0] feedback_second;

    assign current = start ? coef_t'('0) : state_q[c];
    assign feedback_first = first_symbol[c] ^ current[RS_PARITY-1];
    assign feedback_second = second_symbol[c] ^ current[RS_PARITY-2];

    for (genvar i = 0; i < RS_PARITY; i++) begin : g_symbol
      logic [7:0] shifted;
      if (i >= 2) begin : g_shift
        assign shifted = current[i-2];
      end else begin : g_zero
        assign shifted = '0;
      end
      assign state_d[c][i] = shifted ^ gf_apply(
          C1_MATRIX[i], feedback_first
      ) ^ gf_apply(
          C0_MATRIX[i], feedback_second
      );
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      state_q <= state_d;
    end
  end

  // PARITY HOLD
  // The next row starts while this row's parity is still being sent, so the
  // remainder is copied out at the last pair.
  always_ff @(posedge clk) begin
    if (step && finish) begin
      for (int unsigned k = 0; k < RS_PARITY; k++) begin
        for (int unsigned c = 0; c < FEC_CODEWORDS; c++) begin
          parity_q[k][c] <= state_d[c][RS_PARITY-1-k];
        end
      end
    end
  end

endmodule
