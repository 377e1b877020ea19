package am_tb_pkg;
  import am_pkg::*;

  `include "am_tb_util.svh"
  `include "am_tb_model.svh"
  `include "am_tb_traffic.svh"
  `include "am_tb_scoreboard.svh"
  `include "am_tb_monitor.svh"
  `include "am_tb_framer.svh"
  `include "am_tb_far_end.svh"
  `include "am_tb_ohm.svh"
  `include "am_tb_axil.svh"
  `include "am_tb_pace_meter.svh"
  `include "am_tb_env.svh"
  `include "am_tb_looh_model.svh"
  `include "am_tb_amp_model.svh"
  `include "am_tb_prot_model.svh"
  `include "am_tb_looh_injector.svh"
  `include "am_tb_maint_model.svh"
  `include "am_tb_oh_faults.svh"
endpackage
