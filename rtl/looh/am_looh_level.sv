// Frame update of one monitored level: raw defects, persistence and frame counts.
module am_looh_level
  import am_pkg::*;
  import am_looh_pkg::*;
#(
    parameter bit TANDEM = 1'b0
) (
    input level_state_t                       level_state,
    input am_looh_kind_e                      job_kind,
    input logic                               job_monitored,
    input logic                               job_bip_ok,
    input logic          [               7:0] job_byte,
    input logic          [               7:0] job_bip,
    input logic                               tti_differs,     // ROW2 byte against the expected one
    input logic                               tti_start,
    input logic                               tti_continue,
    input logic                               tti_window_end,
    input logic                               cfg_sink,
    input logic                               cfg_tim_enable,
    input logic          [LOOH_PERSIST_W-1:0] cfg_persist,

    output level_state_t       level_next,
    output logic         [3:0] level_bip_errors,
    output logic         [3:0] level_bei,
    output logic               level_back_bdi,
    output logic               level_fail         // PM: AIS, OCI, LCK or TIM; TCM: TSF
);

  // RAW DEFECTS OF THE FRAME
  am_defects_t raw;
  logic [3:0] status_bei;
  logic [2:0] status_stat;

  assign status_bei  = job_byte[7:4];
  assign status_stat = job_byte[2:0];

  always_comb begin
    raw     = '0;
    raw.tim = cfg_tim_enable && level_state.tim_raw;
    raw.bdi = job_byte[3];
    raw.ais = status_stat == STAT_AIS;
    raw.oci = status_stat == STAT_OCI;
    raw.lck = status_stat == STAT_LCK;
    if (TANDEM) begin
      raw.ltc  = status_stat == STAT_NO_SOURCE;
      raw.iae  = status_stat == STAT_IAE;
      raw.biae = status_bei == BIAE_CODE;
    end
  end

  // PERSISTENCE
  // A zero setting acts as one frame.
  logic [LOOH_PERSIST_W-1:0] limit;
  am_defects_t declared;
  am_defects_t declared_next;
  logic [DEFECTS-1:0][LOOH_PERSIST_W-1:0] count_next;

  assign limit = (cfg_persist == '0) ? LOOH_PERSIST_W'(1) : cfg_persist;
  assign declared = level_state.declared;

  always_comb begin
    declared_next = declared;
    count_next = level_state.count;
    for (int unsigned d = 0; d < DEFECTS; d++) begin
      if (raw[d] == declared[d]) begin
        count_next[d] = '0;
      end else if ({1'b0, level_state.count[d]} + 1'b1 >= {1'b0, limit}) begin
        declared_next[d] = raw[d];
        count_next[d] = '0;
      end else begin
        count_next[d] = level_state.count[d] + 1'b1;
      end
    end
  end

  // STATE UPDATE
  logic suppress_bip;

  assign suppress_bip = declared.iae || declared.ais || declared.oci || declared.lck;

  always_comb begin
    level_next = level_state;
    level_bip_errors = '0;
    level_bei = '0;
    if (!cfg_sink) begin
      level_next.declared = '0;
      level_next.count = '0;
    end else begin
      case (job_kind)
        LOOH_JOB_ROW2: begin
          if (tti_start) begin
            level_next.tti_diff = tti_differs;
          end else if (tti_continue) begin
            level_next.tti_diff = level_state.tti_diff || tti_differs;
          end
          if (tti_window_end) begin
            level_next.tim_raw = level_next.tti_diff;
          end
        end
        LOOH_JOB_ROW3: begin
          if (job_monitored && job_bip_ok && !suppress_bip) begin
            level_bip_errors = popcount8(job_byte ^ job_bip);
          end
        end
        LOOH_JOB_ROW4: begin
          if (job_monitored) begin
            level_next.declared = declared_next;
            level_next.count = count_next;
            if (!declared.biae && status_bei <= 4'(BEI_MAX)) begin
              level_bei = status_bei;
            end
          end
        end
        LOOH_JOB_TX: ;
        default: ;
      endcase
    end
  end

  // CONSEQUENT SIGNALS FROM THE NEW STATE
  logic after_maint;
  logic after_ltc;
  logic after_tim;

  assign after_maint = level_next.declared.ais || level_next.declared.oci
      || level_next.declared.lck;
  assign after_ltc = level_next.declared.ltc;
  assign after_tim = level_next.declared.tim;
  assign level_back_bdi = cfg_sink && (after_maint || after_ltc || after_tim);
  assign level_fail = cfg_sink && (after_maint || (TANDEM ? after_ltc : after_tim));

endmodule
