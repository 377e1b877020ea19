-f rtl/am_gmx.f
rtl/common/am_ram_sp.sv
rtl/sim/fakeram7_256x256.sv
rtl/sim/fakeram7_64x256.sv
rtl/common/am_lo_delin.sv
rtl/gdm/am_gdm_delay.sv
rtl/gdm/am_gdm_dec.sv
rtl/gdm/am_gdm_scan.sv
rtl/gdm/am_gdm.sv
dv/gmx/am_gmx_chk.sv
dv/gmx/am_gdm_chk.sv
dv/gmx/tb_gmx.sv
