`timescale 1ps / 1ps

module tb_gls_reset;
  localparam int WORD_BITS = 256;
  localparam int CTX_W = 7;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int RESET_CYCLES = 10;
  localparam int FIRST_CHECK = 16;  // cycles after release
  localparam int LAST_CHECK = 512;

  logic clk = 1'b0;
  always #1111 clk = ~clk;

  // IDLE INPUTS
  logic                   rst_n = 1'b0;
  logic [  WORD_BITS-1:0] rx0_data = '0;
  logic                   rx0_valid = 1'b0;
  logic                   tx0_ready = 1'b1;
  logic [  WORD_BITS-1:0] rx1_data = '0;
  logic                   rx1_valid = 1'b0;
  logic                   tx1_ready = 1'b1;
  logic [  WORD_BITS-1:0] ing_tdata = '0;
  logic                   ing_tvalid = 1'b0;
  logic [      CTX_W-1:0] ing_tdest = '0;
  logic                   ing_tuser = 1'b0;
  logic                   egr_tready = 1'b1;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = '0;
  logic                   s_axil_awvalid = 1'b0;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = '0;
  logic [            3:0] s_axil_wstrb = '0;
  logic                   s_axil_wvalid = 1'b0;
  logic                   s_axil_bready = 1'b1;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = '0;
  logic                   s_axil_arvalid = 1'b0;
  logic                   s_axil_rready = 1'b1;
  logic                   pm_tick = 1'b0;

  // OUTPUTS
  wire  [  WORD_BITS-1:0] tx0_data;
  wire                    tx0_valid;
  wire  [  WORD_BITS-1:0] tx1_data;
  wire                    tx1_valid;
  wire                    ing_tready;
  wire  [  WORD_BITS-1:0] egr_tdata;
  wire                    egr_tvalid;
  wire  [      CTX_W-1:0] egr_tdest;
  wire                    egr_tuser;
  wire                    s_axil_awready;
  wire                    s_axil_wready;
  wire  [            1:0] s_axil_bresp;
  wire                    s_axil_bvalid;
  wire                    s_axil_arready;
  wire  [AXIL_DATA_W-1:0] s_axil_rdata;
  wire  [            1:0] s_axil_rresp;
  wire                    s_axil_rvalid;
  wire                    irq;

  am_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx0_data      (rx0_data),
      .rx0_valid     (rx0_valid),
      .tx0_data      (tx0_data),
      .tx0_valid     (tx0_valid),
      .tx0_ready     (tx0_ready),
      .rx1_data      (rx1_data),
      .rx1_valid     (rx1_valid),
      .tx1_data      (tx1_data),
      .tx1_valid     (tx1_valid),
      .tx1_ready     (tx1_ready),
      .ing_tdata     (ing_tdata),
      .ing_tvalid    (ing_tvalid),
      .ing_tready    (ing_tready),
      .ing_tdest     (ing_tdest),
      .ing_tuser     (ing_tuser),
      .egr_tdata     (egr_tdata),
      .egr_tvalid    (egr_tvalid),
      .egr_tready    (egr_tready),
      .egr_tdest     (egr_tdest),
      .egr_tuser     (egr_tuser),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .pm_tick       (pm_tick)
  );

  // CONTROL OUTPUTS
  localparam int CONTROLS = 15;
  wire [CONTROLS-1:0] control = {
    tx0_valid,
    tx1_valid,
    ing_tready,
    egr_tvalid,
    egr_tuser,
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rresp,
    s_axil_rvalid,
    irq
  };
  string control_name[CONTROLS] = '{
      "tx0_valid",
      "tx1_valid",
      "ing_tready",
      "egr_tvalid",
      "egr_tuser",
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bresp[1]",
      "s_axil_bresp[0]",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rresp[1]",
      "s_axil_rresp[0]",
      "s_axil_rvalid",
      "irq"
  };

  logic [CONTROLS-1:0] unknown = '0;
  int errors = 0;

  // The names run from the top bit of control down, and each output is reported once
  task automatic check(input int cycle, input string phase);
    for (int i = 0; i < CONTROLS; i++) begin
      if (control[CONTROLS-1-i] !== 1'b0 && control[CONTROLS-1-i] !== 1'b1 && !unknown[i]) begin
        unknown[i] = 1'b1;
        $display("ERROR %s is %b %s, cycle %0d", control_name[i], control[CONTROLS-1-i], phase, cycle);
        errors++;
      end
    end
  endtask

  function automatic int unknown_bits(input logic [WORD_BITS-1:0] value);
    unknown_bits = 0;
    for (int b = 0; b < WORD_BITS; b++) if (value[b] !== 1'b0 && value[b] !== 1'b1) unknown_bits++;
  endfunction

  // RESET AND CHECK
  initial begin
    repeat (RESET_CYCLES) @(posedge clk);
    #100 check(0, "in reset");
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= LAST_CHECK; cycle++) begin
      @(posedge clk);
      #100 if (cycle >= FIRST_CHECK) check(cycle, "after reset");
    end

    // Data outputs are reported only, because they carry no meaning without their valid
    $display("RESULT unknown_data_bits tx0_data %0d tx1_data %0d egr_tdata %0d egr_tdest %0d s_axil_rdata %0d",
             unknown_bits(tx0_data), unknown_bits(tx1_data), unknown_bits(egr_tdata),
             unknown_bits(WORD_BITS'(egr_tdest)), unknown_bits(WORD_BITS'(s_axil_rdata)));
    $display("RESULT control_outputs %0d unknown %0d, reset %0d cycles, checked from cycle %0d to %0d after release",
             CONTROLS, errors, RESET_CYCLES, FIRST_CHECK, LAST_CHECK);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end
endmodule
