bind am_gmx am_gmx_formal_chk u_formal_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .issue    (issue),
    .mf_end   (mf_end),
    .bank_q   (bank_q),
    .switch_q (switch_q),
    .tb_word_q(tb_word_q),
    .tb_mf_q  (tb_mf_q),
    .tbl_slot (tbl_slot),
    .tbl_ctx  (tbl_ctx)
);
