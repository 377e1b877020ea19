yosys -import
read_verilog $::env(SYNTH_SHELL_IN)

# Each parameterized instance takes the module name of its own build
foreach {module parameter variant} {
  am_ohm PORT am_ohm_port1
  am_ltx PORT am_ltx_port1
  am_gdm PORT am_gdm_port1
  am_tbuf EGRESS am_tbuf_egress
} {
  chtype -set $variant t:$module r:$parameter=1'1 %i
  select -assert-count 1 t:$variant
  select -assert-count 1 t:$module
}

# The unit netlists take no parameters, and OpenSTA reads no instance parameters
set names {}
foreach {match name} [regexp -all -inline {parameter \\(\S+)} [tee -q -s result.string dump t:am_*]] {
  lappend names $name
}
foreach name [lsort -unique $names] {
  setparam -unset $name t:am_*
}

write_verilog -noattr $::env(SYNTH_SHELL_OUT)
