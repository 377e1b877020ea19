// AXI4-Lite master for testbenches; drives on the falling edge.
class axil_driver;
  virtual axil_if vif;
  int unsigned max_wait = 2000;

  function new(virtual axil_if vif);
    this.vif = vif;
  endfunction

  task automatic idle();
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    vif.awaddr  = '0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.araddr  = '0;
  endtask

  // Handshakes happen on the rising edge after a falling edge where valid and ready are both high.
  task automatic send_aw(input logic [15:0] addr, input int unsigned delay);
    @(negedge vif.clk);
    repeat (delay) @(negedge vif.clk);
    vif.awaddr  = addr;
    vif.awvalid = 1'b1;
    wait_ready_aw();
    vif.awvalid = 1'b0;
  endtask

  task automatic wait_ready_aw();
    int unsigned n = 0;
    while (!vif.awready) begin
      @(negedge vif.clk);
      n++;
      if (n > max_wait) $fatal(1, "awready timeout");
    end
    @(negedge vif.clk);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int unsigned delay);
    int unsigned n = 0;
    @(negedge vif.clk);
    repeat (delay) @(negedge vif.clk);
    vif.wdata  = data;
    vif.wstrb  = strb;
    vif.wvalid = 1'b1;
    while (!vif.wready) begin
      @(negedge vif.clk);
      n++;
      if (n > max_wait) $fatal(1, "wready timeout");
    end
    @(negedge vif.clk);
    vif.wvalid = 1'b0;
  endtask

  task automatic take_b(output logic [1:0] resp, input int unsigned delay);
    int unsigned n = 0;
    @(negedge vif.clk);
    repeat (delay) @(negedge vif.clk);
    vif.bready = 1'b1;
    while (!vif.bvalid) begin
      @(negedge vif.clk);
      n++;
      if (n > max_wait) $fatal(1, "bvalid timeout");
    end
    resp = vif.bresp;
    @(negedge vif.clk);
    vif.bready = 1'b0;
  endtask

  task automatic send_ar(input logic [15:0] addr, input int unsigned delay);
    int unsigned n = 0;
    @(negedge vif.clk);
    repeat (delay) @(negedge vif.clk);
    vif.araddr  = addr;
    vif.arvalid = 1'b1;
    while (!vif.arready) begin
      @(negedge vif.clk);
      n++;
      if (n > max_wait) $fatal(1, "arready timeout");
    end
    @(negedge vif.clk);
    vif.arvalid = 1'b0;
  endtask

  task automatic take_r(output logic [31:0] data, output logic [1:0] resp,
                        input int unsigned delay);
    int unsigned n = 0;
    @(negedge vif.clk);
    repeat (delay) @(negedge vif.clk);
    vif.rready = 1'b1;
    while (!vif.rvalid) begin
      @(negedge vif.clk);
      n++;
      if (n > max_wait) $fatal(1, "rvalid timeout");
    end
    data = vif.rdata;
    resp = vif.rresp;
    @(negedge vif.clk);
    vif.rready = 1'b0;
  endtask

  // Address and data with independent delays, either order
  task automatic write(input logic [15:0] addr, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strb = 4'hF, input int unsigned aw_delay = 0,
                       input int unsigned w_delay = 0, input int unsigned b_delay = 0);
    fork
      send_aw(addr, aw_delay);
      send_w(data, strb, w_delay);
      take_b(resp, b_delay);
    join
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output logic [1:0] resp,
                      input int unsigned ar_delay = 0, input int unsigned r_delay = 0);
    fork
      send_ar(addr, ar_delay);
      take_r(data, resp, r_delay);
    join
  endtask
endclass
