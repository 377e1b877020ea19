// AXI4-Lite signal bundle used by the management testbenches.
interface axil_if
  import am_pkg::*;
(
    input logic clk
);
  logic [AXIL_ADDR_W-1:0] awaddr;
  logic                   awvalid;
  logic                   awready;
  logic [AXIL_DATA_W-1:0] wdata;
  logic [            3:0] wstrb;
  logic                   wvalid;
  logic                   wready;
  logic [            1:0] bresp;
  logic                   bvalid;
  logic                   bready;
  logic [AXIL_ADDR_W-1:0] araddr;
  logic                   arvalid;
  logic                   arready;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rvalid;
  logic                   rready;
endinterface
