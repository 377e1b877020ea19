// Line receive framer: bit-offset FAS hunt, frame and multiframe alignment, descrambling.
module am_lrx
  import am_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic           [WORD_BITS-1:0] gbx_lrx_data,
    input  logic                           gbx_lrx_valid,
    input  am_lrx_cfg_t                    csr_lrx_cfg,
    output logic                           lrx_fecd_valid,
    output am_beat_t                       lrx_fecd_beat,
    output am_lrx_status_t                 lrx_csr_status,
    output logic                           lrx_csr_evt_valid,
    output am_lrx_evt_t                    lrx_csr_evt
);

  localparam int unsigned OFFSET_W = $clog2(WORD_BITS);
  localparam int unsigned HUNT_BITS = WORD_BITS + FAS_BITS - 1;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned FAS_MISSES = 5;
  localparam int unsigned MFAS_MISSES = 5;
  localparam int unsigned MFAS_HITS = 2;
  localparam int unsigned MFAS_BYTE = 3;
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(OTU_BEATS - 1);
  // A hunt result describes the window two beats behind the flywheel stage, so the beat
  // entering that stage next is three beats into the candidate frame.
  localparam logic [BEAT_W-1:0] HUNT_LEAD = BEAT_W'(3);

  function automatic logic [BEAT_W-1:0] next_beat(input logic [BEAT_W-1:0] index);
    return (index == LAST_BEAT) ? '0 : index + 1'b1;
  endfunction

  function automatic logic [COUNT_W-1:0] count_up(input logic [COUNT_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Every stage moves on a valid input beat and on nothing else.
  logic advance;
  assign advance = gbx_lrx_valid;

  // INPUT BEATS
  logic [WORD_BITS-1:0] raw_s1_q;
  logic [WORD_BITS-1:0] raw_s2_q;
  logic [WORD_BITS-1:0] raw_s3_q;
  logic [WORD_BITS-1:0] raw_s4_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      raw_s1_q <= gbx_lrx_data;
      raw_s2_q <= raw_s1_q;
      raw_s3_q <= raw_s2_q;
      raw_s4_q <= raw_s3_q;
    end
  end

  // FAS HUNT
  logic [WORD_BITS-1:0] match_s3;
  logic hunt_found;
  logic [OFFSET_W-1:0] hunt_offset;

  am_lrx_hunt u_hunt (
      .clk          (clk),
      .rst_n        (rst_n),
      .hunt_advance (advance),
      .hunt_window  ({raw_s2_q, raw_s1_q[WORD_BITS-1-:HUNT_BITS-WORD_BITS]}),
      .hunt_match_q (match_s3),
      .hunt_found_q (hunt_found),
      .hunt_offset_q(hunt_offset)
  );

  // FLYWHEEL
  logic [BEAT_W-1:0] fly_index_q;
  logic [OFFSET_W-1:0] fly_offset_q;
  logic oof_q;
  logic lof_q;
  logic [2:0] fas_miss_count_q;
  logic [COUNT_W-1:0] lof_count_q;
  logic cand_active_q;
  logic [BEAT_W-1:0] cand_index_q;
  logic [OFFSET_W-1:0] cand_offset_q;

  logic fly_hit;
  logic cand_hit;
  logic cand_check;
  logic confirm;
  logic fas_miss;
  logic oof_next;
  logic lof_next;
  logic frame_start_s3;
  logic [BEAT_W-1:0] index_s3;
  logic [OFFSET_W-1:0] offset_s3;
  logic [COUNT_W-1:0] lof_count_next;

  assign fly_hit = match_s3[fly_offset_q];
  assign cand_hit = match_s3[cand_offset_q];
  assign cand_check = cand_active_q && (cand_index_q == '0);
  assign confirm = oof_q && cand_check && cand_hit;
  assign fas_miss = !oof_q && (fly_index_q == '0) && !fly_hit;
  assign index_s3 = confirm ? '0 : fly_index_q;
  assign offset_s3 = confirm ? cand_offset_q : fly_offset_q;
  assign frame_start_s3 = index_s3 == '0;

  always_comb begin
    if (oof_q) begin
      oof_next = !confirm;
    end else begin
      oof_next = fas_miss && (fas_miss_count_q == 3'(FAS_MISSES - 1));
    end
  end

  // LOF follows OOF once the state has held for lof_frames flywheel frames after the change.
  always_comb begin
    lof_count_next = lof_count_q;
    lof_next = lof_q;
    if (oof_next != oof_q) begin
      lof_count_next = '0;
    end else if (frame_start_s3) begin
      lof_count_next = count_up(lof_count_q);
      if (lof_count_next >= csr_lrx_cfg.lof_frames) begin
        lof_next = oof_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_index_q <= '0;
      fly_offset_q <= '0;
      oof_q <= 1'b1;
      lof_q <= 1'b1;
      fas_miss_count_q <= '0;
      lof_count_q <= '0;
    end else if (advance) begin
      fly_index_q <= next_beat(index_s3);
      fly_offset_q <= offset_s3;
      oof_q <= oof_next;
      lof_q <= lof_next;
      lof_count_q <= lof_count_next;
      if (oof_q || (fly_index_q == '0 && fly_hit)) begin
        fas_miss_count_q <= '0;
      end else if (fas_miss) begin
        fas_miss_count_q <= fas_miss_count_q + 1'b1;
      end
    end
  end

  // CANDIDATE OFFSET
  // One candidate is tracked at a time, and it is dropped when its FAS is missing one frame on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_active_q <= 1'b0;
      cand_index_q  <= '0;
      cand_offset_q <= '0;
    end else if (advance) begin
      if (!oof_next) begin
        cand_active_q <= 1'b0;
      end else if (cand_active_q) begin
        if (cand_check && !cand_hit) begin
          cand_active_q <= 1'b0;
        end
        cand_index_q <= next_beat(cand_index_q);
      end else if (hunt_found) begin
        cand_active_q <= 1'b1;
        cand_index_q  <= HUNT_LEAD;
        cand_offset_q <= hunt_offset;
      end
    end
  end

  // ALIGNMENT PIPELINE
  logic [OFFSET_W-1:0] offset_s4_q;
  logic [BEAT_W-1:0] index_s4_q;
  logic [BEAT_W-1:0] index_s5_q;
  logic [BEAT_W-1:0] index_s6_q;
  logic [2:0] oof_pipe_q;  // stages 4 to 6
  logic [2:0] lof_pipe_q;
  logic [2:0] fill_pipe_q;
  logic [WORD_BITS-1:0] aligned_s6;
  logic full_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_s4_q <= '0;
      index_s4_q  <= '0;
      index_s5_q  <= '0;
      index_s6_q  <= '0;
      oof_pipe_q  <= '1;
      lof_pipe_q  <= '1;
      fill_pipe_q <= '0;
    end else if (advance) begin
      offset_s4_q <= offset_s3;
      index_s4_q  <= index_s3;
      index_s5_q  <= index_s4_q;
      index_s6_q  <= index_s5_q;
      oof_pipe_q  <= {oof_pipe_q[1:0], oof_next};
      lof_pipe_q  <= {lof_pipe_q[1:0], lof_next};
      fill_pipe_q <= {fill_pipe_q[1:0], 1'b1};
    end
  end

  // Stage 6 holds a received beat only from the fourth beat after reset. Earlier beats carry
  // the reset values of the pipeline, so they neither leave nor count as frame starts.
  assign full_s6 = fill_pipe_q[2];

  am_lrx_shift u_shift (
      .clk          (clk),
      .shift_advance(advance),
      .shift_window ({raw_s4_q, raw_s3_q[WORD_BITS-1:1]}),
      .shift_offset (offset_s4_q),
      .shift_data_q (aligned_s6)
  );

  // DESCRAMBLER
  logic [WORD_BITS-1:0] descrambled_s6;

  am_lrx_descramble u_descramble (
      .clk                (clk),
      .rst_n              (rst_n),
      .descramble_advance (advance),
      .descramble_index   (index_s6_q),
      .descramble_data_in (aligned_s6),
      .descramble_data_out(descrambled_s6)
  );

  // MULTIFRAME ALIGNMENT
  logic oom_q;
  logic lom_q;
  logic [7:0] mfas_q;
  logic [2:0] mfas_miss_count_q;
  logic [1:0] mfas_hit_count_q;
  logic [COUNT_W-1:0] lom_count_q;

  logic mf_start;
  logic [7:0] mfas_received;
  logic [7:0] mfas_expected;
  logic mfas_ok;
  logic oom_next;
  logic lom_next;
  logic [COUNT_W-1:0] lom_count_next;

  assign mf_start = full_s6 && index_s6_q == '0;
  assign mfas_received = word_byte(descrambled_s6, MFAS_BYTE);
  assign mfas_expected = mfas_q + 1'b1;
  assign mfas_ok = mfas_received == mfas_expected;

  always_comb begin
    oom_next = oom_q;
    if (mf_start) begin
      if (oom_q) begin
        oom_next = !(mfas_ok && mfas_hit_count_q == 2'(MFAS_HITS - 1));
      end else begin
        oom_next = !mfas_ok && mfas_miss_count_q == 3'(MFAS_MISSES - 1);
      end
    end
  end

  always_comb begin
    lom_count_next = lom_count_q;
    lom_next = lom_q;
    if (oom_next != oom_q) begin
      lom_count_next = '0;
    end else if (mf_start) begin
      lom_count_next = count_up(lom_count_q);
      if (lom_count_next >= csr_lrx_cfg.lom_frames) begin
        lom_next = oom_q;
      end
    end
  end

  // Out of multiframe the reference follows the received MFAS, in multiframe it free-runs.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oom_q <= 1'b1;
      lom_q <= 1'b1;
      mfas_q <= '0;
      mfas_miss_count_q <= '0;
      mfas_hit_count_q <= '0;
      lom_count_q <= '0;
    end else if (advance) begin
      oom_q <= oom_next;
      lom_q <= lom_next;
      lom_count_q <= lom_count_next;
      if (mf_start) begin
        mfas_q <= oom_q ? mfas_received : mfas_expected;
        if (oom_q && mfas_ok && oom_next) begin
          mfas_hit_count_q <= mfas_hit_count_q + 1'b1;
        end else begin
          mfas_hit_count_q <= '0;
        end
        if (!oom_q && !mfas_ok && !oom_next) begin
          mfas_miss_count_q <= mfas_miss_count_q + 1'b1;
        end else begin
          mfas_miss_count_q <= '0;
        end
      end
    end
  end

  // FRAME MISS
  // FAS is judged at stage 3 and MFAS at stage 6, both on beat 0 of the frame, so the flag is
  // settled before that beat leaves and covers every beat of the frame.
  logic fas_found_s3;
  logic [2:0] fas_pipe_q;  // stages 4 to 6
  logic miss_q;
  logic miss_next;

  assign fas_found_s3 = confirm || fly_hit;
  assign miss_next = mf_start ? (!fas_pipe_q[2] && !mfas_ok) : miss_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fas_pipe_q <= '0;
      miss_q <= 1'b0;
    end else if (advance) begin
      fas_pipe_q <= {fas_pipe_q[1:0], fas_found_s3};
      miss_q <= miss_next;
    end
  end

  // OUTPUT BEAT
  logic [WORD_BITS-1:0] out_data_q;
  logic [BEAT_W-1:0] out_index_q;
  am_align_t out_align_q;

  always_ff @(posedge clk) begin
    if (advance) begin
      out_data_q <= descrambled_s6;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_fecd_valid <= 1'b0;
      out_index_q <= '0;
      out_align_q <= '1;
    end else begin
      lrx_fecd_valid <= advance && full_s6;
      if (advance) begin
        out_index_q <= index_s6_q;
        out_align_q <= '{
            oof: oof_pipe_q[2],
            lof: lof_pipe_q[2],
            oom: oom_next,
            lom: lom_next,
            miss: miss_next
        };
      end
    end
  end

  assign lrx_fecd_beat = '{
          fec_fail: 1'b0,
          align: out_align_q,
          index: out_index_q,
          data: out_data_q
      };

  // LOSS OF SIGNAL
  logic los_q;
  logic [COUNT_W-1:0] los_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      los_q <= 1'b0;
      los_count_q <= '0;
    end else if (gbx_lrx_valid) begin
      los_q <= 1'b0;
      los_count_q <= '0;
    end else if (los_count_q == csr_lrx_cfg.los_cycles) begin
      los_q <= 1'b1;
    end else begin
      los_count_q <= los_count_q + 1'b1;
    end
  end

  // STATUS AND EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lrx_csr_evt_valid <= 1'b0;
      lrx_csr_evt <= '0;
    end else begin
      lrx_csr_evt.oof_entry <= advance && !oof_q && oof_next;
      lrx_csr_evt.fas_error <= advance && fas_miss;
      lrx_csr_evt.mfas_error <= advance && mf_start && !mfas_ok;
      lrx_csr_evt_valid <= advance && ((!oof_q && oof_next) || fas_miss || (mf_start && !mfas_ok));
    end
  end

  assign lrx_csr_status = '{
          align: '{oof: oof_q, lof: lof_q, oom: oom_q, lom: lom_q, miss: miss_q},
          los: los_q,
          offset: fly_offset_q
      };

endmodule
