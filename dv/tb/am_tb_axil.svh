// AXI4-LITE DRIVER
// Every task is entered at a clock edge and returns at one, so calls chain
// without idle cycles. Driven values change by nonblocking assignment.
class am_tb_axil;
  localparam int unsigned TIMEOUT_CYCLES = 5000;
  virtual am_axil_if vif;

  function new(virtual am_axil_if vif);
    this.vif = vif;
  endfunction

  function void idle();
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b0;
    vif.awaddr  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.araddr  <= '0;
  endfunction

  task wait_for(string what, bit [AXIL_ADDR_W-1:0] address, ref int unsigned waited);
    @(posedge vif.clk);
    waited++;
    if (waited > TIMEOUT_CYCLES) $fatal(1, "AXI-Lite %s of %04h: no handshake", what, address);
  endtask

  task write(input bit [AXIL_ADDR_W-1:0] address, input bit [31:0] data, output bit [1:0] resp,
             input bit [3:0] strobe = 4'hF);
    bit address_done;
    bit data_done;
    int unsigned waited;
    vif.awaddr  <= address;
    vif.awvalid <= 1'b1;
    vif.wdata   <= data;
    vif.wstrb   <= strobe;
    vif.wvalid  <= 1'b1;
    vif.bready  <= 1'b1;
    address_done = 0;
    data_done = 0;
    waited = 0;
    while (!(address_done && data_done)) begin
      wait_for("write", address, waited);
      if (vif.awvalid && vif.awready) begin
        address_done = 1;
        vif.awvalid <= 1'b0;
      end
      if (vif.wvalid && vif.wready) begin
        data_done = 1;
        vif.wvalid <= 1'b0;
      end
    end
    do wait_for("write response", address, waited); while (!vif.bvalid);
    resp = vif.bresp;
    vif.bready <= 1'b0;
  endtask

  task read(input bit [AXIL_ADDR_W-1:0] address, output bit [31:0] data, output bit [1:0] resp);
    int unsigned waited;
    waited = 0;
    vif.araddr  <= address;
    vif.arvalid <= 1'b1;
    do wait_for("read", address, waited); while (!vif.arready);
    vif.arvalid <= 1'b0;
    vif.rready  <= 1'b1;
    do wait_for("read data", address, waited); while (!vif.rvalid);
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 1'b0;
  endtask
endclass
