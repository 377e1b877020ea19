// Carrier word assembly on the mapper's reads: data return, transmit inner tap and lane packing.
module am_amp_asm
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  am_amp_late_t                         back,               // a read returning this cycle
    input  logic         [    CONTEXTS-1:0]      found,              // frame start seen in probe
    input  logic         [AMP_CARRIERS-1:0][1:0] entry_jc,           // JC of each carrier's frame
    input  logic                                 tbuf_amp_rd_valid,
    input  am_ctx_word_t                         tbuf_amp_rd_word,
    output logic                                 found_set,
    output logic         [       CTX_W-1:0]      found_set_ctx,

    // TRANSMIT INNER TAP
    output logic                         amp_looh_tap_valid,
    output am_ctx_word_t                 amp_looh_tap_word,
    output logic         [    CTX_W-1:0] amp_looh_tap_carrier,
    input  logic                         looh_amp_tap_valid,
    input  logic         [WORD_BITS-1:0] looh_amp_tap_data,

    // MAPPER
    output logic         amp_gmx_rd_valid,
    output am_ctx_word_t amp_gmx_rd_word
);

  localparam logic [WORD_W-1:0] ROW2_WORD = ODU_ROW_WORD[1];
  localparam logic [WORD_W-1:0] ROW3_WORD = ODU_ROW_WORD[2];
  localparam logic [WORD_W-1:0] ROW4_WORD = ODU_ROW_WORD[3];

  // DATA RETURN AND TAP
  logic probe_hit;
  logic [CTX_INDEX_W-1:0] back_at;
  logic sub_data;
  logic word_missing;
  logic [WORD_BITS-1:0] ais_word;
  logic [WORD_BITS-1:0] payload;

  // A probe turns into data at the first frame start read back
  assign back_at = ctx_index(back.sub);
  assign probe_hit = back.carrier && back.read && (back.kind == KIND_PROBE) && tbuf_amp_rd_valid
      && (tbuf_amp_rd_word.sof || found[back_at]);
  assign found_set = back.valid && probe_hit;
  assign found_set_ctx = back.sub;

  // A read that the buffer could not serve (empty or flushed at a flip) is placed as a fill word
  assign word_missing = !tbuf_amp_rd_valid;
  assign sub_data = back.carrier && (((back.kind == KIND_DATA) && !word_missing) || probe_hit);

  always_comb begin
    ais_word = '1;
    if (back.lo_word == '0) begin
      ais_word[WORD_BITS-1-:LANE_BITS] = {FAS_PATTERN, back.lo_mfas, 24'h000000, AIS_BYTE};
    end
  end

  always_comb begin
    if (!back.carrier) begin
      payload = word_missing ? '1 : tbuf_amp_rd_word.data;
    end else begin
      case (back.kind)
        KIND_STUFF: payload = '0;
        KIND_DATA: payload = word_missing ? '1 : tbuf_amp_rd_word.data;
        KIND_FILL: payload = '1;
        KIND_AIS: payload = ais_word;
        KIND_PROBE: payload = probe_hit ? tbuf_amp_rd_word.data : ais_word;
        default: payload = '0;
      endcase
    end
  end

  // STAGE R TAP OUT
  am_amp_late_t r_q;
  logic [WORD_BITS-1:0] r_payload_q;
  logic r_sof_q;
  logic r_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q <= '0;
      r_payload_q <= '0;
      r_sof_q <= 1'b0;
      r_tap_q <= 1'b0;
      amp_looh_tap_valid <= 1'b0;
      amp_looh_tap_word <= '0;
      amp_looh_tap_carrier <= '0;
    end else begin
      r_q.valid <= back.valid;
      r_tap_q <= back.valid && sub_data;
      amp_looh_tap_valid <= back.valid && sub_data;
      if (back.valid) begin
        r_q <= back;
        r_payload_q <= payload;
        r_sof_q <= tbuf_amp_rd_word.sof;
        amp_looh_tap_word.ctx <= back.sub;
        amp_looh_tap_word.sof <= tbuf_amp_rd_word.sof;
        amp_looh_tap_word.data <= tbuf_amp_rd_word.data;
        amp_looh_tap_carrier <= back.ctx;
      end
    end
  end

  // STAGE S ASSEMBLY, one cycle after the tap word so the engine can answer
  am_amp_late_t s_q;
  logic [WORD_BITS-1:0] s_payload_q;
  logic s_sof_q;
  logic s_tap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_q <= '0;
      s_payload_q <= '0;
      s_sof_q <= 1'b0;
      s_tap_q <= 1'b0;
    end else begin
      s_q.valid <= r_q.valid;
      s_tap_q   <= r_q.valid && r_tap_q;
      if (r_q.valid) begin
        s_q <= r_q;
        s_payload_q <= r_payload_q;
        s_sof_q <= r_sof_q;
      end
    end
  end

  logic [WORD_BITS-1:0] placed;
  logic [AMP_CARRIERS-1:0][WORD_BITS-LANE_BITS-1:0] prev_q;  // last three lanes of each carrier
  logic [WORD_BITS-LANE_BITS-1:0] prev;
  logic [LANE_BITS-1:0] oh_lane;
  logic [WORD_BITS-1:0] line_data;
  logic [WORD_W-1:0] idx;
  logic [1:0] jc_frame;

  assign placed = (s_tap_q && looh_amp_tap_valid) ? looh_amp_tap_data : s_payload_q;
  assign prev = prev_q[s_q.entry];
  assign idx = s_q.k;
  assign jc_frame = entry_jc[s_q.entry];

  // Carrier overhead lane: PM and TCM stay zero for the outer tap
  always_comb begin
    oh_lane = '0;
    if (idx == '0) begin
      oh_lane = {FAS_PATTERN, s_q.mfas, 24'h000000, 6'b000000, jc_frame};
    end else if ((idx == ROW2_WORD) || (idx == ROW3_WORD)) begin
      oh_lane[1:0] = jc_frame;
    end else begin
      oh_lane[7:0] = {s_q.announce, 3'b000, s_q.f};
    end
  end

  always_comb begin
    if (idx == '0) begin
      line_data = {oh_lane, placed[255:64]};
    end else if (idx < ROW2_WORD) begin
      line_data = {prev[63:0], placed[255:64]};
    end else if (idx == ROW2_WORD) begin
      line_data = {prev[63:0], placed[255:192], oh_lane, placed[191:128]};
    end else if (idx < ROW3_WORD) begin
      line_data = {prev[127:0], placed[255:128]};
    end else if (idx == ROW3_WORD) begin
      line_data = {oh_lane, prev[127:0], placed[255:192]};
    end else if (idx < ROW4_WORD) begin
      line_data = {prev[191:0], placed[255:192]};
    end else if (idx == ROW4_WORD) begin
      line_data = {prev[191:64], oh_lane, prev[63:0]};
    end else begin
      line_data = placed;
    end
  end

  for (genvar e = 0; e < AMP_CARRIERS; e++) begin : g_prev
    localparam logic [AMP_CAR_W-1:0] ENTRY = AMP_CAR_W'(e);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        prev_q[e] <= '0;
      end else if (s_q.valid && s_q.carrier && s_q.consume && (s_q.entry == ENTRY)) begin
        prev_q[e] <= placed[WORD_BITS-LANE_BITS-1:0];
      end
    end
  end

  // The word goes to the overhead tap's output register without a stage of its own here
  assign amp_gmx_rd_valid = s_q.valid;
  assign amp_gmx_rd_word.ctx = s_q.ctx;
  assign amp_gmx_rd_word.sof = s_q.carrier ? (idx == '0) : s_sof_q;
  assign amp_gmx_rd_word.data = s_q.carrier ? line_data : s_payload_q;

endmodule
