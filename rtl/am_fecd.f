rtl/common/am_pkg.sv
rtl/fecd/am_fecd_pkg.sv
rtl/common/am_ram_sp.sv
rtl/fecd/am_fecd_syn.sv
rtl/fecd/am_fecd_ribm_stage.sv
rtl/fecd/am_fecd_kes.sv
rtl/fecd/am_fecd_chien.sv
rtl/fecd/am_fecd_delay.sv
rtl/fecd/am_fecd_apply.sv
rtl/fecd/am_fecd.sv
