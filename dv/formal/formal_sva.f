-f rtl/am_tbuf.f
rtl/common/am_place.sv
rtl/gmx/am_gmx_tbl.sv
rtl/gmx/am_gmx_cm.sv
rtl/gmx/am_gmx.sv
dv/formal/am_formal_sva.sv
dv/formal/am_formal_sva_bind.sv
dv/formal/tb_formal_sva.sv
