interface am_line_if (
    input logic clk
);
  logic [am_pkg::WORD_BITS-1:0] tx_data;
  logic tx_valid;
  logic tx_ready;
  logic [am_pkg::WORD_BITS-1:0] rx_data;
  logic rx_valid;
endinterface

interface am_axis_if (
    input logic clk
);
  logic [am_pkg::WORD_BITS-1:0] tdata;
  logic tvalid;
  logic tready;
  logic [am_pkg::CTX_W-1:0] tdest;
  logic tuser;
endinterface

interface am_axil_if (
    input logic clk
);
  logic [am_pkg::AXIL_ADDR_W-1:0] awaddr;
  logic awvalid;
  logic awready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic wvalid;
  logic wready;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [am_pkg::AXIL_ADDR_W-1:0] araddr;
  logic arvalid;
  logic arready;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic rvalid;
  logic rready;
endinterface

interface am_ctl_if (
    input logic clk
);
  logic rst_n;
  logic pm_tick;
  logic irq;
  logic probe_valid;  // buffer fills are wired
  logic [am_pkg::CONTEXTS-1:0][am_pkg::FILL_W-1:0] ing_fill;
  logic [am_pkg::CONTEXTS-1:0][am_pkg::FILL_W-1:0] egr_fill;
  logic snc_probe_valid;  // port failure and selector probes are wired
  logic [am_pkg::PORTS-1:0] port_sf;
  logic [am_pkg::CONTEXTS-1:0] sel_port;
endinterface
