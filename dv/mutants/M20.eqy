[gold]
read_slang --top am_gdm_dec rtl/common/am_pkg.sv rtl/common/am_lo_delin.sv rtl/gdm/am_gdm_dec.sv
prep -top am_gdm_dec

[gate]
read_slang --top am_gdm_dec rtl/common/am_pkg.sv rtl/common/am_lo_delin.sv build/mutants/equiv/M20/am_gdm_dec.sv
prep -top am_gdm_dec

# Stage 3 flags differ only while stage 3 holds no word, so they are proved inside their readers
[match am_gdm_dec]
gold-nomatch d3_is_ctx_q
gate-nomatch d3_is_ctx_q
gold-nomatch d3_valid_q
gate-nomatch d3_valid_q
gold-nomatch data_word
gate-nomatch data_word
gold-nomatch u_delin.data_word
gate-nomatch u_delin.data_word
gold-nomatch lo_new*
gate-nomatch lo_new*
gold-nomatch lo_delin*
gate-nomatch lo_delin*
gold-nomatch lo_write*
gate-nomatch lo_write*
gold-nomatch sof
gate-nomatch sof
gold-nomatch d3_write
gate-nomatch d3_write
gold-nomatch forward
gate-nomatch forward
gold-nomatch g_state*.state_wr_en
gate-nomatch g_state*.state_wr_en

[strategy sby]
use sby
depth 3
engine smtbmc yices
