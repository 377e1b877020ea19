`verilator_config
// Package constants are shared by all units; a build that uses a subset is not at fault.
lint_off -rule UNUSEDPARAM -file "*/am_pkg.sv"
// The FEC flag is set as beats leave the decoder, so the delay line does not carry the flag of its input.
lint_off -rule UNUSEDSIGNAL -file "*/fecd/am_fecd_delay.sv" -match "*in_delay_beat*"
// am_ohm takes only LOS from the receiver status; its alignment flags arrive with the beats they belong to.
lint_off -rule UNUSEDSIGNAL -file "*/ohm/am_ohm.sv" -match "*lrx_ohm_status*"
// am_csr decodes word addresses only, so address bits 1:0 are ignored by design.
lint_off -rule UNUSEDSIGNAL -file "*/csr/am_csr.sv" -match "*s_axil_*addr*"
// am_csr shows the transmit bank and pending flag but not the multiframe index of am_gmx.
lint_off -rule UNUSEDSIGNAL -file "*/csr/am_csr.sv" -match "*gmx_csr_status*"
// Ingress underflow has no counter or interrupt in the register map.
lint_off -rule UNUSEDSIGNAL -file "*/csr/am_csr.sv" -match "*tbuf_ing_csr_evt*"
// am_gmx: an ingress read returns the context it was issued for; only the bound checker compares it.
lint_off -rule UNUSEDSIGNAL -file "*/gmx/am_gmx.sv" -match "*tbuf_gmx_rd_word*"
// am_ltx sends the data word as it comes; an ODU4 that am_gmx flags as failed already carries AIS.
lint_off -rule UNUSEDSIGNAL -file "*/ltx/am_ltx_fifo.sv" -match "*wr_word*"
// The configuration carries a STAT field for SM as well, but the SM byte has no STAT.
lint_off -rule UNUSEDSIGNAL -file "*/ltx/am_ltx.sv" -match "*csr_ltx_cfg*"
// The beat descriptor travels whole to stage 3 of am_ltx, which reads only its index and FEC fields.
lint_off -rule UNUSEDSIGNAL -file "*/ltx/am_ltx.sv" -match "*info_s3*"
// am_gdm: both receive ports demap alike, so the PORT parameter only names the instance.
lint_off -rule UNUSEDPARAM -file "*/gdm/am_gdm.sv" -match "*PORT*"
// The read step leaves its write outputs open and the write steps their read outputs, because each
// instance of am_tbuf_step serves one side.
lint_off -rule PINCONNECTEMPTY -file "*/tbuf/am_tbuf.sv"
// The synchronizer output drives asynchronous resets by design; its own flops reset asynchronously.
lint_off -rule SYNCASYNCNET -file "*/am_rst_sync.sv"
// The ingress reader and the egress writers always win their banks, so those ready outputs stay open.
lint_off -rule UNUSEDSIGNAL -file "*/am_top.sv" -match "*tbuf_ing_wr_ready*"
lint_off -rule PINCONNECTEMPTY -file "*/am_top.sv"
// am_pace keeps no slot table, so the slot half of a table write is not read.
lint_off -rule UNUSEDSIGNAL -file "*/pace/am_pace.sv" -match "*csr_tbl_wr*"
// am_pace_rate truncates the partial product one bit per step, and the remainder and the averaged period never carry out of their width.
lint_off -rule UNUSEDSIGNAL -file "*/pace/am_pace_rate.sv" -match "*product_sum*"
lint_off -rule UNUSEDSIGNAL -file "*/pace/am_pace_rate.sv" -match "*period_average*"
lint_off -rule UNUSEDSIGNAL -file "*/pace/am_pace_rate.sv" -match "*div_remainder*"
// am_amp keeps only the context fields that AMP needs, so the rest of a table write is not read.
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_tbl.sv" -match "*csr_tbl_wr*"
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_tbl.sv" -match "*old_entry*"
// AMP read data returns at a fixed delay, so only the bound checker looks at its valid and context.
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_asm.sv" -match "*tbuf_amp_rd_*"
// AMP pipeline records travel whole, and each stage reads the fields it needs.
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_mux.sv" -match "*'d_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_asm.sv" -match "*'s_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_dmx.sv" -match "*'x4_q'*"
// The demux reads MFAS, JC, PM STAT and the multiframe byte from a carrier's overhead lane.
lint_off -rule UNUSEDSIGNAL -file "*/amp/am_amp_dmx.sv" -match "*oh_lane*"
// The context of returned read data is checked by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*/pace/am_pace_sched.sv" -match "*tbuf_pace_rd_word*"
// am_snc_eval: a visit replaces the sampled defects with new ones, so the old samples are not read.
lint_off -rule UNUSEDSIGNAL -file "*/snc/am_snc_eval.sv" -match "*state*"
// am_looh: the receive taps leave the transmit rewrite outputs of the shared tap module open.
lint_off -rule PINCONNECTEMPTY -file "*/looh/am_looh.sv"
// am_looh_mem: rows narrower than the 256-bit macro leave its upper bits unused.
lint_off -rule UNUSEDSIGNAL -file "*/looh/am_looh_mem.sv" -match "*bank_rdata*"
// am_looh_engine: the port and counter kind of a register operation travel in the slot registers
// that jobs share, so those two fields of the held operation are not read again.
lint_off -rule UNUSEDSIGNAL -file "*/looh/am_looh_engine.sv" -match "*s_opd_q*"
// am_looh_mem: a single-macro memory has no bank select flop to reset.
lint_off -rule UNUSEDSIGNAL -file "*/looh/am_looh_mem.sv" -match "*rst_n*"
// The context table entry fills the low bits of the 256-bit macro word
lint_off -rule UNUSEDSIGNAL -file "*/csr/am_csr_tables.sv" -match "*ctx_ram_rdata*"
// am_snc: a selector row fills the low bits of the 256-bit macro word
lint_off -rule UNUSEDSIGNAL -file "*/snc/am_snc.sv" -match "*ram_rdata*"
// A context number is cut to its array index only after its range check, so its upper bits go
// unread in a build with fewer contexts.
lint_off -rule UNUSEDSIGNAL -file "*/common/am_pkg.sv" -match "*'checked_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/tbuf/am_tbuf.sv" -match "*'checked_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*/tbuf/am_tbuf_pool.sv" -match "*'checked_ctx'*"
