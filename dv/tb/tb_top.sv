`timescale 1ps / 1ps

module tb_top;
  import am_pkg::*;
  import am_tb_pkg::*;

  logic clk = 1'b0;
  always #1111 clk = ~clk;

  am_line_if line0 (clk);
  am_line_if line1 (clk);
  am_axis_if ingress (clk);
  am_axis_if egress (clk);
  am_axil_if axil (clk);
  am_ctl_if ctl (clk);

  am_tb_env env;

  // DESIGN
  am_top u_dut (
      .clk           (clk),
      .rst_n         (ctl.rst_n),
      .rx0_data      (line0.rx_data),
      .rx0_valid     (line0.rx_valid),
      .tx0_data      (line0.tx_data),
      .tx0_valid     (line0.tx_valid),
      .tx0_ready     (line0.tx_ready),
      .rx1_data      (line1.rx_data),
      .rx1_valid     (line1.rx_valid),
      .tx1_data      (line1.tx_data),
      .tx1_valid     (line1.tx_valid),
      .tx1_ready     (line1.tx_ready),
      .ing_tdata     (ingress.tdata),
      .ing_tvalid    (ingress.tvalid),
      .ing_tready    (ingress.tready),
      .ing_tdest     (ingress.tdest),
      .ing_tuser     (ingress.tuser),
      .egr_tdata     (egress.tdata),
      .egr_tvalid    (egress.tvalid),
      .egr_tready    (egress.tready),
      .egr_tdest     (egress.tdest),
      .egr_tuser     (egress.tuser),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .irq           (ctl.irq),
      .pm_tick       (ctl.pm_tick)
  );

  // BUFFER FILL PROBES
`ifdef AM_TB_TBUF_PROBE
  assign ctl.probe_valid = 1'b1;
  assign ctl.ing_fill = u_dut.u_tbuf_ing.tbuf_dst_fill;
  assign ctl.egr_fill = u_dut.u_tbuf_egr.tbuf_dst_fill;

  // The egress writers are never held off, so the staging queues rely on the read refusals
  for (genvar b = 0; b < TBUF_BANKS; b++) begin : g_egress_queue
    egress_queue_bound :
    assert property (@(posedge clk) disable iff (!ctl.rst_n)
        32'(u_dut.u_tbuf_egr.queue_count[b]) <= 4)
    else $error("egress staging queue %0d above 4 entries", b);
  end
`else
  assign ctl.probe_valid = 1'b0;
  assign ctl.ing_fill = '0;
  assign ctl.egr_fill = '0;
`endif

  // PROTECTION PROBES
`ifdef AM_TB_SNC_PROBE
  assign ctl.snc_probe_valid = 1'b1;
  assign ctl.port_sf = {u_dut.ohm_port_sf_1, u_dut.ohm_port_sf_0};
  assign ctl.sel_port = u_dut.snc_sel_port;
`else
  assign ctl.snc_probe_valid = 1'b0;
  assign ctl.port_sf = '0;
  assign ctl.sel_port = '0;
`endif

  // PROTOCOL CHECKS
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!ctl.rst_n); egress_hold :
  assert property (egress.tvalid && !egress.tready |=> egress.tvalid && $stable(
      egress.tdata
  ) && $stable(
      egress.tdest
  ) && $stable(
      egress.tuser
  ));
  line0_hold :
  assert property (line0.tx_valid && !line0.tx_ready |=> line0.tx_valid && $stable(line0.tx_data));
  line1_hold :
  assert property (line1.tx_valid && !line1.tx_ready |=> line1.tx_valid && $stable(line1.tx_data));
  write_response_hold :
  assert property (axil.bvalid && !axil.bready |=> axil.bvalid && $stable(axil.bresp));
  read_response_hold :
  assert property (axil.rvalid && !axil.rready |=> axil.rvalid && $stable(axil.rdata));

  // CYCLE LOOP
  always @(posedge clk) begin
    if (env != null) env.cycle();
  end

  initial begin
    env = new(line0, line1, ingress, egress, axil, ctl);
    env.start();
    if (am_top_jc_tests::owns()) am_top_jc_tests::run(env);
    else if (am_top_prot_jc_tests::owns()) am_top_prot_jc_tests::run(env);
    else if (am_top_looh_amp_tests::owns()) am_top_looh_amp_tests::run(env);
    else if (am_top_egress_tests::owns()) am_top_egress_tests::run(env);
    else if (am_top_prot_tests::owns()) am_top_prot_tests::run(env);
    else if (am_top_amp_tests::owns()) am_top_amp_tests::run(env);
    else if (am_top_fault_tests::owns()) am_top_fault_tests::run(env);
    else if (am_top_maint_tests::owns()) am_top_maint_tests::run(env);
    else if (am_top_reset_tests::owns()) am_top_reset_tests::run(env);
    else if (am_top_irq_tests::owns()) am_top_irq_tests::run(env);
    else if (am_top_prot_amp_tests::owns()) am_top_prot_amp_tests::run(env);
    else if (am_top_probe_tests::owns()) am_top_probe_tests::run(env);
    else if (am_top_sub_start_tests::owns()) am_top_sub_start_tests::run(env);
    else if (am_top_drain_tests::owns()) am_top_drain_tests::run(env);
    else if (am_top_move_tests::owns()) am_top_move_tests::run(env);
    else if (am_top_restart_tests::owns()) am_top_restart_tests::run(env);
    else if (am_top_carrier_change_tests::owns()) am_top_carrier_change_tests::run(env);
    else am_top_line_tests::run(env);
    $finish;
  end
endmodule
