// AXI4-Lite and broadcast checks of am_csr, bound from the testbench.
module am_csr_chk
  import am_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_arready,
    input logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [1:0] s_axil_bresp,
    input logic s_axil_rvalid,
    input logic s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic csr_gmx_switch_req,
    input logic csr_tti_valid,
    input am_tti_wr_t csr_tti,
    input logic csr_snc_wr_valid,
    input am_snc_wr_t csr_snc_wr,
    input logic snc_csr_wr_ready
);

  // RESET
  always @(posedge clk) begin
    if (!rst_n) begin
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready)
      else $error("ready asserted in reset");
      assert (!s_axil_bvalid && !s_axil_rvalid)
      else $error("response valid in reset");
    end
  end

  // RESPONSES HOLD UNTIL TAKEN
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("write response dropped or changed");

  assert property (@(posedge clk) disable iff (!rst_n)
                   s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ))
  else $error("read response dropped or changed");

  // ONE TRANSACTION PER CHANNEL
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> !s_axil_awready)
  else $error("write address accepted with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> !s_axil_arready)
  else $error("read address accepted with a response pending");

  // SELECTOR WRITE HANDSHAKE
  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_snc_wr_valid && !snc_csr_wr_ready |=> csr_snc_wr_valid && $stable(
      csr_snc_wr
  ))
  else $error("selector write dropped or changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n) csr_snc_wr_valid |-> !s_axil_bvalid)
  else $error("selector write answered before it was taken");

  // BROADCASTS
  assert property (@(posedge clk) disable iff (!rst_n) csr_gmx_switch_req |=> !csr_gmx_switch_req)
  else $error("switch request longer than one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
                   csr_tti_valid && csr_tti.index[1:0] != 2'd3 |=>
                   csr_tti_valid && csr_tti.index[1:0] == $past(
      csr_tti.index[1:0]
  ) + 2'd1)
  else $error("TTI bytes of a word not consecutive");

endmodule
