rtl/common/am_pkg.sv
rtl/pace/am_pace_rate.sv
rtl/pace/am_pace_sched.sv
rtl/pace/am_pace.sv
