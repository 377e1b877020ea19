-f rtl/am_gmx.f
rtl/gdm/am_gdm_dec.sv
rtl/gdm/am_gdm.sv
dv/gmx/am_gmx_chk.sv
dv/gmx/am_gdm_chk.sv
dv/gmx/tb_gmx.sv
