rtl/common/am_pkg.sv
rtl/common/am_ram_sp.sv
rtl/looh/am_looh_pkg.sv
rtl/looh/am_looh_mem.sv
rtl/looh/am_looh_queue.sv
rtl/looh/am_looh_tap.sv
rtl/looh/am_looh_level.sv
rtl/looh/am_looh_engine.sv
rtl/looh/am_looh_prep.sv
rtl/looh/am_looh_egr.sv
rtl/looh/am_looh_regs.sv
rtl/looh/am_looh.sv
