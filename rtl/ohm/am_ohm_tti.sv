// Trail trace comparison for SM, PM and the six TCM levels.
module am_ohm_tti
  import am_pkg::*;
#(
    parameter  bit          PORT     = 1'b0,
    localparam int unsigned MONITORS = LEVELS + 1
) (
    input logic clk,
    input logic rst_n,

    input logic       csr_ohm_tti_valid,
    input am_tti_wr_t csr_ohm_tti,

    input logic                     frame_tti_valid_f1,  // one pulse per frame end
    input logic                     frame_tti_ok_f1,
    input logic [         7:0]      frame_tti_mfas_f1,
    input logic [MONITORS-1:0][7:0] frame_tti_byte_f1,   // SM first, then PM and TCM1-6

    output logic                tti_level_done_f2,    // a whole 64-frame TTI ended this frame
    output logic [MONITORS-1:0] tti_level_differs_f2
);

  localparam int unsigned SD_W = $clog2(TTI_SAPI_DAPI_BYTES);
  localparam int unsigned TTI_W = $clog2(TTI_BYTES);

  // EXPECTED SAPI/DAPI
  logic [MONITORS-1:0][TTI_SAPI_DAPI_BYTES-1:0][7:0] expected_q;
  logic write_hit;

  assign write_hit = csr_ohm_tti_valid && csr_ohm_tti.port == PORT && csr_ohm_tti.expected &&
      csr_ohm_tti.index < TTI_W'(TTI_SAPI_DAPI_BYTES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_q <= '0;
    end else if (write_hit) begin
      expected_q[csr_ohm_tti.level][csr_ohm_tti.index[SD_W-1:0]] <= csr_ohm_tti.data;
    end
  end

  // BYTE COMPARE
  logic [TTI_W-1:0] tti_position;
  logic [MONITORS-1:0] byte_differs;

  assign tti_position = frame_tti_mfas_f1[TTI_W-1:0];

  always_comb begin
    for (int unsigned m = 0; m < MONITORS; m++) begin
      byte_differs[m] = !tti_position[TTI_W-1] &&
          frame_tti_byte_f1[m] != expected_q[m][tti_position[SD_W-1:0]];
    end
  end

  // MULTIFRAME SEQUENCE
  // A TTI is judged only when all 64 of its frames arrived monitored and in
  // MFAS order, so one bad frame costs a whole multiframe rather than a false TIM.
  logic in_sequence_q;
  logic [7:0] last_mfas_q;
  logic [MONITORS-1:0] differs_q;
  logic sequence_start;
  logic sequence_next;

  assign sequence_start = frame_tti_ok_f1 && tti_position == '0;
  assign sequence_next = frame_tti_ok_f1 && in_sequence_q && frame_tti_mfas_f1 == last_mfas_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_sequence_q <= 1'b0;
      last_mfas_q   <= '0;
      differs_q     <= '0;
    end else if (frame_tti_valid_f1) begin
      last_mfas_q <= frame_tti_mfas_f1;
      if (sequence_start) begin
        in_sequence_q <= 1'b1;
        differs_q     <= byte_differs;
      end else if (sequence_next) begin
        differs_q <= differs_q | byte_differs;
      end else begin
        in_sequence_q <= 1'b0;
      end
    end
  end

  // RESULT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tti_level_done_f2    <= 1'b0;
      tti_level_differs_f2 <= '0;
    end else begin
      tti_level_done_f2    <= frame_tti_valid_f1 && sequence_next && tti_position == '1;
      tti_level_differs_f2 <= differs_q | byte_differs;
    end
  end

endmodule
