// Defect persistence and error counts of one monitored level.
module am_ohm_level
  import am_pkg::*;
#(
    parameter bit SECTION = 1'b0,  // SM byte with BEI/BIAE, BDI and IAE
    parameter bit TANDEM  = 1'b0   // TCM codes LTC, IAE and BIAE
) (
    input logic clk,
    input logic rst_n,

    input logic       frame_valid_f2,
    input logic       frame_ok_f2,
    input logic       frame_bip_ok_f2,
    input logic [7:0] frame_bip_diff_f2,
    input logic [7:0] frame_status_f2,
    input logic       tti_done_f2,
    input logic       tti_differs_f2,

    input logic       cfg_sink,
    input logic       cfg_tim_enable,
    input logic [7:0] cfg_persist_frames,
    input logic       line_fail,

    output am_defects_t       level_defects,
    output logic        [3:0] level_bip_errors,
    output logic        [3:0] level_bei,
    output logic              level_tsf,
    output logic              level_maint,       // AIS, OCI or LCK, whatever the mode
    output logic              level_back_bdi
);

  localparam int unsigned DEFECTS = $bits(am_defects_t);
  localparam logic [3:0] BIAE_CODE = 4'b1011;
  localparam logic [3:0] BEI_MAX = 4'd8;

  // RAW DEFECTS OF THIS FRAME
  logic [3:0] status_bei;
  logic [2:0] status_stat;
  logic tim_raw_q;
  logic tim_raw;
  am_defects_t raw;

  assign status_bei  = frame_status_f2[7:4];
  assign status_stat = frame_status_f2[2:0];
  assign tim_raw     = tti_done_f2 ? tti_differs_f2 : tim_raw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tim_raw_q <= 1'b0;
    end else if (frame_valid_f2 && tti_done_f2) begin
      tim_raw_q <= tti_differs_f2;
    end
  end

  always_comb begin
    raw     = '0;
    raw.tim = cfg_tim_enable & tim_raw;
    raw.bdi = frame_status_f2[3];
    if (SECTION) begin
      raw.iae  = frame_status_f2[2];
      raw.biae = status_bei == BIAE_CODE;
    end else begin
      raw.ais = status_stat == STAT_AIS;
      raw.oci = status_stat == STAT_OCI;
      raw.lck = status_stat == STAT_LCK;
      if (TANDEM) begin
        raw.ltc  = status_stat == STAT_NO_SOURCE;
        raw.iae  = status_stat == STAT_IAE;
        raw.biae = status_bei == BIAE_CODE;
      end
    end
  end

  // PERSISTENCE
  // A zero persistence setting acts as one frame.
  logic [DEFECTS-1:0] declared_q;
  logic [DEFECTS-1:0][7:0] persist_count_q;
  am_defects_t declared_d;
  logic [DEFECTS-1:0][7:0] persist_count_d;
  logic [7:0] persist_limit;

  assign persist_limit = (cfg_persist_frames == '0) ? 8'd1 : cfg_persist_frames;

  always_comb begin
    declared_d = declared_q;
    persist_count_d = persist_count_q;
    for (int unsigned d = 0; d < DEFECTS; d++) begin
      if (raw[d] == declared_q[d]) begin
        persist_count_d[d] = '0;
      end else if (persist_count_q[d] + 8'd1 >= persist_limit) begin
        declared_d[d] = raw[d];
        persist_count_d[d] = '0;
      end else begin
        persist_count_d[d] = persist_count_q[d] + 8'd1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      declared_q      <= '0;
      persist_count_q <= '0;
    end else if (frame_valid_f2 && frame_ok_f2) begin
      declared_q      <= declared_d;
      persist_count_q <= persist_count_d;
    end
  end

  // FRAME COUNTS
  // A declared IAE stops BIP-8 counting and a declared BIAE stops BEI counting, including the
  // frame that declares the defect, because the far end's parity is not aligned with ours then.
  logic [3:0] bip_errors_q;
  logic [3:0] bei_q;
  logic [3:0] bip_popcount;
  logic bip_counted;
  logic bei_counted;

  assign bip_counted = frame_bip_ok_f2 && !declared_d.iae;
  assign bei_counted = status_bei <= BEI_MAX && !declared_d.biae;

  always_comb begin
    bip_popcount = '0;
    for (int unsigned b = 0; b < 8; b++) begin
      bip_popcount = bip_popcount + 4'(frame_bip_diff_f2[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bip_errors_q <= '0;
      bei_q        <= '0;
    end else if (frame_valid_f2) begin
      bip_errors_q <= (frame_ok_f2 && bip_counted) ? bip_popcount : '0;
      bei_q        <= (frame_ok_f2 && bei_counted) ? status_bei : '0;
    end
  end

  // OUTPUTS
  am_defects_t declared;

  assign declared         = am_defects_t'(declared_q);
  assign level_defects    = cfg_sink ? declared : '0;
  assign level_bip_errors = cfg_sink ? bip_errors_q : '0;
  assign level_bei        = cfg_sink ? bei_q : '0;
  assign level_maint      = declared.ais | declared.oci | declared.lck;
  assign level_tsf        = cfg_sink & (level_maint | declared.ltc | declared.tim);
  assign level_back_bdi   = cfg_sink & (line_fail | level_maint | declared.ltc | declared.tim);

endmodule
