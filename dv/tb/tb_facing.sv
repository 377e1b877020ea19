`timescale 1ps / 1ps

module tb_facing;
  import am_pkg::*;
  import am_tb_pkg::*;

  logic clk = 1'b0;
  always #1111 clk = ~clk;

  // CHIP A
  am_line_if a_line0 (clk);
  am_line_if a_line1 (clk);
  am_axis_if a_ingress (clk);
  am_axis_if a_egress (clk);
  am_axil_if a_axil (clk);
  am_ctl_if a_ctl (clk);

  // CHIP B
  am_line_if b_line0 (clk);
  am_line_if b_line1 (clk);
  am_axis_if b_ingress (clk);
  am_axis_if b_egress (clk);
  am_axil_if b_axil (clk);
  am_ctl_if b_ctl (clk);

  am_tb_env env_a;
  am_tb_env env_b;

  am_top u_chip_a (
      .clk           (clk),
      .rst_n         (a_ctl.rst_n),
      .rx0_data      (a_line0.rx_data),
      .rx0_valid     (a_line0.rx_valid),
      .tx0_data      (a_line0.tx_data),
      .tx0_valid     (a_line0.tx_valid),
      .tx0_ready     (a_line0.tx_ready),
      .rx1_data      (a_line1.rx_data),
      .rx1_valid     (a_line1.rx_valid),
      .tx1_data      (a_line1.tx_data),
      .tx1_valid     (a_line1.tx_valid),
      .tx1_ready     (a_line1.tx_ready),
      .ing_tdata     (a_ingress.tdata),
      .ing_tvalid    (a_ingress.tvalid),
      .ing_tready    (a_ingress.tready),
      .ing_tdest     (a_ingress.tdest),
      .ing_tuser     (a_ingress.tuser),
      .egr_tdata     (a_egress.tdata),
      .egr_tvalid    (a_egress.tvalid),
      .egr_tready    (a_egress.tready),
      .egr_tdest     (a_egress.tdest),
      .egr_tuser     (a_egress.tuser),
      .s_axil_awaddr (a_axil.awaddr),
      .s_axil_awvalid(a_axil.awvalid),
      .s_axil_awready(a_axil.awready),
      .s_axil_wdata  (a_axil.wdata),
      .s_axil_wstrb  (a_axil.wstrb),
      .s_axil_wvalid (a_axil.wvalid),
      .s_axil_wready (a_axil.wready),
      .s_axil_bresp  (a_axil.bresp),
      .s_axil_bvalid (a_axil.bvalid),
      .s_axil_bready (a_axil.bready),
      .s_axil_araddr (a_axil.araddr),
      .s_axil_arvalid(a_axil.arvalid),
      .s_axil_arready(a_axil.arready),
      .s_axil_rdata  (a_axil.rdata),
      .s_axil_rresp  (a_axil.rresp),
      .s_axil_rvalid (a_axil.rvalid),
      .s_axil_rready (a_axil.rready),
      .irq           (a_ctl.irq),
      .pm_tick       (a_ctl.pm_tick)
  );

  am_top u_chip_b (
      .clk           (clk),
      .rst_n         (b_ctl.rst_n),
      .rx0_data      (b_line0.rx_data),
      .rx0_valid     (b_line0.rx_valid),
      .tx0_data      (b_line0.tx_data),
      .tx0_valid     (b_line0.tx_valid),
      .tx0_ready     (b_line0.tx_ready),
      .rx1_data      (b_line1.rx_data),
      .rx1_valid     (b_line1.rx_valid),
      .tx1_data      (b_line1.tx_data),
      .tx1_valid     (b_line1.tx_valid),
      .tx1_ready     (b_line1.tx_ready),
      .ing_tdata     (b_ingress.tdata),
      .ing_tvalid    (b_ingress.tvalid),
      .ing_tready    (b_ingress.tready),
      .ing_tdest     (b_ingress.tdest),
      .ing_tuser     (b_ingress.tuser),
      .egr_tdata     (b_egress.tdata),
      .egr_tvalid    (b_egress.tvalid),
      .egr_tready    (b_egress.tready),
      .egr_tdest     (b_egress.tdest),
      .egr_tuser     (b_egress.tuser),
      .s_axil_awaddr (b_axil.awaddr),
      .s_axil_awvalid(b_axil.awvalid),
      .s_axil_awready(b_axil.awready),
      .s_axil_wdata  (b_axil.wdata),
      .s_axil_wstrb  (b_axil.wstrb),
      .s_axil_wvalid (b_axil.wvalid),
      .s_axil_wready (b_axil.wready),
      .s_axil_bresp  (b_axil.bresp),
      .s_axil_bvalid (b_axil.bvalid),
      .s_axil_bready (b_axil.bready),
      .s_axil_araddr (b_axil.araddr),
      .s_axil_arvalid(b_axil.arvalid),
      .s_axil_arready(b_axil.arready),
      .s_axil_rdata  (b_axil.rdata),
      .s_axil_rresp  (b_axil.rresp),
      .s_axil_rvalid (b_axil.rvalid),
      .s_axil_rready (b_axil.rready),
      .irq           (b_ctl.irq),
      .pm_tick       (b_ctl.pm_tick)
  );

  // The fill probes are wired in tb_top only
  assign a_ctl.probe_valid = 1'b0;
  assign a_ctl.ing_fill = '0;
  assign a_ctl.egr_fill = '0;
  assign b_ctl.probe_valid = 1'b0;
  assign b_ctl.ing_fill = '0;
  assign b_ctl.egr_fill = '0;

  // PROTECTION PROBES
`ifdef AM_TB_SNC_PROBE
  assign a_ctl.snc_probe_valid = 1'b1;
  assign a_ctl.port_sf = {u_chip_a.ohm_port_sf_1, u_chip_a.ohm_port_sf_0};
  assign a_ctl.sel_port = u_chip_a.snc_sel_port;
  assign b_ctl.snc_probe_valid = 1'b1;
  assign b_ctl.port_sf = {u_chip_b.ohm_port_sf_1, u_chip_b.ohm_port_sf_0};
  assign b_ctl.sel_port = u_chip_b.snc_sel_port;
`else
  assign a_ctl.snc_probe_valid = 1'b0;
  assign a_ctl.port_sf = '0;
  assign a_ctl.sel_port = '0;
  assign b_ctl.snc_probe_valid = 1'b0;
  assign b_ctl.port_sf = '0;
  assign b_ctl.sel_port = '0;
`endif

  // PROTOCOL CHECKS
  default clocking cb @(posedge clk);
  endclocking
  a_egress_hold :
  assert property (disable iff (!a_ctl.rst_n) a_egress.tvalid && !a_egress.tready |=>
      a_egress.tvalid && $stable(
      a_egress.tdata
  ) && $stable(
      a_egress.tdest
  ));
  b_egress_hold :
  assert property (disable iff (!b_ctl.rst_n) b_egress.tvalid && !b_egress.tready |=>
      b_egress.tvalid && $stable(
      b_egress.tdata
  ) && $stable(
      b_egress.tdest
  ));

  // CYCLE LOOP
  always @(posedge clk) begin
    if (env_a != null) env_a.cycle();
    if (env_b != null) env_b.cycle();
  end

  initial begin
    env_a = new(a_line0, a_line1, a_ingress, a_egress, a_axil, a_ctl);
    env_b = new(b_line0, b_line1, b_ingress, b_egress, b_axil, b_ctl);
    env_a.start();
    env_b.start();
    am_top_line_tests::run_facing(env_a, env_b);
    $finish;
  end
endmodule
