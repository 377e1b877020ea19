[gold]
read_slang --top am_ohm rtl/common/am_pkg.sv rtl/ohm/am_ohm_strip.sv rtl/ohm/am_ohm_tti.sv rtl/ohm/am_ohm_level.sv rtl/ohm/am_ohm.sv
prep -top am_ohm
flatten

[gate]
read_slang --top am_ohm rtl/common/am_pkg.sv build/mutants/equiv/M02/am_ohm_strip.sv rtl/ohm/am_ohm_tti.sv rtl/ohm/am_ohm_level.sv rtl/ohm/am_ohm.sv
prep -top am_ohm
flatten

# The stripped word may change while no word is valid, so its readers are proved together with
# the valid flag
[match am_ohm]
gold-nomatch /.*strip_(ohm_)?(valid|data)_s1/
gate-nomatch /.*strip_(ohm_)?(valid|data)_s1/
gold-nomatch /word_(row[1-4]|last)/
gate-nomatch /word_(row[1-4]|last)/
gold-nomatch /lane[02]_s1/
gate-nomatch /lane[02]_s1/
gold-nomatch /bip_(mask|masked|word|sum)/
gate-nomatch /bip_(mask|masked|word|sum)/

[strategy sby]
use sby
depth 3
engine smtbmc yices
