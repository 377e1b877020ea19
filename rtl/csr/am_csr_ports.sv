// Per-port registers of the register block and the unit configuration taken from them.
module am_csr_ports
  import am_pkg::*;
  import am_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                write_valid,
    input logic                write_port,
    input logic [         6:0] write_word,
    input logic [3*LEVELS-1:0] write_data,   // up to the widest field, LTX_STAT
    input logic [   PORTS-1:0] tx_enable,

    output port_regs_t   [PORTS-1:0] port_regs,
    output am_lrx_cfg_t              csr_lrx_cfg_0,
    output am_lrx_cfg_t              csr_lrx_cfg_1,
    output am_fecd_cfg_t             csr_fecd_cfg_0,
    output am_fecd_cfg_t             csr_fecd_cfg_1,
    output am_ohm_cfg_t              csr_ohm_cfg_0,
    output am_ohm_cfg_t              csr_ohm_cfg_1,
    output am_ltx_cfg_t              csr_ltx_cfg_0,
    output am_ltx_cfg_t              csr_ltx_cfg_1
);

  // REGISTERS
  for (genvar p = 0; p < PORTS; p++) begin : g_port_regs
    localparam logic PORT_ID = 1'(p);
    logic write_this;

    assign write_this = write_valid && write_port == PORT_ID;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_regs[p] <= PORT_REGS_RESET;
      end else if (write_this) begin
        case (write_word)
          PW_LOF_FRAMES: port_regs[p].lof_frames <= write_data[15:0];
          PW_LOM_FRAMES: port_regs[p].lom_frames <= write_data[15:0];
          PW_LOS_CYCLES: port_regs[p].los_cycles <= write_data[15:0];
          PW_LTX_CTRL: port_regs[p].maint <= write_data[1:0];
          PW_LEVEL_MODE: port_regs[p].level_mode <= write_data[2*LEVELS-1:0];
          PW_OHM_CFG: begin
            port_regs[p].persist_frames <= write_data[7:0];
            port_regs[p].tim_enable <= write_data[15:8];
          end
          PW_LTX_STAT: port_regs[p].ltx_stat <= write_data[3*LEVELS-1:0];
          PW_FECD_CFG: port_regs[p].fecd_bypass <= write_data[0];
          default: ;
        endcase
      end
    end
  end

  // UNIT CONFIGURATION
  am_lrx_cfg_t  [PORTS-1:0] lrx_cfg;
  am_fecd_cfg_t [PORTS-1:0] fecd_cfg;
  am_ohm_cfg_t  [PORTS-1:0] ohm_cfg;
  am_ltx_cfg_t  [PORTS-1:0] ltx_cfg;

  always_comb begin
    for (int unsigned p = 0; p < PORTS; p++) begin
      lrx_cfg[p].lof_frames = port_regs[p].lof_frames;
      lrx_cfg[p].lom_frames = port_regs[p].lom_frames;
      lrx_cfg[p].los_cycles = port_regs[p].los_cycles;
      fecd_cfg[p].bypass = port_regs[p].fecd_bypass;
      ohm_cfg[p].persist_frames = port_regs[p].persist_frames;
      ohm_cfg[p].tim_enable[LEVELS] = port_regs[p].tim_enable[0];
      ltx_cfg[p].enable = tx_enable[p];
      ltx_cfg[p].maint = am_maint_e'(port_regs[p].maint);
      ltx_cfg[p].stat[LEVELS] = '0;
      for (int unsigned l = 0; l < LEVELS; l++) begin
        ohm_cfg[p].mode[l] = port_regs[p].level_mode[2*l+:2];
        ohm_cfg[p].tim_enable[l] = port_regs[p].tim_enable[1+l];
        ltx_cfg[p].mode[l] = port_regs[p].level_mode[2*l+:2];
        ltx_cfg[p].stat[l] = port_regs[p].ltx_stat[3*l+:3];
      end
    end
  end

  assign csr_lrx_cfg_0  = lrx_cfg[0];
  assign csr_lrx_cfg_1  = lrx_cfg[1];
  assign csr_fecd_cfg_0 = fecd_cfg[0];
  assign csr_fecd_cfg_1 = fecd_cfg[1];
  assign csr_ohm_cfg_0  = ohm_cfg[0];
  assign csr_ohm_cfg_1  = ohm_cfg[1];
  assign csr_ltx_cfg_0  = ltx_cfg[0];
  assign csr_ltx_cfg_1  = ltx_cfg[1];

endmodule
