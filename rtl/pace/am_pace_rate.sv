// Multiframe period estimate and per-context feed-forward rate from Cm.
module am_pace_rate
  import am_pkg::*;
#(
    parameter  int unsigned MF_CYCLES_INIT = 42038,
    parameter  int unsigned TIME_W         = 17,
    parameter  int unsigned RATE_W         = 34,
    localparam int unsigned CMQ_W          = CM_W + CM_FRAC_W
) (
    input logic clk,
    input logic rst_n,

    // JOBS
    input  logic              job_valid,
    output logic              job_ready,
    input  logic [ CTX_W-1:0] job_ctx,
    input  logic [ CMQ_W-1:0] job_cm,       // UQ16.16 words per multiframe
    input  logic              job_measure,  // Cm arrival, times the multiframe
    input  logic              job_restart,  // first Cm since a restart, time kept only
    input  logic [TIME_W-1:0] job_time,

    // RESULTS
    output logic              rate_valid,
    output logic [ CTX_W-1:0] rate_ctx,
    output logic [RATE_W-1:0] rate_value   // UQ2.32 words per cycle
);

  // CONSTANTS
  localparam int unsigned PERIOD_FRAC = 8;
  localparam int unsigned PERIOD_W = TIME_W + PERIOD_FRAC;
  localparam int unsigned RECIP_SHIFT = 56;  // recip = 2^56 / period
  localparam int unsigned RECIP_W = 41;
  localparam int unsigned DIV_STEPS = RECIP_SHIFT + 1;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned AVERAGE_SHIFT = 5;
  localparam int unsigned WINDOW_SHIFT = 3;
  localparam int unsigned MIN_SEED_CYCLES = 1024;
  localparam logic [1:0] REJECT_LIMIT = 2'd3;
  localparam logic [PERIOD_W-1:0] PERIOD_INIT = PERIOD_W'(MF_CYCLES_INIT << PERIOD_FRAC);
  localparam logic [RECIP_W-1:0] RECIP_INIT =
      RECIP_W'((64'd1 << RECIP_SHIFT) / (64'(MF_CYCLES_INIT) << PERIOD_FRAC));

  typedef enum logic [1:0] {
    ENGINE_IDLE     = 2'd0,
    ENGINE_PERIOD   = 2'd1,
    ENGINE_MULTIPLY = 2'd2,
    ENGINE_DONE     = 2'd3
  } engine_e;

  logic [RECIP_W-1:0] recip_q;

  // ARRIVAL TIMES
  logic [CONTEXTS-1:0][TIME_W-1:0] last_time_q;
  logic [CONTEXTS-1:0] time_valid_q;
  logic [CONTEXTS-1:0] stray_q;  // last sample of the context fell outside the window

  // ENGINE STATE
  engine_e engine_q;
  logic [CTX_W-1:0] ctx_q;
  logic [CMQ_W-1:0] cm_q;
  logic measure_q;
  logic stray_before_q;
  logic [TIME_W-1:0] delta_q;
  logic [STEP_W-1:0] mul_step_q;
  logic [RECIP_W:0] product_q;

  logic [RECIP_W+1:0] product_sum;

  assign job_ready   = engine_q == ENGINE_IDLE;
  assign product_sum = {1'b0, product_q} + (cm_q[0] ? {2'b00, recip_q} : '0);

  // PERIOD ESTIMATE
  logic [PERIOD_W-1:0] period_q;
  logic seeded_q;
  logic [1:0] reject_q;
  logic [PERIOD_W-1:0] sample;
  logic signed [PERIOD_W:0] period_error;
  logic [PERIOD_W:0] error_magnitude;
  logic in_window;
  logic signed [PERIOD_W:0] period_average;

  assign sample = {delta_q, PERIOD_FRAC'(0)};
  assign period_average = $signed({1'b0, period_q}) + (period_error >>> AVERAGE_SHIFT);
  assign period_error = $signed({1'b0, sample}) - $signed({1'b0, period_q});
  assign error_magnitude = period_error[PERIOD_W] ? unsigned'(-period_error) :
      unsigned'(period_error);
  assign in_window = error_magnitude < {1'b0, period_q >> WINDOW_SHIFT};

  // RECIPROCAL BY RESTORING DIVISION
  logic div_busy_q;
  logic div_dirty_q;
  logic [STEP_W-1:0] div_step_q;
  logic [PERIOD_W-1:0] div_period_q;
  logic [PERIOD_W-1:0] div_rem_q;
  logic [RECIP_W-2:0] div_quot_q;
  logic [PERIOD_W:0] div_shifted;
  logic div_fits;
  logic [PERIOD_W:0] div_remainder;
  logic period_update;

  assign div_shifted = {div_rem_q, div_step_q == '0};
  assign div_fits = div_shifted >= {1'b0, div_period_q};
  assign div_remainder = div_fits ? div_shifted - {1'b0, div_period_q} : div_shifted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recip_q <= RECIP_INIT;
      div_busy_q <= 1'b0;
      div_step_q <= '0;
      div_period_q <= PERIOD_INIT;
      div_rem_q <= '0;
      div_quot_q <= '0;
    end else if (div_busy_q) begin
      div_step_q <= div_step_q + 1'b1;
      div_rem_q  <= div_remainder[PERIOD_W-1:0];
      div_quot_q <= {div_quot_q[RECIP_W-3:0], div_fits};
      if (div_step_q == STEP_W'(DIV_STEPS - 1)) begin
        div_busy_q <= 1'b0;
        recip_q <= {div_quot_q, div_fits};
      end
    end else if (div_dirty_q) begin
      div_busy_q <= 1'b1;
      div_step_q <= '0;
      div_period_q <= period_q;
      div_rem_q <= '0;
      div_quot_q <= '0;
    end
  end

  // ENGINE
  assign period_update = engine_q == ENGINE_PERIOD && measure_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_q <= ENGINE_IDLE;
      ctx_q <= '0;
      cm_q <= '0;
      measure_q <= 1'b0;
      stray_before_q <= 1'b0;
      delta_q <= '0;
      mul_step_q <= '0;
      product_q <= '0;
      last_time_q <= '0;
      time_valid_q <= '0;
      stray_q <= '0;
      period_q <= PERIOD_INIT;
      seeded_q <= 1'b0;
      reject_q <= '0;
      div_dirty_q <= 1'b0;
    end else begin
      if (div_busy_q) begin
        div_dirty_q <= 1'b0;
      end

      case (engine_q)
        ENGINE_IDLE: begin
          if (job_valid) begin
            engine_q <= ENGINE_PERIOD;
            ctx_q <= job_ctx;
            cm_q <= job_cm;
            measure_q <= job_measure && !job_restart && time_valid_q[ctx_index(job_ctx)];
            stray_before_q <= stray_q[ctx_index(job_ctx)];
            delta_q <= job_time - last_time_q[ctx_index(job_ctx)];
            if (job_measure) begin
              last_time_q[ctx_index(job_ctx)]  <= job_time;
              time_valid_q[ctx_index(job_ctx)] <= 1'b1;
            end
            if (job_measure && job_restart) begin
              stray_q[ctx_index(job_ctx)] <= 1'b0;
            end
          end
        end

        // A first interval seeds the estimate. Later ones outside the window are ignored, and
        // only a context whose previous interval was outside it too counts toward a reseed, so
        // that one late or lost Cm on each of four contexts cannot move the estimate.
        ENGINE_PERIOD: begin
          engine_q   <= ENGINE_MULTIPLY;
          mul_step_q <= '0;
          product_q  <= '0;
          if (period_update) begin
            if (!seeded_q) begin
              if (delta_q >= TIME_W'(MIN_SEED_CYCLES)) begin
                period_q <= sample;
                seeded_q <= 1'b1;
                div_dirty_q <= 1'b1;
              end
            end else if (in_window) begin
              period_q <= period_average[PERIOD_W-1:0];
              reject_q <= '0;
              stray_q[ctx_index(ctx_q)] <= 1'b0;
              div_dirty_q <= 1'b1;
            end else if (!stray_before_q) begin
              stray_q[ctx_index(ctx_q)] <= 1'b1;
            end else if (reject_q == REJECT_LIMIT) begin
              period_q <= sample;
              reject_q <= '0;
              div_dirty_q <= 1'b1;
            end else begin
              reject_q <= reject_q + 1'b1;
            end
          end
        end

        // Shift-and-add, one bit of Cm per cycle, LSB first
        ENGINE_MULTIPLY: begin
          mul_step_q <= mul_step_q + 1'b1;
          product_q  <= product_sum[RECIP_W+1:1];
          cm_q       <= cm_q >> 1;
          if (mul_step_q == STEP_W'(CMQ_W - 1)) begin
            engine_q <= ENGINE_DONE;
          end
        end

        ENGINE_DONE: begin
          engine_q <= ENGINE_IDLE;
        end

        default: ;
      endcase
    end
  end

  // RESULT
  assign rate_valid = engine_q == ENGINE_DONE;
  assign rate_ctx   = ctx_q;
  assign rate_value = product_q > (RECIP_W + 1)'({RATE_W{1'b1}}) ? '1 : RATE_W'(product_q);

endmodule
