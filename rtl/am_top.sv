// Allemande-MXP top: two OTU4 line ports, LO ODU ingress and egress, management.
module am_top
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // LINE PORT 0
    input  logic [WORD_BITS-1:0] rx0_data,
    input  logic                 rx0_valid,
    output logic [WORD_BITS-1:0] tx0_data,
    output logic                 tx0_valid,
    input  logic                 tx0_ready,

    // LINE PORT 1
    input  logic [WORD_BITS-1:0] rx1_data,
    input  logic                 rx1_valid,
    output logic [WORD_BITS-1:0] tx1_data,
    output logic                 tx1_valid,
    input  logic                 tx1_ready,

    // LO ODU INGRESS
    input  logic [WORD_BITS-1:0] ing_tdata,
    input  logic                 ing_tvalid,
    output logic                 ing_tready,
    input  logic [    CTX_W-1:0] ing_tdest,
    input  logic                 ing_tuser,

    // LO ODU EGRESS
    output logic [WORD_BITS-1:0] egr_tdata,
    output logic                 egr_tvalid,
    input  logic                 egr_tready,
    output logic [    CTX_W-1:0] egr_tdest,
    output logic                 egr_tuser,

    // MANAGEMENT
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic                   irq,
    input  logic                   pm_tick
);

endmodule
