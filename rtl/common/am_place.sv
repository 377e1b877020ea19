// Placement decision for one position of a context in the GMP mapper and the AMP mux.
module am_place
  import am_pkg::*;
(
    input logic                        data_position,
    input logic                        owned,          // the position is the context's own
    input logic                        drain,          // an idle context may drain its surplus
    input am_place_mode_e              mode,
    input logic                        ais_req,
    input logic                        found,
    input logic           [FILL_W-1:0] fill,
    input logic           [FILL_W-1:0] target,
    input logic           [FILL_W-1:0] in_flight,      // reads not yet seen in the fill
    input logic           [WORD_W-1:0] lo_word,
    input logic           [       7:0] lo_mfas,

    output am_place_mode_e              mode_new,
    output am_place_kind_e              kind,
    output logic                        read,
    output logic                        found_clear,
    output logic           [WORD_W-1:0] lo_word_use,  // word of an AIS or probe position
    output logic           [WORD_W-1:0] lo_word_new,
    output logic           [       7:0] lo_mfas_new
);

  localparam logic [WORD_W-1:0] LAST_WORD = WORD_W'(ODU_WORDS - 1);

  logic available;
  logic surplus;

  assign available = (fill > in_flight);
  assign surplus   = (fill > target + in_flight);

  always_comb begin
    mode_new = mode;
    kind = KIND_STUFF;
    read = 1'b0;
    found_clear = 1'b0;
    lo_word_use = lo_word;
    if (data_position) begin
      case (mode)
        MODE_DATA: begin
          if (ais_req) begin
            mode_new = MODE_AIS;
            kind = KIND_AIS;
            lo_word_use = '0;
          end else if (available) begin
            kind = KIND_DATA;
            read = 1'b1;
          end else begin
            kind = KIND_FILL;
          end
        end
        MODE_PROBE: begin
          if (found) begin
            mode_new = MODE_DATA;
            kind = available ? KIND_DATA : KIND_FILL;
            read = available;
          end else if (ais_req) begin
            mode_new = MODE_AIS;
            kind = KIND_AIS;
          end else begin
            kind = available ? KIND_PROBE : KIND_AIS;
            read = available;
          end
        end
        MODE_AIS: begin
          if (!ais_req && (fill >= target)) begin
            mode_new = MODE_PROBE;
            found_clear = 1'b1;
            kind = available ? KIND_PROBE : KIND_AIS;
            read = available;
          end else begin
            kind = KIND_AIS;
          end
        end
        default: begin
          mode_new = MODE_AIS;
          kind = KIND_AIS;
        end
      endcase
    end

    // An idle context drains its surplus at any of its positions, so that it
    // enters data near the fill target even when its Cm in force is zero
    if (owned && drain && (mode == MODE_AIS) && !read && surplus) begin
      read = 1'b1;
    end
  end

  // LO ODU-AIS frame count
  always_comb begin
    lo_word_new = lo_word;
    lo_mfas_new = lo_mfas;
    if (kind == KIND_AIS || kind == KIND_PROBE) begin
      lo_word_new = (lo_word_use == LAST_WORD) ? '0 : lo_word_use + 1'b1;
      if (lo_word_use == LAST_WORD) begin
        lo_mfas_new = lo_mfas + 1'b1;
      end
    end
  end

endmodule
