// Live and snapshot event counters of the ports and of every context.
module am_csr_counters
  import am_pkg::*;
#(
    parameter int unsigned PORT_COUNTERS = 24,
    parameter int unsigned CTX_COUNTERS = 4,
    parameter int unsigned INC_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic pm_tick_q,

    // PORT EVENTS
    input logic [PORTS-1:0][PORT_COUNTERS-1:0][INC_W-1:0] port_inc_q,

    // CONTEXT EVENTS, TWO SOURCES PER COUNTER
    input logic [CTX_COUNTERS-1:0] ctx_evt_a_valid_q,
    input logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_a_ctx_q,
    input logic [CTX_COUNTERS-1:0] ctx_evt_b_valid_q,
    input logic [CTX_COUNTERS-1:0][CTX_W-1:0] ctx_evt_b_ctx_q,

    // COUNTER VALUES
    output logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_live,
    output logic [PORTS-1:0][PORT_COUNTERS-1:0][AXIL_DATA_W-1:0] port_snap,
    output logic [CONTEXTS-1:0][CTX_COUNTERS-1:0][AXIL_DATA_W-1:0] ctx_live,
    output logic [CONTEXTS-1:0][CTX_COUNTERS-1:0][AXIL_DATA_W-1:0] ctx_snap
);

  // PORT COUNTERS
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    for (genvar k = 0; k < PORT_COUNTERS; k++) begin : g_counter
      logic [AXIL_DATA_W-1:0] base;

      assign base = pm_tick_q ? '0 : port_live[p][k];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          port_live[p][k] <= '0;
          port_snap[p][k] <= '0;
        end else begin
          if (pm_tick_q || port_inc_q[p][k] != '0) begin
            port_live[p][k] <= base + AXIL_DATA_W'(port_inc_q[p][k]);
          end
          if (pm_tick_q) begin
            port_snap[p][k] <= port_live[p][k];
          end
        end
      end
    end
  end

  // CONTEXT COUNTERS
  // Both sources can name one context in a cycle, so the step is 0, 1 or 2.
  for (genvar c = 0; c < CONTEXTS; c++) begin : g_ctx
    for (genvar k = 0; k < CTX_COUNTERS; k++) begin : g_counter
      localparam logic [CTX_W-1:0] CTX_ID = CTX_W'(c);
      logic hit_a;
      logic hit_b;
      logic [1:0] step;
      logic [AXIL_DATA_W-1:0] base;

      assign hit_a = ctx_evt_a_valid_q[k] && ctx_evt_a_ctx_q[k] == CTX_ID;
      assign hit_b = ctx_evt_b_valid_q[k] && ctx_evt_b_ctx_q[k] == CTX_ID;
      assign step  = {1'b0, hit_a} + {1'b0, hit_b};
      assign base  = pm_tick_q ? '0 : ctx_live[c][k];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctx_live[c][k] <= '0;
          ctx_snap[c][k] <= '0;
        end else begin
          if (pm_tick_q || hit_a || hit_b) begin
            ctx_live[c][k] <= base + AXIL_DATA_W'(step);
          end
          if (pm_tick_q) begin
            ctx_snap[c][k] <= ctx_live[c][k];
          end
        end
      end
    end
  end

endmodule
