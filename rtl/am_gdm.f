rtl/common/am_pkg.sv
rtl/common/am_lo_delin.sv
rtl/common/am_ram_sp.sv
rtl/gmx/am_gmx_tbl.sv
rtl/gdm/am_gdm_delay.sv
rtl/gdm/am_gdm_dec.sv
rtl/gdm/am_gdm_scan.sv
rtl/gdm/am_gdm.sv
